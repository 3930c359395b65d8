module nzc_carrier_sva
  import nzc_pkg::*;
  import nzc_ctx_word_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              eq_carrier_valid,
    input nzc_stage_t                        eq_carrier_sample,
    input logic                              carrier_frame_valid,
    input nzc_stage_t                        carrier_frame_sample,
    input logic                              frame_carrier_fb_valid,
    input logic                              carrier_eq_err_valid,
    input logic                              carrier_timing_fb_valid,
    input nzc_frame_fb_t                     frame_carrier_fb,
    input logic                              carrier_ctx_req_valid,
    input nzc_ctx_req_t                      carrier_ctx_req,
    input logic                              ctx_carrier_req_ready,
    input logic                              carrier_engine_saved_valid,
    input logic          [NZC_CARRIER_W-1:0] carrier_engine_saved_carrier,
    input nzc_token_t                        eq_carrier_token,
    input logic                              capture_fire,
    input logic                              job_active_q,
    input logic          [NZC_CARRIER_W-1:0] job_carrier_q,
    input logic                              load_pending_q,
    input logic          [              2:0] load_wait_q,
    input logic                              capture_run_q,
    input logic                              save_pending_q,
    input logic                              sym_s20,
    input logic                              freq_valid,
    input logic                              slip_event,
    input logic                              sample_s6,
    input logic                              known_framed_q,
    input logic                              sym_s19,
    input logic                              framed_s19,
    input logic                              lock_q,
    input logic                              held_q,
    input logic          [              1:0] hold_count_q,
    input logic                              loop_oqpsk,
    input logic                              job_los_q,
    input logic                              load_state1,
    input logic signed   [             31:0] df_s20,
    input logic                              block_sym_valid,
    input logic          [              8:0] block_count_q,
    input logic                              job_start,
    input logic                              quarter_s20
);

  localparam logic [8:0] BLOCK_LAST = 9'd239;
  localparam int unsigned HOLD_DELAY = 20;
  localparam logic [1:0] HOLD_LAST = 2'd1;
  localparam logic [1:0] HOLD_JOBS = 2'd2;
  localparam logic [3:0] TURN_WINDOW_LAST = 4'd15;

  logic [2:0] armed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= '0;
    end else if (armed_q != 3'd7) begin
      armed_q <= armed_q + 1'b1;
    end
  end

  // stream: seven cycles, control bits kept
  assert property (@(posedge clk) disable iff (!rst_n || armed_q != 3'd7)
    carrier_frame_valid == $past(
      eq_carrier_valid, 7
  ));
  assert property (@(posedge clk) disable iff (!rst_n || armed_q != 3'd7)
    carrier_frame_valid |-> {carrier_frame_sample.tok, carrier_frame_sample.last, carrier_frame_sample.sym}
        == $past(
      {eq_carrier_sample.tok, eq_carrier_sample.last, eq_carrier_sample.sym}, 7
  ));

  // a known span lands between symbol centres, so no symbol meets the reload of the countdown
  assert property (@(posedge clk) disable iff (!rst_n || armed_q != 3'd7)
    frame_carrier_fb_valid |-> ##2 !(eq_carrier_valid && !eq_carrier_sample.tok && eq_carrier_sample.sym));

  // an equalizer error only for a sample that entered twelve cycles earlier, and the offset-qpsk
  // timing feedback fourteen cycles after its position
  localparam int unsigned TIMING_FB_DELAY = 14;
  logic [TIMING_FB_DELAY-1:0] entered_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entered_q <= '0;
    end else begin
      entered_q <= {entered_q[TIMING_FB_DELAY-2:0], eq_carrier_valid && !eq_carrier_sample.tok};
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || armed_q != 3'd7)
    carrier_eq_err_valid |-> entered_q[NZC_EQ_ERR_DELAY-1]);
  assert property (@(posedge clk) disable iff (!rst_n || armed_q != 3'd7)
    carrier_timing_fb_valid |-> entered_q[TIMING_FB_DELAY-1]);

  // context requests held until accepted
  assert property (@(posedge clk) disable iff (!rst_n || armed_q != 3'd7)
    carrier_ctx_req_valid && !ctx_carrier_req_ready |=> carrier_ctx_req_valid
        && $stable(
      carrier_ctx_req
  ));
  assert property (@(posedge clk) disable iff (!rst_n || armed_q != 3'd7)
    carrier_ctx_req_valid && carrier_ctx_req.write |-> carrier_ctx_req.region == NZC_CTX_STATE
        && carrier_ctx_req.word < 3);

  // no sample while a load is outstanding
  assert property (@(posedge clk) disable iff (!rst_n || armed_q != 3'd7)
    eq_carrier_valid && !eq_carrier_sample.tok |-> !load_pending_q && load_wait_q == '0);

  // feedback only for the carrier held, before its capture
  assert property (@(posedge clk) disable iff (!rst_n || armed_q != 3'd7)
    frame_carrier_fb_valid |-> job_active_q && frame_carrier_fb.carrier == job_carrier_q);

  // a capture never overlaps an unfinished save
  assert property (@(posedge clk) disable iff (!rst_n || armed_q != 3'd7) $rose(
      capture_run_q
  ) |-> !save_pending_q);

  // a saved report only for a carrier whose job ended here and has not been reported
  logic [NZC_MAX_CARRIERS-1:0] owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      if (carrier_engine_saved_valid) begin
        owed_q[carrier_engine_saved_carrier] <= 1'b0;
      end
      if (capture_fire && job_active_q) begin
        owed_q[job_carrier_q] <= 1'b1;
      end
      if (eq_carrier_valid && eq_carrier_sample.tok && eq_carrier_token.job.flags.close) begin
        owed_q[eq_carrier_token.job.carrier] <= 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || armed_q != 3'd7)
    carrier_engine_saved_valid |-> owed_q[carrier_engine_saved_carrier]);


  // the carrier's own slip event only on a sample
  assert property (@(posedge clk) disable iff (!rst_n || armed_q != 3'd7) slip_event |-> sample_s6);

  // the block frequency step never meets a symbol's loop increment
  assert property (@(posedge clk) disable iff (!rst_n || armed_q != 3'd7) freq_valid |-> !sym_s20);

  // frequency hold: rises only on a locked symbol centre under a held frame position or from a
  // loaded word, and falls at the first symbol centre that enters without one
  assert property (@(posedge clk) disable iff (!rst_n || armed_q != 3'd7) $rose(
      held_q
  ) |-> $past(
      (sym_s19 && framed_s19 && lock_q && loop_oqpsk) || load_state1
  ));
  assert property (@(posedge clk) disable iff (!rst_n || armed_q != 3'd7)
    sym_s19 && !loop_oqpsk |=> !held_q);
  assert property (@(posedge clk) disable iff (!rst_n || armed_q != 3'd7)
    eq_carrier_valid && !eq_carrier_sample.tok && eq_carrier_sample.sym && !known_framed_q
        |-> ##HOLD_DELAY !held_q);

  // no FLL increment and no block term while held
  logic block_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_held_q <= 1'b0;
    end else if (block_sym_valid && block_count_q == BLOCK_LAST) begin
      block_held_q <= held_q;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || armed_q != 3'd7)
    sym_s19 && held_q |=> df_s20 == '0);
  assert property (@(posedge clk) disable iff (!rst_n || armed_q != 3'd7)
    freq_valid |-> !block_held_q);

  // hold count: the second job in a row ending held and unlocked ends the hold, a job with loss of
  // signal keeps the count, and a count of two is never kept or saved
  logic [NZC_CTX_WORD_W-1:0] save_wdata;
  nzc_carrier_ctx_word_t save_word;

  assign save_wdata = carrier_ctx_req.wdata;
  assign save_word  = nzc_carrier_ctx_word_t'(save_wdata);

  assert property (@(posedge clk) disable iff (!rst_n || armed_q != 3'd7) hold_count_q != HOLD_JOBS);
  assert property (@(posedge clk) disable iff (!rst_n || armed_q != 3'd7)
    capture_fire && !job_los_q && held_q && !lock_q && hold_count_q == HOLD_LAST |=> !held_q
        && hold_count_q == '0);
  assert property (@(posedge clk) disable iff (!rst_n || armed_q != 3'd7)
    capture_fire && !job_los_q && !(held_q && !lock_q) |=> hold_count_q == '0);
  assert property (@(posedge clk) disable iff (!rst_n || armed_q != 3'd7)
    capture_fire && job_los_q |=> $stable(
      hold_count_q
  ));
  assert property (@(posedge clk) disable iff (!rst_n || armed_q != 3'd7)
    carrier_ctx_req_valid && carrier_ctx_req.write && carrier_ctx_req.word == 2
        |-> save_word.state_history.hold_count != HOLD_JOBS);

  // quarter turns: at the last symbol centre of a window of an offset-qpsk job, from a locked and held
  // carrier
  logic [7:0] turn_centre_q;
  logic turn_gate_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_centre_q <= '0;
      turn_gate_q   <= 1'b0;
    end else begin
      if (job_start) begin
        turn_centre_q <= '0;
      end else if (sym_s20) begin
        turn_centre_q <= turn_centre_q + 1'b1;
      end
      turn_gate_q <= sym_s19 && lock_q && held_q;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || armed_q != 3'd7)
    quarter_s20 |-> sym_s20 && loop_oqpsk && turn_centre_q[3:0] == TURN_WINDOW_LAST && turn_gate_q);

endmodule

bind nzc_carrier nzc_carrier_sva u_nzc_carrier_sva (
    .clk                         (clk),
    .rst_n                       (rst_n),
    .eq_carrier_valid            (eq_carrier_valid),
    .eq_carrier_sample           (eq_carrier_sample),
    .carrier_frame_valid         (carrier_frame_valid),
    .carrier_frame_sample        (carrier_frame_sample),
    .frame_carrier_fb_valid      (frame_carrier_fb_valid),
    .carrier_eq_err_valid        (carrier_eq_err_valid),
    .carrier_timing_fb_valid     (carrier_timing_fb_valid),
    .frame_carrier_fb            (frame_carrier_fb),
    .carrier_ctx_req_valid       (carrier_ctx_req_valid),
    .carrier_ctx_req             (carrier_ctx_req),
    .ctx_carrier_req_ready       (ctx_carrier_req_ready),
    .carrier_engine_saved_valid  (carrier_engine_saved_valid),
    .carrier_engine_saved_carrier(carrier_engine_saved_carrier),
    .eq_carrier_token            (eq_carrier_token),
    .capture_fire                (u_job.capture_fire),
    .job_active_q                (u_job.job_active_q),
    .job_carrier_q               (u_job.job_carrier_q),
    .load_pending_q              (u_job.load_pending_q),
    .load_wait_q                 (u_job.load_wait_q),
    .capture_run_q               (u_job.capture_run_q),
    .save_pending_q              (u_job.save_pending_q),
    .sym_s20                     (u_loop.sym_s20),
    .freq_valid                  (freq_loop_valid),
    .slip_event                  (slip_frame_event),
    .sample_s6                   (rotate_sample_s6),
    .known_framed_q              (u_known.framed_q),
    .sym_s19                     (u_loop.sym_s19),
    .framed_s19                  (u_loop.framed_s19),
    .lock_q                      (u_loop.lock_q),
    .held_q                      (u_loop.held_q),
    .hold_count_q                (u_loop.hold_count_q),
    .loop_oqpsk                  (u_loop.loop_oqpsk),
    .job_los_q                   (u_job.job_los_q),
    .load_state1                 (job_load_state1),
    .df_s20                      (u_loop.df_s20),
    .block_sym_valid             (cordic_loop_valid),
    .block_count_q               (u_freq.count_q),
    .job_start                   (job_start),
    .quarter_s20                 (loop_quarter_s20)
);

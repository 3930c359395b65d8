module nzc_timing_sva
  import nzc_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          run,
    input logic         [           1:0] advance,
    input logic         [NZC_STEP_W-1:0] step_q,
    input logic         [NZC_STEP_W-1:0] cfg_step,
    input logic signed  [          31:0] lim_q,
    input logic signed  [          31:0] v_q,
    input logic signed  [          31:0] integ_q,
    input logic                          engine_timing_start,
    input logic                          timing_engine_fetch_done,
    input logic                          timing_eq_valid,
    input logic                          timing_eq_tok,
    input logic                          timing_eq_last,
    input logic                          timing_eq_sym,
    input logic                          timing_buf_done_valid,
    input logic                          tail_q,
    input logic         [           5:0] tail_cycle_q,
    input logic                          magnitude_valid,
    input logic                          timing_ctx_req_valid,
    input nzc_ctx_req_t                  timing_ctx_req,
    input logic                          ctx_timing_req_ready
);

  logic run_q;

  // checks start one cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  localparam logic [NZC_STEP_W-1:0] ONE = NZC_STEP_W'(1) << NZC_STEP_FRAC;

  logic [9:0] start_age_q;
  logic [9:0] start_age_prev_q;
  logic [NZC_STEP_W-1:0] step_low;
  logic [NZC_STEP_W-1:0] step_high;
  logic [9:0] samples_q;
  logic expect_samples_q;
  logic [9:0] since_token_q;
  logic seen_token_q;

  assign step_low  = cfg_step - NZC_STEP_W'(lim_q);
  assign step_high = cfg_step + NZC_STEP_W'(lim_q);

  // step limit, stuffing and skipping
  a_step_in_limit :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q) run |-> step_q >= step_low && step_q <= step_high);
  a_v_in_limit :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q) run |-> v_q <= lim_q && v_q >= -lim_q);
  a_integ_in_limit :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q)
      run |-> integ_q <= lim_q && integ_q >= -lim_q);
  a_stuff_only_near_one :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q) run && advance == 2'd0 |-> step_low < ONE);
  a_skip_only_near_two :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q)
      run && advance == 2'd3 |-> step_high > 2 * ONE);

  // start only with a prefetched set
  a_start_prefetched :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q) engine_timing_start |-> timing_engine_fetch_done);

  // 512 samples after an ordinary token, none after a close token
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      samples_q <= '0;
      expect_samples_q <= 1'b0;
      since_token_q <= '0;
      seen_token_q <= 1'b0;
    end else begin
      if (since_token_q != '1) since_token_q <= since_token_q + 1'b1;
      if (timing_eq_valid && timing_eq_tok) begin
        samples_q <= '0;
        expect_samples_q <= !timing_eq_last;
        since_token_q <= '0;
        seen_token_q <= 1'b1;
      end else if (timing_eq_valid) begin
        samples_q <= samples_q + 1'b1;
      end
    end
  end

  a_samples_follow_token :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q)
      timing_eq_valid && !timing_eq_tok |-> expect_samples_q && samples_q < 10'd512);
  a_job_complete_before_token :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q)
      timing_eq_valid && timing_eq_tok && expect_samples_q |-> samples_q == 10'd512);
  a_token_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q)
      timing_eq_valid && timing_eq_tok && seen_token_q |-> since_token_q >= 10'd575);
  // a mid sample then a centre for every symbol
  a_sym_alternates :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q)
      timing_eq_valid && !timing_eq_tok |-> timing_eq_sym == samples_q[0]);
  a_last_on_511 :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q)
      timing_eq_valid && !timing_eq_tok |-> timing_eq_last == (samples_q == 10'd511));
  // resume index exactly 577 cycles after the job's start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_age_q <= '1;
      start_age_prev_q <= '1;
    end else if (engine_timing_start) begin
      start_age_q <= 10'd1;
      start_age_prev_q <= start_age_q == '1 ? '1 : start_age_q + 1'b1;
    end else begin
      if (start_age_q != '1) start_age_q <= start_age_q + 1'b1;
      if (start_age_prev_q != '1) start_age_prev_q <= start_age_prev_q + 1'b1;
    end
  end

  a_done_after_job :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q)
      timing_buf_done_valid |-> start_age_q == 10'd577 || start_age_prev_q == 10'd577);

  // every magnitude of the job is summed before the lock threshold is taken in tail cycle 15
  a_lock_sum_complete :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q)
      tail_q && tail_cycle_q >= 6'd15 |-> !magnitude_valid);

  // context request held until accepted
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q)
      timing_ctx_req_valid && !ctx_timing_req_ready |=> timing_ctx_req_valid && $stable(
      timing_ctx_req
  ));

endmodule

bind nzc_timing nzc_timing_sva u_timing_sva (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .run                     (run),
    .advance                 (position_sum[STEP_W-1:MU_W]),
    .step_q                  (u_loop.step_q),
    .cfg_step                (cfg_q.step),
    .lim_q                   (lim_q),
    .v_q                     (u_loop.v_q),
    .integ_q                 (u_loop.integ_q),
    .engine_timing_start     (engine_timing_start),
    .timing_engine_fetch_done(timing_engine_fetch_done),
    .timing_eq_valid         (timing_eq_valid),
    .timing_eq_tok           (timing_eq_sample.tok),
    .timing_eq_last          (timing_eq_sample.last),
    .timing_eq_sym           (timing_eq_sample.sym),
    .timing_buf_done_valid   (timing_buf_done_valid),
    .tail_q                  (tail_q),
    .tail_cycle_q            (tail_cycle_q),
    .magnitude_valid         (magnitude_valid),
    .timing_ctx_req_valid    (timing_ctx_req_valid),
    .timing_ctx_req          (timing_ctx_req),
    .ctx_timing_req_ready    (ctx_timing_req_ready)
);

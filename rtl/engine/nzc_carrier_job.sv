module nzc_carrier_job
  import nzc_pkg::*;
  import nzc_ctx_word_pkg::*;
#(
    parameter bit NZC_HAS_OQPSK = 1'b1
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          token_valid,
    input  nzc_token_t                                    token,
    input  logic                                          last_valid,
    output logic                                          carrier_ctx_req_valid,
    output nzc_ctx_req_t                                  carrier_ctx_req,
    input  logic                                          ctx_carrier_req_ready,
    input  logic                                          ctx_carrier_rsp_valid,
    output logic                                          carrier_engine_saved_valid,
    output logic                     [ NZC_CARRIER_W-1:0] carrier_engine_saved_carrier,
    output logic                                          job_start,
    output logic                                          job_capture,
    output logic                     [ NZC_CARRIER_W-1:0] job_carrier,
    output nzc_mod_e                                      job_modulation,
    output logic                                          job_timing_lock,
    output logic                                          job_fresh,
    output logic                                          job_los,
    output nzc_mod_e                                      load_modulation,
    output logic                                          load_timing_lock,
    output logic                                          load_disc,
    output logic                                          load_ctx_lost,
    output logic                                          load_init,
    output logic                                          load_cfg0,
    output logic                                          load_cfg1,
    output logic                                          load_state0,
    output logic                                          load_state1,
    output logic                                          load_state2,
    input  nzc_carrier_state_phase_t                      save_phase,
    input  nzc_carrier_state_lock_t                       save_lock,
    input  logic                     [NZC_CTX_WORD_W-1:0] save_history
);

  localparam int unsigned CAPTURE_CYCLE = 23;
  localparam int unsigned COUNT_W = 5;
  localparam int unsigned STATE_WORDS = NZC_HAS_OQPSK ? 3 : 2;
  localparam int unsigned LOAD_WORDS = 2 + STATE_WORDS;

  logic job_active_q;
  logic [NZC_CARRIER_W-1:0] job_carrier_q;
  logic capture_run_q;
  logic [COUNT_W-1:0] capture_count_q;
  logic capture_fire;
  logic close_report_fire;
  logic [NZC_CARRIER_W-1:0] close_carrier;
  logic load_pending_q;
  logic load_started_q;
  logic load_start;
  logic [NZC_CARRIER_W-1:0] load_carrier_q;
  logic load_fresh_q;
  logic load_disc_q;
  logic load_ctx_lost_q;
  logic load_timing_lock_q;
  logic load_los_q;
  logic job_timing_lock_q;
  logic job_fresh_q;
  logic job_los_q;
  nzc_mod_e load_mod_q;
  nzc_mod_e mod_q;
  logic [2:0] load_issue_q;
  logic [2:0] load_rsp_q;
  logic [2:0] load_wait_q;
  logic [2:0] load_count;
  logic load_req;
  logic rsp_cfg0;
  logic rsp_cfg1;
  logic rsp_state0;
  logic rsp_state1;
  logic rsp_state2;
  logic save_pending_q;
  logic [NZC_CARRIER_W-1:0] save_carrier_q;
  logic [1:0] save_issue_q;
  logic save_last;
  logic save_done;
  nzc_carrier_ctx_word_t save_word0_q;
  nzc_carrier_ctx_word_t save_word1_q;
  nzc_carrier_ctx_word_t save_word2_q;
  logic save_req;
  logic stall_save_q;
  logic req_fire;

  // capture of the finished job
  assign capture_fire = capture_run_q && capture_count_q == COUNT_W'(CAPTURE_CYCLE - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_run_q   <= 1'b0;
      capture_count_q <= '0;
    end else if (last_valid) begin
      capture_run_q   <= 1'b1;
      capture_count_q <= '0;
    end else if (capture_fire) begin
      capture_run_q <= 1'b0;
    end else if (capture_run_q) begin
      capture_count_q <= capture_count_q + 1'b1;
    end
  end

  // close jobs touch no state and report saved after the same delay
  nzc_engine_close #(
      .DELAY(CAPTURE_CYCLE)
  ) u_close (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (token_valid && token.job.flags.close),
      .start_carrier (token.job.carrier),
      .report_busy   (save_done || save_pending_q),
      .report_valid  (close_report_fire),
      .report_carrier(close_carrier)
  );

  // loads: configuration 0 and 1, then state 0 and 1 unless fresh
  assign load_count = load_fresh_q ? 3'd2 : 3'(LOAD_WORDS);
  assign load_start = load_pending_q && !load_started_q && !capture_run_q;
  assign load_req   = load_started_q && load_issue_q < load_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_pending_q <= 1'b0;
      load_started_q <= 1'b0;
      load_carrier_q <= '0;
      load_fresh_q <= 1'b0;
      load_disc_q <= 1'b0;
      load_ctx_lost_q <= 1'b0;
      load_timing_lock_q <= 1'b0;
      load_los_q <= 1'b0;
      load_mod_q <= NZC_MOD_QPSK;
      load_issue_q <= '0;
    end else if (token_valid && !token.job.flags.close) begin
      load_pending_q <= 1'b1;
      load_started_q <= 1'b0;
      load_carrier_q <= token.job.carrier;
      load_fresh_q <= token.fresh;
      load_disc_q <= token.job.flags.disc;
      load_ctx_lost_q <= token.ctx_lost;
      load_timing_lock_q <= token.timing_lock;
      load_los_q <= token.job.flags.los;
      load_mod_q <= !NZC_HAS_OQPSK && token.modulation == NZC_MOD_OQPSK ? NZC_MOD_QPSK
          : token.modulation;
      load_issue_q <= '0;
    end else if (load_start) begin
      load_started_q <= 1'b1;
    end else if (load_req && !save_req && req_fire) begin
      load_issue_q <= load_issue_q + 1'b1;
      if (load_issue_q + 1'b1 == load_count) begin
        load_pending_q <= 1'b0;
        load_started_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_rsp_q  <= '0;
      load_wait_q <= '0;
    end else begin
      if (load_start) begin
        load_rsp_q <= '0;
      end else if (ctx_carrier_rsp_valid) begin
        load_rsp_q <= load_rsp_q + 1'b1;
      end
      if (load_start) begin
        load_wait_q <= load_count;
      end else if (ctx_carrier_rsp_valid && load_wait_q != '0) begin
        load_wait_q <= load_wait_q - 1'b1;
      end
    end
  end

  // context responses
  assign rsp_cfg0   = ctx_carrier_rsp_valid && load_wait_q != '0 && load_rsp_q == 3'd0;
  assign rsp_cfg1   = ctx_carrier_rsp_valid && load_wait_q != '0 && load_rsp_q == 3'd1;
  assign rsp_state0 = ctx_carrier_rsp_valid && load_wait_q != '0 && load_rsp_q == 3'd2;
  assign rsp_state1 = ctx_carrier_rsp_valid && load_wait_q != '0 && load_rsp_q == 3'd3;
  assign rsp_state2 = ctx_carrier_rsp_valid && load_wait_q != '0 && load_rsp_q == 3'd4;
  assign load_init  = rsp_cfg1 && load_fresh_q;

  // job in the working registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_active_q <= 1'b0;
      job_carrier_q <= '0;
      job_timing_lock_q <= 1'b0;
      job_fresh_q <= 1'b0;
      job_los_q <= 1'b0;
      mod_q <= NZC_MOD_QPSK;
    end else if (load_start) begin
      job_active_q <= 1'b1;
      job_carrier_q <= load_carrier_q;
      job_timing_lock_q <= load_timing_lock_q;
      job_fresh_q <= load_fresh_q;
      job_los_q <= load_los_q;
      mod_q <= load_mod_q;
    end else if (capture_fire) begin
      job_active_q <= 1'b0;
    end
  end

  // saves of the captured state
  assign save_last = save_issue_q == 2'(STATE_WORDS - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      save_pending_q <= 1'b0;
      save_carrier_q <= '0;
      save_issue_q   <= '0;
    end else if (capture_fire && job_active_q) begin
      save_pending_q <= 1'b1;
      save_carrier_q <= job_carrier_q;
      save_issue_q   <= '0;
    end else if (save_req && req_fire) begin
      save_issue_q <= save_issue_q + 1'b1;
      if (save_last) begin
        save_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (capture_fire) begin
      save_word0_q.state_phase <= save_phase;
      save_word1_q.state_lock <= save_lock;
      save_word2_q <= nzc_carrier_ctx_word_t'(save_history);
    end
  end

  // a refused request is held, so a save is never overtaken once presented
  assign save_req = save_pending_q && (stall_save_q || !load_req);
  assign carrier_ctx_req_valid = load_req || save_req;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_save_q <= 1'b0;
    end else begin
      stall_save_q <= save_req && !ctx_carrier_req_ready;
    end
  end
  assign req_fire  = carrier_ctx_req_valid && ctx_carrier_req_ready;
  assign save_done = save_req && req_fire && save_last;

  always_comb begin
    carrier_ctx_req = '0;
    if (!save_req) begin
      carrier_ctx_req.carrier = load_carrier_q;
      carrier_ctx_req.write = 1'b0;
      carrier_ctx_req.region = load_issue_q < 3'd2 ? NZC_CTX_CFG : NZC_CTX_STATE;
      carrier_ctx_req.word = load_issue_q < 3'd2 ? NZC_CTX_WORD_IDX_W'(load_issue_q)
          : NZC_CTX_WORD_IDX_W'(load_issue_q - 3'd2);
    end else begin
      carrier_ctx_req.carrier = save_carrier_q;
      carrier_ctx_req.write = 1'b1;
      carrier_ctx_req.region = NZC_CTX_STATE;
      carrier_ctx_req.word = NZC_CTX_WORD_IDX_W'(save_issue_q);
      case (save_issue_q)
        2'd0: carrier_ctx_req.wdata = NZC_CTX_WORD_W'(save_word0_q);
        2'd1: carrier_ctx_req.wdata = NZC_CTX_WORD_W'(save_word1_q);
        default: carrier_ctx_req.wdata = NZC_CTX_WORD_W'(save_word2_q);
      endcase
    end
  end

  // saved report, the close report waits for a free cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carrier_engine_saved_valid   <= 1'b0;
      carrier_engine_saved_carrier <= '0;
    end else begin
      carrier_engine_saved_valid <= save_done || close_report_fire;
      if (save_done) begin
        carrier_engine_saved_carrier <= save_carrier_q;
      end else if (close_report_fire) begin
        carrier_engine_saved_carrier <= close_carrier;
      end
    end
  end

  assign job_start = load_start;
  assign job_capture = capture_fire;
  assign job_carrier = job_carrier_q;
  assign job_modulation = mod_q;
  assign job_timing_lock = job_timing_lock_q;
  assign job_fresh = job_fresh_q;
  assign job_los = job_los_q;
  assign load_modulation = load_mod_q;
  assign load_timing_lock = load_timing_lock_q;
  assign load_disc = load_disc_q;
  assign load_ctx_lost = load_ctx_lost_q;
  assign load_cfg0 = rsp_cfg0;
  assign load_cfg1 = rsp_cfg1;
  assign load_state0 = rsp_state0;
  assign load_state1 = rsp_state1;
  assign load_state2 = rsp_state2;

endmodule

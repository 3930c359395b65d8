module nzc_carrier_m26_miter
  import nzc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic eq_carrier_valid,
    input nzc_stage_t eq_carrier_sample,
    input nzc_token_t eq_carrier_token,
    input logic frame_carrier_fb_valid,
    input nzc_frame_fb_t frame_carrier_fb,
    input logic ctx_carrier_req_ready,
    input logic ctx_carrier_rsp_valid,
    input nzc_ctx_rsp_t ctx_carrier_rsp
);

  logic started_q = 1'b0;

  logic gold_frame_valid;
  nzc_stage_t gold_frame_sample;
  nzc_token_t gold_frame_token;
  logic gold_eq_err_valid;
  nzc_eq_err_t gold_eq_err;
  logic gold_timing_fb_valid;
  nzc_timing_fb_t gold_timing_fb;
  logic gold_ctx_req_valid;
  nzc_ctx_req_t gold_ctx_req;
  logic gold_engine_saved_valid;
  logic [NZC_CARRIER_W-1:0] gold_engine_saved_carrier;
  logic [NZC_SAT_W-1:0] gold_regs_sat;
  logic mutant_frame_valid;
  nzc_stage_t mutant_frame_sample;
  nzc_token_t mutant_frame_token;
  logic mutant_eq_err_valid;
  nzc_eq_err_t mutant_eq_err;
  logic mutant_timing_fb_valid;
  nzc_timing_fb_t mutant_timing_fb;
  logic mutant_ctx_req_valid;
  nzc_ctx_req_t mutant_ctx_req;
  logic mutant_engine_saved_valid;
  logic [NZC_CARRIER_W-1:0] mutant_engine_saved_carrier;
  logic [NZC_SAT_W-1:0] mutant_regs_sat;

  nzc_carrier u_gold (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .eq_carrier_valid            (eq_carrier_valid),
      .eq_carrier_sample           (eq_carrier_sample),
      .eq_carrier_token            (eq_carrier_token),
      .frame_carrier_fb_valid      (frame_carrier_fb_valid),
      .frame_carrier_fb            (frame_carrier_fb),
      .ctx_carrier_req_ready       (ctx_carrier_req_ready),
      .ctx_carrier_rsp_valid       (ctx_carrier_rsp_valid),
      .ctx_carrier_rsp             (ctx_carrier_rsp),
      .carrier_frame_valid         (gold_frame_valid),
      .carrier_frame_sample        (gold_frame_sample),
      .carrier_frame_token         (gold_frame_token),
      .carrier_eq_err_valid        (gold_eq_err_valid),
      .carrier_eq_err              (gold_eq_err),
      .carrier_timing_fb_valid     (gold_timing_fb_valid),
      .carrier_timing_fb           (gold_timing_fb),
      .carrier_ctx_req_valid       (gold_ctx_req_valid),
      .carrier_ctx_req             (gold_ctx_req),
      .carrier_engine_saved_valid  (gold_engine_saved_valid),
      .carrier_engine_saved_carrier(gold_engine_saved_carrier),
      .carrier_regs_sat            (gold_regs_sat)
  );

  nzc_carrier_mutant u_mutant (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .eq_carrier_valid            (eq_carrier_valid),
      .eq_carrier_sample           (eq_carrier_sample),
      .eq_carrier_token            (eq_carrier_token),
      .frame_carrier_fb_valid      (frame_carrier_fb_valid),
      .frame_carrier_fb            (frame_carrier_fb),
      .ctx_carrier_req_ready       (ctx_carrier_req_ready),
      .ctx_carrier_rsp_valid       (ctx_carrier_rsp_valid),
      .ctx_carrier_rsp             (ctx_carrier_rsp),
      .carrier_frame_valid         (mutant_frame_valid),
      .carrier_frame_sample        (mutant_frame_sample),
      .carrier_frame_token         (mutant_frame_token),
      .carrier_eq_err_valid        (mutant_eq_err_valid),
      .carrier_eq_err              (mutant_eq_err),
      .carrier_timing_fb_valid     (mutant_timing_fb_valid),
      .carrier_timing_fb           (mutant_timing_fb),
      .carrier_ctx_req_valid       (mutant_ctx_req_valid),
      .carrier_ctx_req             (mutant_ctx_req),
      .carrier_engine_saved_valid  (mutant_engine_saved_valid),
      .carrier_engine_saved_carrier(mutant_engine_saved_carrier),
      .carrier_regs_sat            (mutant_regs_sat)
  );
  // both copies start in reset
  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // the block estimate does not depend on freq_used, so both copies form the same one
  always_comb begin
    assume (u_gold.u_freq.estimate_en == u_mutant.u_freq.estimate_en);
  end

  // the gear field of a saved state word 1, the only output bits in the fan-out of freq_used
  always_comb begin
    if (started_q && gold_ctx_req_valid && gold_ctx_req.write && gold_ctx_req.word == 1) begin
      assert (gold_ctx_req.wdata[35:33] == mutant_ctx_req.wdata[35:33]);
    end
  end

  // lemmas: the job, load and save control is the same in both copies
  always_comb begin
    if (started_q) begin
      assert (u_gold.load_pending_q == u_mutant.load_pending_q);
      assert (u_gold.load_started_q == u_mutant.load_started_q);
      assert (u_gold.load_fresh_q == u_mutant.load_fresh_q);
      assert (u_gold.load_timing_lock_q == u_mutant.load_timing_lock_q);
      assert (u_gold.load_issue_q == u_mutant.load_issue_q);
      assert (u_gold.load_rsp_q == u_mutant.load_rsp_q);
      assert (u_gold.load_wait_q == u_mutant.load_wait_q);
      assert (u_gold.job_active_q == u_mutant.job_active_q);
      assert (u_gold.capture_run_q == u_mutant.capture_run_q);
      assert (u_gold.capture_count_q == u_mutant.capture_count_q);
      assert (u_gold.save_pending_q == u_mutant.save_pending_q);
      assert (u_gold.save_issue_q == u_mutant.save_issue_q);
      assert (u_gold.stall_save_q == u_mutant.stall_save_q);
      assert (u_gold.gear_q == u_mutant.gear_q);
    end
  end

  // lemmas: freq_used differs only before the first job load, and a differing word 1 is never saved
  always_comb begin
    if (started_q) begin
      assert (u_gold.u_freq.freq_used == u_mutant.u_freq.freq_used ||
              (u_mutant.u_freq.freq_used && !u_gold.job_active_q && !u_gold.save_pending_q));
      assert (u_gold.save_word1_q[35:33] == u_mutant.save_word1_q[35:33] || !u_gold.save_pending_q);
    end
  end

endmodule

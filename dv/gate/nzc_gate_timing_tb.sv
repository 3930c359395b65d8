module nzc_gate_timing_tb;
  import nzc_pkg::*;
  import nzc_gate_pkg::*;

  localparam int unsigned LEAD_IDX_W = 12;
  localparam int unsigned CHECK_CYCLES = 1400;

  logic clk;
  logic rst_n;
  logic engine_timing_fetch_valid;
  nzc_job_t engine_timing_fetch_job;
  logic timing_engine_fetch_done;
  logic engine_timing_start;
  nzc_mod_e mf_timing_modulation;
  logic mf_timing_ctx_lost;
  logic [LEAD_IDX_W-1:0] timing_mf_index;
  nzc_cplx_t [3:0] mf_timing_window;
  logic timing_ctx_req_valid;
  nzc_ctx_req_t timing_ctx_req;
  logic ctx_timing_req_ready;
  logic ctx_timing_rsp_valid;
  nzc_ctx_rsp_t ctx_timing_rsp;
  logic carrier_timing_fb_valid;
  nzc_timing_fb_t carrier_timing_fb;
  logic timing_eq_valid;
  nzc_stage_t timing_eq_sample;
  nzc_token_t timing_eq_token;
  logic timing_buf_done_valid;
  nzc_buf_done_t timing_buf_done;
  logic timing_engine_saved_valid;
  logic [NZC_CARRIER_W-1:0] timing_engine_saved_carrier;
  logic [NZC_SAT_W-1:0] timing_regs_sat;

  nzc_timing u_timing (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .engine_timing_fetch_valid  (engine_timing_fetch_valid),
      .engine_timing_fetch_job    (engine_timing_fetch_job),
      .timing_engine_fetch_done   (timing_engine_fetch_done),
      .engine_timing_start        (engine_timing_start),
      .mf_timing_modulation       (mf_timing_modulation),
      .mf_timing_ctx_lost         (mf_timing_ctx_lost),
      .timing_mf_index            (timing_mf_index),
      .mf_timing_window           (mf_timing_window),
      .timing_ctx_req_valid       (timing_ctx_req_valid),
      .timing_ctx_req             (timing_ctx_req),
      .ctx_timing_req_ready       (ctx_timing_req_ready),
      .ctx_timing_rsp_valid       (ctx_timing_rsp_valid),
      .ctx_timing_rsp             (ctx_timing_rsp),
      .carrier_timing_fb_valid    (carrier_timing_fb_valid),
      .carrier_timing_fb          (carrier_timing_fb),
      .timing_eq_valid            (timing_eq_valid),
      .timing_eq_sample           (timing_eq_sample),
      .timing_eq_token            (timing_eq_token),
      .timing_buf_done_valid      (timing_buf_done_valid),
      .timing_buf_done            (timing_buf_done),
      .timing_engine_saved_valid  (timing_engine_saved_valid),
      .timing_engine_saved_carrier(timing_engine_saved_carrier),
      .timing_regs_sat            (timing_regs_sat)
  );

  int unsigned ctx_writes;

  nzc_gate_ctx_model u_ctx_model (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(timing_ctx_req_valid),
      .req      (timing_ctx_req),
      .req_ready(ctx_timing_req_ready),
      .rsp_valid(ctx_timing_rsp_valid),
      .rsp      (ctx_timing_rsp),
      .writes   (ctx_writes)
  );

  // the lead fifo as a tone of filtered samples, four from the read index on
  for (genvar tap = 0; tap < 4; tap++) begin : g_window
    assign mf_timing_window[tap].re = 16'(((int'(timing_mf_index) + tap) % 8) * 2048 - 7168);
    assign mf_timing_window[tap].im = 16'(((int'(timing_mf_index) + tap + 2) % 8) * 2048 - 7168);
  end

  initial begin
    engine_timing_fetch_valid = 1'b0;
    engine_timing_fetch_job = '0;
    engine_timing_start = 1'b0;
    mf_timing_modulation = NZC_MOD_QPSK;
    mf_timing_ctx_lost = 1'b0;
    carrier_timing_fb_valid = 1'b0;
    carrier_timing_fb = '0;
  end

  nzc_gate_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  int unsigned errors = 0;
  int unsigned starts = 0;
  int unsigned tokens = 0;
  int unsigned samples = 0;
  int unsigned dones = 0;
  int unsigned saved = 0;

  // sample values are data; the stream flags, the token with its valid and every report are control
  task automatic check_known(input string phase, input int unsigned cycle);
    if ($isunknown(
            timing_engine_fetch_done
        ) || $isunknown(
            timing_mf_index
        ) || $isunknown(
            timing_ctx_req_valid
        ) || (timing_ctx_req_valid && $isunknown(
            timing_ctx_req
        )) || $isunknown(
            timing_eq_valid
        ) || (timing_eq_valid && $isunknown(
            {timing_eq_sample.tok, timing_eq_sample.last, timing_eq_sample.sym, timing_eq_sample.evt}
        )) || (timing_eq_valid && timing_eq_sample.tok && $isunknown(
            timing_eq_token
        )) || $isunknown(
            timing_buf_done_valid
        ) || (timing_buf_done_valid && $isunknown(
            timing_buf_done
        )) || $isunknown(
            timing_engine_saved_valid
        ) || (timing_engine_saved_valid && $isunknown(
            timing_engine_saved_carrier
        )) || $isunknown(
            timing_regs_sat
        )) begin
      errors++;
      $display(
          "ERROR: unknown output %s cycle %0d: fetch done %b index %h ctx %b valid %b done %b saved %b",
          phase, cycle, timing_engine_fetch_done, timing_mf_index, timing_ctx_req_valid,
          timing_eq_valid, timing_buf_done_valid, timing_engine_saved_valid);
    end
  endtask

  // the slot starts once the prefetch is done; one token and 512 samples follow
  always @(posedge clk) begin
    if (rst_n) begin
      engine_timing_start <= 1'b0;
      if (engine_timing_fetch_valid && timing_engine_fetch_done === 1'b1 && starts == 0) begin
        engine_timing_start <= 1'b1;
        engine_timing_fetch_valid <= 1'b0;
        starts++;
      end
      if (timing_eq_valid === 1'b1 && timing_eq_sample.tok === 1'b1) begin
        tokens++;
        if (timing_eq_token.job.carrier !== NZC_CARRIER_W'(GATE_CARRIER) || timing_eq_token.fresh !== 1'b1) begin
          errors++;
          $display("ERROR: token of carrier %0d, fresh %b", timing_eq_token.job.carrier,
                   timing_eq_token.fresh);
        end
      end else if (timing_eq_valid === 1'b1) begin
        if (timing_eq_sample.last !== (samples == NZC_JOB_OUTPUTS - 1)) begin
          errors++;
          $display("ERROR: sample %0d has last %b", samples, timing_eq_sample.last);
        end
        samples++;
      end
      if (timing_buf_done_valid === 1'b1) dones++;
      if (timing_engine_saved_valid === 1'b1) begin
        saved++;
        if (timing_engine_saved_carrier !== NZC_CARRIER_W'(GATE_CARRIER)) begin
          errors++;
          $display("ERROR: carrier %0d saved, not %0d", timing_engine_saved_carrier, GATE_CARRIER);
        end
      end
    end
  end

  initial begin
    @(posedge clk);
    #1;
    check_known("in reset", 0);
    @(posedge rst_n);

    // a fresh job is queued in the first cycle after reset
    engine_timing_fetch_valid = 1'b1;
    engine_timing_fetch_job   = fresh_job();
    for (int unsigned cycle = 1; cycle <= CHECK_CYCLES; cycle++) begin
      @(posedge clk);
      #1;
      check_known("after reset", cycle);
    end
    if (starts != 1 || tokens != 1 || samples != NZC_JOB_OUTPUTS || dones != 1 || saved != 1) begin
      errors++;
      $display("ERROR: %0d starts, %0d tokens, %0d samples, %0d resume reports, %0d saves", starts,
               tokens, samples, dones, saved);
    end
    if (errors == 0)
      $display(
          "PASS: control outputs known in reset and for %0d cycles after it, one job of %0d samples",
          CHECK_CYCLES,
          samples
      );
    else $display("FAIL: %0d errors", errors);
    $finish;
  end
endmodule

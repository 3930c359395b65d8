module nzc_gate_eq_tb;
  import nzc_pkg::*;
  import nzc_gate_pkg::*;

  localparam int unsigned CHECK_CYCLES = 1400;

  logic clk;
  logic rst_n;
  logic timing_eq_valid;
  nzc_stage_t timing_eq_sample;
  nzc_token_t timing_eq_token;
  logic eq_carrier_valid;
  nzc_stage_t eq_carrier_sample;
  nzc_token_t eq_carrier_token;
  logic carrier_eq_err_valid;
  nzc_eq_err_t carrier_eq_err;
  logic eq_ctx_req_valid;
  nzc_ctx_req_t eq_ctx_req;
  logic ctx_eq_req_ready;
  logic ctx_eq_rsp_valid;
  nzc_ctx_rsp_t ctx_eq_rsp;
  logic eq_engine_saved_valid;
  logic [NZC_CARRIER_W-1:0] eq_engine_saved_carrier;
  logic [NZC_SAT_W-1:0] eq_regs_sat;

  nzc_eq u_eq (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .timing_eq_valid        (timing_eq_valid),
      .timing_eq_sample       (timing_eq_sample),
      .timing_eq_token        (timing_eq_token),
      .eq_carrier_valid       (eq_carrier_valid),
      .eq_carrier_sample      (eq_carrier_sample),
      .eq_carrier_token       (eq_carrier_token),
      .carrier_eq_err_valid   (carrier_eq_err_valid),
      .carrier_eq_err         (carrier_eq_err),
      .eq_ctx_req_valid       (eq_ctx_req_valid),
      .eq_ctx_req             (eq_ctx_req),
      .ctx_eq_req_ready       (ctx_eq_req_ready),
      .ctx_eq_rsp_valid       (ctx_eq_rsp_valid),
      .ctx_eq_rsp             (ctx_eq_rsp),
      .eq_engine_saved_valid  (eq_engine_saved_valid),
      .eq_engine_saved_carrier(eq_engine_saved_carrier),
      .eq_regs_sat            (eq_regs_sat)
  );

  int unsigned ctx_writes;

  nzc_gate_ctx_model u_ctx_model (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(eq_ctx_req_valid),
      .req      (eq_ctx_req),
      .req_ready(ctx_eq_req_ready),
      .rsp_valid(ctx_eq_rsp_valid),
      .rsp      (ctx_eq_rsp),
      .writes   (ctx_writes)
  );

  nzc_gate_stage_model u_stage_model (
      .clk   (clk),
      .rst_n (rst_n),
      .valid (timing_eq_valid),
      .sample(timing_eq_sample),
      .token (timing_eq_token)
  );

  initial begin
    carrier_eq_err_valid = 1'b0;
    carrier_eq_err = '0;
  end

  nzc_gate_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  int unsigned errors = 0;
  int unsigned tokens = 0;
  int unsigned samples = 0;
  int unsigned saved = 0;

  // sample values are data; the stream flags, the token with its valid and every report are control
  task automatic check_known(input string phase, input int unsigned cycle);
    if ($isunknown(
            eq_carrier_valid
        ) || (eq_carrier_valid && $isunknown(
            {eq_carrier_sample.tok, eq_carrier_sample.last, eq_carrier_sample.sym, eq_carrier_sample.evt}
        )) || (eq_carrier_valid && eq_carrier_sample.tok && $isunknown(
            eq_carrier_token
        )) || $isunknown(
            eq_ctx_req_valid
        ) || (eq_ctx_req_valid && $isunknown(
            eq_ctx_req
        )) || $isunknown(
            eq_engine_saved_valid
        ) || (eq_engine_saved_valid && $isunknown(
            eq_engine_saved_carrier
        )) || $isunknown(
            eq_regs_sat
        )) begin
      errors++;
      $display("ERROR: unknown output %s cycle %0d: valid %b ctx %b saved %b sat %h", phase, cycle,
               eq_carrier_valid, eq_ctx_req_valid, eq_engine_saved_valid, eq_regs_sat);
    end
  endtask

  // the job passes with its token and 512 samples, and the carrier is saved after it
  always @(posedge clk) begin
    if (rst_n) begin
      if (eq_carrier_valid === 1'b1 && eq_carrier_sample.tok === 1'b1) begin
        tokens++;
        if (eq_carrier_token.job.carrier !== NZC_CARRIER_W'(GATE_CARRIER)) begin
          errors++;
          $display("ERROR: token of carrier %0d, not %0d", eq_carrier_token.job.carrier,
                   GATE_CARRIER);
        end
      end else if (eq_carrier_valid === 1'b1) begin
        samples++;
      end
      if (eq_engine_saved_valid === 1'b1) begin
        saved++;
        if (eq_engine_saved_carrier !== NZC_CARRIER_W'(GATE_CARRIER)) begin
          errors++;
          $display("ERROR: carrier %0d saved, not %0d", eq_engine_saved_carrier, GATE_CARRIER);
        end
      end
    end
  end

  initial begin
    @(posedge clk);
    #1;
    check_known("in reset", 0);
    @(posedge rst_n);
    for (int unsigned cycle = 1; cycle <= CHECK_CYCLES; cycle++) begin
      @(posedge clk);
      #1;
      check_known("after reset", cycle);
    end
    if (tokens != 1 || samples != NZC_JOB_OUTPUTS || saved != 1) begin
      errors++;
      $display("ERROR: %0d tokens, %0d samples, %0d saves", tokens, samples, saved);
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

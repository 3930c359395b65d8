module nzc_gate_carrier_tb;
  import nzc_pkg::*;
  import nzc_gate_pkg::*;

  localparam int unsigned CHECK_CYCLES = 1400;

  logic clk;
  logic rst_n;
  logic eq_carrier_valid;
  nzc_stage_t eq_carrier_sample;
  nzc_token_t eq_carrier_token;
  logic carrier_frame_valid;
  nzc_stage_t carrier_frame_sample;
  nzc_token_t carrier_frame_token;
  logic frame_carrier_fb_valid;
  nzc_frame_fb_t frame_carrier_fb;
  logic carrier_eq_err_valid;
  nzc_eq_err_t carrier_eq_err;
  logic carrier_timing_fb_valid;
  nzc_timing_fb_t carrier_timing_fb;
  logic carrier_ctx_req_valid;
  nzc_ctx_req_t carrier_ctx_req;
  logic ctx_carrier_req_ready;
  logic ctx_carrier_rsp_valid;
  nzc_ctx_rsp_t ctx_carrier_rsp;
  logic carrier_engine_saved_valid;
  logic [NZC_CARRIER_W-1:0] carrier_engine_saved_carrier;
  logic [NZC_SAT_W-1:0] carrier_regs_sat;

  nzc_carrier u_carrier (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .eq_carrier_valid            (eq_carrier_valid),
      .eq_carrier_sample           (eq_carrier_sample),
      .eq_carrier_token            (eq_carrier_token),
      .carrier_frame_valid         (carrier_frame_valid),
      .carrier_frame_sample        (carrier_frame_sample),
      .carrier_frame_token         (carrier_frame_token),
      .frame_carrier_fb_valid      (frame_carrier_fb_valid),
      .frame_carrier_fb            (frame_carrier_fb),
      .carrier_eq_err_valid        (carrier_eq_err_valid),
      .carrier_eq_err              (carrier_eq_err),
      .carrier_timing_fb_valid     (carrier_timing_fb_valid),
      .carrier_timing_fb           (carrier_timing_fb),
      .carrier_ctx_req_valid       (carrier_ctx_req_valid),
      .carrier_ctx_req             (carrier_ctx_req),
      .ctx_carrier_req_ready       (ctx_carrier_req_ready),
      .ctx_carrier_rsp_valid       (ctx_carrier_rsp_valid),
      .ctx_carrier_rsp             (ctx_carrier_rsp),
      .carrier_engine_saved_valid  (carrier_engine_saved_valid),
      .carrier_engine_saved_carrier(carrier_engine_saved_carrier),
      .carrier_regs_sat            (carrier_regs_sat)
  );

  int unsigned ctx_writes;

  nzc_gate_ctx_model u_ctx_model (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(carrier_ctx_req_valid),
      .req      (carrier_ctx_req),
      .req_ready(ctx_carrier_req_ready),
      .rsp_valid(ctx_carrier_rsp_valid),
      .rsp      (ctx_carrier_rsp),
      .writes   (ctx_writes)
  );

  nzc_gate_stage_model u_stage_model (
      .clk   (clk),
      .rst_n (rst_n),
      .valid (eq_carrier_valid),
      .sample(eq_carrier_sample),
      .token (eq_carrier_token)
  );

  initial begin
    frame_carrier_fb_valid = 1'b0;
    frame_carrier_fb = '0;
  end

  nzc_gate_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  int unsigned errors = 0;
  int unsigned tokens = 0;
  int unsigned samples = 0;
  int unsigned lasts = 0;
  int unsigned saved = 0;

  // sample values and error values are data; the stream flags, the token with its valid, the feedback
  // valids with their carriers and every report are control
  task automatic check_known(input string phase, input int unsigned cycle);
    if ($isunknown(
            carrier_frame_valid
        ) || (carrier_frame_valid && $isunknown(
            {carrier_frame_sample.tok, carrier_frame_sample.last, carrier_frame_sample.sym,
             carrier_frame_sample.evt}
        )) || (carrier_frame_valid && carrier_frame_sample.tok && $isunknown(
            carrier_frame_token
        )) || $isunknown(
            carrier_eq_err_valid
        ) || (carrier_eq_err_valid && $isunknown(
            {carrier_eq_err.carrier, carrier_eq_err.dd, carrier_eq_err.known}
        )) || $isunknown(
            carrier_timing_fb_valid
        ) || (carrier_timing_fb_valid && $isunknown(
            carrier_timing_fb.carrier
        )) || $isunknown(
            carrier_ctx_req_valid
        ) || (carrier_ctx_req_valid && $isunknown(
            carrier_ctx_req
        )) || $isunknown(
            carrier_engine_saved_valid
        ) || (carrier_engine_saved_valid && $isunknown(
            carrier_engine_saved_carrier
        )) || $isunknown(
            carrier_regs_sat
        )) begin
      errors++;
      $display(
          "ERROR: unknown output %s cycle %0d: valid %b error %b feedback %b ctx %b saved %b sat %h",
          phase, cycle, carrier_frame_valid, carrier_eq_err_valid, carrier_timing_fb_valid,
          carrier_ctx_req_valid, carrier_engine_saved_valid, carrier_regs_sat);
    end
  endtask

  // the job passes with its token and one last sample, and the carrier is saved after it
  always @(posedge clk) begin
    if (rst_n) begin
      if (carrier_frame_valid === 1'b1 && carrier_frame_sample.tok === 1'b1) begin
        tokens++;
        if (carrier_frame_token.job.carrier !== NZC_CARRIER_W'(GATE_CARRIER)) begin
          errors++;
          $display("ERROR: token of carrier %0d, not %0d", carrier_frame_token.job.carrier,
                   GATE_CARRIER);
        end
      end else if (carrier_frame_valid === 1'b1) begin
        samples++;
        if (carrier_frame_sample.last === 1'b1) lasts++;
      end
      if (carrier_engine_saved_valid === 1'b1) begin
        saved++;
        if (carrier_engine_saved_carrier !== NZC_CARRIER_W'(GATE_CARRIER)) begin
          errors++;
          $display("ERROR: carrier %0d saved, not %0d", carrier_engine_saved_carrier, GATE_CARRIER);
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
    if (tokens != 1 || samples == 0 || lasts != 1 || saved != 1) begin
      errors++;
      $display("ERROR: %0d tokens, %0d samples, %0d last samples, %0d saves", tokens, samples,
               lasts, saved);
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

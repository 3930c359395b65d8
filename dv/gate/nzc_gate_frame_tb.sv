module nzc_gate_frame_tb;
  import nzc_pkg::*;
  import nzc_gate_pkg::*;

  localparam int unsigned CHECK_CYCLES = 1400;

  logic clk;
  logic rst_n;
  logic carrier_frame_valid;
  nzc_stage_t carrier_frame_sample;
  nzc_token_t carrier_frame_token;
  logic frame_carrier_fb_valid;
  nzc_frame_fb_t frame_carrier_fb;
  logic frame_ctx_req_valid;
  nzc_ctx_req_t frame_ctx_req;
  logic ctx_frame_req_ready;
  logic ctx_frame_rsp_valid;
  nzc_ctx_rsp_t ctx_frame_rsp;
  logic frame_dma_valid;
  nzc_eng_out_t frame_dma_out;
  logic frame_engine_saved_valid;
  logic [NZC_CARRIER_W-1:0] frame_engine_saved_carrier;
  logic frame_regs_status_valid;
  nzc_eng_status_t frame_regs_status;
  logic [NZC_SAT_W-1:0] frame_regs_sat;

  nzc_frame u_frame (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .carrier_frame_valid       (carrier_frame_valid),
      .carrier_frame_sample      (carrier_frame_sample),
      .carrier_frame_token       (carrier_frame_token),
      .frame_carrier_fb_valid    (frame_carrier_fb_valid),
      .frame_carrier_fb          (frame_carrier_fb),
      .frame_ctx_req_valid       (frame_ctx_req_valid),
      .frame_ctx_req             (frame_ctx_req),
      .ctx_frame_req_ready       (ctx_frame_req_ready),
      .ctx_frame_rsp_valid       (ctx_frame_rsp_valid),
      .ctx_frame_rsp             (ctx_frame_rsp),
      .frame_dma_valid           (frame_dma_valid),
      .frame_dma_out             (frame_dma_out),
      .frame_engine_saved_valid  (frame_engine_saved_valid),
      .frame_engine_saved_carrier(frame_engine_saved_carrier),
      .frame_regs_status_valid   (frame_regs_status_valid),
      .frame_regs_status         (frame_regs_status),
      .frame_regs_sat            (frame_regs_sat)
  );

  int unsigned ctx_writes;

  nzc_gate_ctx_model u_ctx_model (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(frame_ctx_req_valid),
      .req      (frame_ctx_req),
      .req_ready(ctx_frame_req_ready),
      .rsp_valid(ctx_frame_rsp_valid),
      .rsp      (ctx_frame_rsp),
      .writes   (ctx_writes)
  );

  nzc_gate_stage_model u_stage_model (
      .clk   (clk),
      .rst_n (rst_n),
      .valid (carrier_frame_valid),
      .sample(carrier_frame_sample),
      .token (carrier_frame_token)
  );

  nzc_gate_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  int unsigned errors = 0;
  int unsigned job_ends = 0;
  int unsigned statuses = 0;
  int unsigned saved = 0;

  // output data, LLRs and the measured snr are data; valids, the feedback and output carriers and kinds,
  // the status flags and every report are control
  task automatic check_known(input string phase, input int unsigned cycle);
    if ($isunknown(
            frame_carrier_fb_valid
        ) || (frame_carrier_fb_valid && $isunknown(
            {frame_carrier_fb.carrier, frame_carrier_fb.rotate, frame_carrier_fb.pilot}
        )) || $isunknown(
            frame_ctx_req_valid
        ) || (frame_ctx_req_valid && $isunknown(
            frame_ctx_req
        )) || $isunknown(
            frame_dma_valid
        ) || (frame_dma_valid && $isunknown(
            {frame_dma_out.kind, frame_dma_out.carrier, frame_dma_out.seq}
        )) || $isunknown(
            frame_engine_saved_valid
        ) || (frame_engine_saved_valid && $isunknown(
            frame_engine_saved_carrier
        )) || $isunknown(
            frame_regs_status_valid
        ) || (frame_regs_status_valid && $isunknown(
            {frame_regs_status.carrier, frame_regs_status.lock, frame_regs_status.evt}
        )) || $isunknown(
            frame_regs_sat
        )) begin
      errors++;
      $display(
          "ERROR: unknown output %s cycle %0d: feedback %b ctx %b dma %b saved %b status %b sat %h",
          phase, cycle, frame_carrier_fb_valid, frame_ctx_req_valid, frame_dma_valid,
          frame_engine_saved_valid, frame_regs_status_valid, frame_regs_sat);
    end
  endtask

  // the job ends with one job end entry to the DMA and one status, and the carrier is saved after it
  always @(posedge clk) begin
    if (rst_n) begin
      if (frame_dma_valid === 1'b1 && frame_dma_out.kind === NZC_OUT_JOB_END) begin
        job_ends++;
        if (frame_dma_out.carrier !== NZC_CARRIER_W'(GATE_CARRIER)) begin
          errors++;
          $display("ERROR: job end of carrier %0d, not %0d", frame_dma_out.carrier, GATE_CARRIER);
        end
      end
      if (frame_regs_status_valid === 1'b1) statuses++;
      if (frame_engine_saved_valid === 1'b1) begin
        saved++;
        if (frame_engine_saved_carrier !== NZC_CARRIER_W'(GATE_CARRIER)) begin
          errors++;
          $display("ERROR: carrier %0d saved, not %0d", frame_engine_saved_carrier, GATE_CARRIER);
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
    if (job_ends != 1 || statuses != 1 || saved != 1) begin
      errors++;
      $display("ERROR: %0d job ends, %0d statuses, %0d saves", job_ends, statuses, saved);
    end
    if (errors == 0)
      $display(
          "PASS: control outputs known in reset and for %0d cycles after it, one job ended and saved",
          CHECK_CYCLES
      );
    else $display("FAIL: %0d errors", errors);
    $finish;
  end
endmodule

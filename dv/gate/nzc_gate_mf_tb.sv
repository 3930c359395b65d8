module nzc_gate_mf_tb;
  import nzc_pkg::*;
  import nzc_gate_pkg::*;

  localparam int unsigned LEAD_IDX_W = 12;
  localparam int unsigned CHECK_CYCLES = 1400;

  logic clk;
  logic rst_n;
  logic engine_mf_fetch_valid;
  nzc_job_t engine_mf_fetch_job;
  logic mf_engine_fetch_done;
  logic engine_mf_start;
  nzc_mod_e mf_timing_modulation;
  logic mf_timing_ctx_lost;
  logic mf_buf_rd_valid;
  nzc_buf_rd_t mf_buf_rd;
  logic buf_mf_rd_valid;
  logic [NZC_BUF_DATA_W-1:0] buf_mf_rd_data;
  logic mf_ctx_req_valid;
  nzc_ctx_req_t mf_ctx_req;
  logic ctx_mf_req_ready;
  logic ctx_mf_rsp_valid;
  nzc_ctx_rsp_t ctx_mf_rsp;
  logic [LEAD_IDX_W-1:0] timing_mf_index;
  nzc_cplx_t [3:0] mf_timing_window;
  logic [LEAD_IDX_W-1:0] mf_timing_count;
  logic mf_engine_saved_valid;
  logic [NZC_CARRIER_W-1:0] mf_engine_saved_carrier;
  logic [NZC_SAT_W-1:0] mf_regs_sat;

  nzc_mf u_mf (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .engine_mf_fetch_valid  (engine_mf_fetch_valid),
      .engine_mf_fetch_job    (engine_mf_fetch_job),
      .mf_engine_fetch_done   (mf_engine_fetch_done),
      .engine_mf_start        (engine_mf_start),
      .mf_timing_modulation   (mf_timing_modulation),
      .mf_timing_ctx_lost     (mf_timing_ctx_lost),
      .mf_buf_rd_valid        (mf_buf_rd_valid),
      .mf_buf_rd              (mf_buf_rd),
      .buf_mf_rd_valid        (buf_mf_rd_valid),
      .buf_mf_rd_data         (buf_mf_rd_data),
      .mf_ctx_req_valid       (mf_ctx_req_valid),
      .mf_ctx_req             (mf_ctx_req),
      .ctx_mf_req_ready       (ctx_mf_req_ready),
      .ctx_mf_rsp_valid       (ctx_mf_rsp_valid),
      .ctx_mf_rsp             (ctx_mf_rsp),
      .timing_mf_index        (timing_mf_index),
      .mf_timing_window       (mf_timing_window),
      .mf_timing_count        (mf_timing_count),
      .mf_engine_saved_valid  (mf_engine_saved_valid),
      .mf_engine_saved_carrier(mf_engine_saved_carrier),
      .mf_regs_sat            (mf_regs_sat)
  );

  int unsigned ctx_writes;
  int unsigned buf_reads;

  nzc_gate_ctx_model u_ctx_model (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(mf_ctx_req_valid),
      .req      (mf_ctx_req),
      .req_ready(ctx_mf_req_ready),
      .rsp_valid(ctx_mf_rsp_valid),
      .rsp      (ctx_mf_rsp),
      .writes   (ctx_writes)
  );

  nzc_gate_buf_model u_buf_model (
      .clk      (clk),
      .rst_n    (rst_n),
      .rd_valid (mf_buf_rd_valid),
      .rd       (mf_buf_rd),
      .rsp_valid(buf_mf_rd_valid),
      .rsp_data (buf_mf_rd_data),
      .reads    (buf_reads)
  );

  initial begin
    engine_mf_fetch_valid = 1'b0;
    engine_mf_fetch_job = '0;
    engine_mf_start = 1'b0;
    timing_mf_index = '0;
  end

  nzc_gate_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  int unsigned errors = 0;
  int unsigned starts = 0;
  int unsigned saved = 0;

  // the filter window is data; the lead count, requests and reports are control
  task automatic check_known(input string phase, input int unsigned cycle);
    if ($isunknown(
            mf_engine_fetch_done
        ) || $isunknown(
            mf_timing_ctx_lost
        ) || $isunknown(
            mf_buf_rd_valid
        ) || (mf_buf_rd_valid && $isunknown(
            mf_buf_rd
        )) || $isunknown(
            mf_ctx_req_valid
        ) || (mf_ctx_req_valid && $isunknown(
            mf_ctx_req
        )) || $isunknown(
            mf_timing_count
        ) || $isunknown(
            mf_engine_saved_valid
        ) || (mf_engine_saved_valid && $isunknown(
            mf_engine_saved_carrier
        )) || $isunknown(
            mf_regs_sat
        )) begin
      errors++;
      $display(
          "ERROR: unknown output %s cycle %0d: fetch done %b read %b ctx %b count %h saved %b sat %h",
          phase, cycle, mf_engine_fetch_done, mf_buf_rd_valid, mf_ctx_req_valid, mf_timing_count,
          mf_engine_saved_valid, mf_regs_sat);
    end
  endtask

  // the slot starts once the prefetch is done, as the engine starts it, and the carrier is saved after
  // the job; the lead fifo is read as nzc_timing reads it, one filtered sample a cycle
  always @(posedge clk) begin
    if (rst_n) begin
      engine_mf_start <= 1'b0;
      if (engine_mf_fetch_valid && mf_engine_fetch_done === 1'b1 && starts == 0) begin
        engine_mf_start <= 1'b1;
        engine_mf_fetch_valid <= 1'b0;
        starts++;
      end
      if (starts != 0 && mf_timing_count > timing_mf_index + LEAD_IDX_W'(4))
        timing_mf_index <= timing_mf_index + 1'b1;
      if (mf_engine_saved_valid === 1'b1) begin
        saved++;
        if (mf_engine_saved_carrier !== NZC_CARRIER_W'(GATE_CARRIER)) begin
          errors++;
          $display("ERROR: carrier %0d saved, not %0d", mf_engine_saved_carrier, GATE_CARRIER);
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
    engine_mf_fetch_valid = 1'b1;
    engine_mf_fetch_job   = fresh_job();
    for (int unsigned cycle = 1; cycle <= CHECK_CYCLES; cycle++) begin
      @(posedge clk);
      #1;
      check_known("after reset", cycle);
    end
    if (starts != 1 || buf_reads == 0 || saved != 1) begin
      errors++;
      $display("ERROR: %0d starts, %0d buffer reads, %0d saves", starts, buf_reads, saved);
    end
    if (errors == 0)
      $display(
          "PASS: control outputs known in reset and for %0d cycles after it, one job and its save",
          CHECK_CYCLES
      );
    else $display("FAIL: %0d errors", errors);
    $finish;
  end
endmodule

module nzc_gate_regs_tb;
  import nzc_pkg::*;

  localparam int unsigned CARRIERS = NZC_MAX_CARRIERS;
  localparam int unsigned ENGINES = NZC_NUM_ENGINES;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned CHECK_CYCLES = 64;
  localparam int unsigned ACCESS_LIMIT = 16;

  // global registers and their reset values, from the register map
  localparam logic [NZC_APB_ADDR_W-1:0] ADDR_ID = 16'h0000;
  localparam logic [NZC_APB_ADDR_W-1:0] ADDR_BUILD = 16'h0008;
  localparam logic [NZC_APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 16'h0014;
  localparam logic [31:0] ID_VALUE = 32'h4e5a_4344;
  localparam logic [31:0] BUILD_VALUE = 32'h0000_2310;

  logic clk;
  logic rst_n;
  logic psel;
  logic penable;
  logic pwrite;
  logic [NZC_APB_ADDR_W-1:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic irq;
  logic regs_all_clear;
  nzc_ingest_cfg_t regs_ingest_cfg;
  nzc_ingest_stat_t ingest_regs_stat;
  logic ingest_regs_gap;
  logic [NZC_SAT_W-1:0] ingest_regs_sat;
  logic [NZC_TS_W-1:0] ingest_all_timestamp;
  nzc_tuner_cfg_t [CARRIERS-1:0] regs_tuner_cfg;
  logic [CARRIERS-1:0] regs_tuner_epoch;
  nzc_tuner_stat_t [CARRIERS-1:0] tuner_regs_stat;
  logic [CARRIERS-1:0][NZC_SAT_W-1:0] tuner_regs_sat;
  nzc_buf_cfg_t [CARRIERS-1:0] regs_buf_cfg;
  logic [CARRIERS-1:0] regs_buf_epoch;
  nzc_buf_stat_t [CARRIERS-1:0] buf_regs_stat;
  logic [CARRIERS-1:0] buf_regs_overflow;
  nzc_sched_cfg_t regs_sched_cfg;
  nzc_sched_stat_t sched_regs_stat;
  logic [CARRIERS-1:0][NZC_COUNT_W-1:0] sched_regs_jobs;
  logic sched_regs_overrun;
  logic regs_ctx_req_valid;
  nzc_ctx_reg_req_t regs_ctx_req;
  logic ctx_regs_req_ready;
  logic ctx_regs_rsp_valid;
  nzc_ctx_reg_rsp_t ctx_regs_rsp;
  logic [CARRIERS-1:0] regs_ctx_flip;
  logic [CARRIERS-1:0] ctx_regs_flip_done;
  logic [CARRIERS-1:0] ctx_regs_cfg_error;
  nzc_ctx_stat_t [CARRIERS-1:0] ctx_regs_stat;
  logic ctx_all_ready;
  logic [ENGINES-1:0] engine_regs_status_valid;
  nzc_eng_status_t [ENGINES-1:0] engine_regs_status;
  logic [ENGINES-1:0][NZC_SAT_SOURCES-1:0][NZC_SAT_W-1:0] engine_regs_sat;
  nzc_ring_cfg_t [CARRIERS-1:0] regs_dma_ring;
  logic [CARRIERS-1:0][NZC_RING_IDX_W-1:0] regs_dma_rd_idx;
  logic [CARRIERS-1:0] regs_dma_start;
  logic [CARRIERS-1:0] regs_dma_restart;
  nzc_axi_cfg_t regs_dma_axi_cfg;
  nzc_dma_stat_t [CARRIERS-1:0] dma_regs_stat;
  logic [CARRIERS-1:0] dma_regs_error;
  logic [CARRIERS-1:0] dma_regs_frame;

  nzc_regs u_regs (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .psel                    (psel),
      .penable                 (penable),
      .pwrite                  (pwrite),
      .paddr                   (paddr),
      .pwdata                  (pwdata),
      .pstrb                   (pstrb),
      .pprot                   (pprot),
      .pready                  (pready),
      .prdata                  (prdata),
      .pslverr                 (pslverr),
      .irq                     (irq),
      .regs_all_clear          (regs_all_clear),
      .regs_ingest_cfg         (regs_ingest_cfg),
      .ingest_regs_stat        (ingest_regs_stat),
      .ingest_regs_gap         (ingest_regs_gap),
      .ingest_regs_sat         (ingest_regs_sat),
      .ingest_all_timestamp    (ingest_all_timestamp),
      .regs_tuner_cfg          (regs_tuner_cfg),
      .regs_tuner_epoch        (regs_tuner_epoch),
      .tuner_regs_stat         (tuner_regs_stat),
      .tuner_regs_sat          (tuner_regs_sat),
      .regs_buf_cfg            (regs_buf_cfg),
      .regs_buf_epoch          (regs_buf_epoch),
      .buf_regs_stat           (buf_regs_stat),
      .buf_regs_overflow       (buf_regs_overflow),
      .regs_sched_cfg          (regs_sched_cfg),
      .sched_regs_stat         (sched_regs_stat),
      .sched_regs_jobs         (sched_regs_jobs),
      .sched_regs_overrun      (sched_regs_overrun),
      .regs_ctx_req_valid      (regs_ctx_req_valid),
      .regs_ctx_req            (regs_ctx_req),
      .ctx_regs_req_ready      (ctx_regs_req_ready),
      .ctx_regs_rsp_valid      (ctx_regs_rsp_valid),
      .ctx_regs_rsp            (ctx_regs_rsp),
      .regs_ctx_flip           (regs_ctx_flip),
      .ctx_regs_flip_done      (ctx_regs_flip_done),
      .ctx_regs_cfg_error      (ctx_regs_cfg_error),
      .ctx_regs_stat           (ctx_regs_stat),
      .ctx_all_ready           (ctx_all_ready),
      .engine_regs_status_valid(engine_regs_status_valid),
      .engine_regs_status      (engine_regs_status),
      .engine_regs_sat         (engine_regs_sat),
      .regs_dma_ring           (regs_dma_ring),
      .regs_dma_rd_idx         (regs_dma_rd_idx),
      .regs_dma_start          (regs_dma_start),
      .regs_dma_restart        (regs_dma_restart),
      .regs_dma_axi_cfg        (regs_dma_axi_cfg),
      .dma_regs_stat           (dma_regs_stat),
      .dma_regs_error          (dma_regs_error),
      .dma_regs_frame          (dma_regs_frame)
  );

  // idle status inputs and a context store that is ready
  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    ingest_regs_stat = '0;
    ingest_regs_gap = 1'b0;
    ingest_regs_sat = '0;
    ingest_all_timestamp = '0;
    tuner_regs_stat = '0;
    tuner_regs_sat = '0;
    buf_regs_stat = '0;
    buf_regs_overflow = '0;
    sched_regs_stat = '0;
    sched_regs_jobs = '0;
    sched_regs_overrun = 1'b0;
    ctx_regs_req_ready = 1'b1;
    ctx_regs_rsp_valid = 1'b0;
    ctx_regs_rsp = '0;
    ctx_regs_flip_done = '0;
    ctx_regs_cfg_error = '0;
    ctx_regs_stat = '0;
    ctx_all_ready = 1'b1;
    engine_regs_status_valid = '0;
    engine_regs_status = '0;
    engine_regs_sat = '0;
    dma_regs_stat = '0;
    dma_regs_error = '0;
    dma_regs_frame = '0;
  end

  always #1111 clk = ~clk;

  int unsigned errors = 0;
  int unsigned accesses = 0;

  // read data is checked only while pready completes an access; every configuration output is
  // control state
  task automatic check_known(input string phase, input int unsigned cycle);
    if ($isunknown(
            pready
        ) || $isunknown(
            pslverr
        ) || (psel && penable && pready && $isunknown(
            prdata
        )) || $isunknown(
            irq
        ) || $isunknown(
            regs_all_clear
        ) || $isunknown(
            regs_ingest_cfg
        ) || $isunknown(
            regs_tuner_cfg
        ) || $isunknown(
            regs_tuner_epoch
        ) || $isunknown(
            regs_buf_cfg
        ) || $isunknown(
            regs_buf_epoch
        ) || $isunknown(
            regs_sched_cfg
        ) || $isunknown(
            regs_ctx_req_valid
        ) || (regs_ctx_req_valid && $isunknown(
            regs_ctx_req
        )) || $isunknown(
            regs_ctx_flip
        ) || $isunknown(
            regs_dma_ring
        ) || $isunknown(
            regs_dma_rd_idx
        ) || $isunknown(
            regs_dma_start
        ) || $isunknown(
            regs_dma_restart
        ) || $isunknown(
            regs_dma_axi_cfg
        )) begin
      errors++;
      $display(
          "ERROR: unknown output %s cycle %0d: pready %b pslverr %b irq %b clear %b ctx valid %b",
          phase, cycle, pready, pslverr, irq, regs_all_clear, regs_ctx_req_valid);
    end
  endtask

  // one apb access, with its setup phase in the cycle the task is called in
  task automatic apb_access(input logic write, input logic [NZC_APB_ADDR_W-1:0] address,
                            input logic [31:0] wdata, output logic [31:0] rdata,
                            output logic slverr);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = wdata;
    pstrb = write ? 4'hf : 4'h0;
    @(posedge clk);
    #1;
    check_known("access", accesses);
    penable = 1'b1;
    for (int unsigned wait_cycle = 0; wait_cycle < ACCESS_LIMIT; wait_cycle++) begin
      @(posedge clk);
      if (pready === 1'b1) break;
      #1;
      check_known("access", accesses);
    end
    if (pready !== 1'b1) begin
      errors++;
      $display("ERROR: access to %h not completed in %0d cycles", address, ACCESS_LIMIT);
    end
    rdata  = prdata;
    slverr = pslverr;
    #1;
    psel = 1'b0;
    penable = 1'b0;
    accesses++;
  endtask

  task automatic expect_read(input logic [NZC_APB_ADDR_W-1:0] address, input logic [31:0] expected);
    logic [31:0] rdata;
    logic slverr;
    apb_access(1'b0, address, '0, rdata, slverr);
    if (rdata !== expected || slverr !== 1'b0) begin
      errors++;
      $display("ERROR: read of %h gave %h pslverr %b, not %h", address, rdata, slverr, expected);
    end
  endtask

  initial begin
    logic [31:0] rdata;
    logic slverr;
    @(posedge clk);
    #1;
    check_known("in reset", 0);
    repeat (RESET_CYCLES) @(posedge clk);
    #500;
    rst_n = 1'b1;

    // the first access starts in the first cycle after reset
    expect_read(ADDR_ID, ID_VALUE);
    expect_read(ADDR_BUILD, BUILD_VALUE);
    apb_access(1'b1, ADDR_IRQ_ENABLE, 32'h0000_0003, rdata, slverr);
    if (slverr !== 1'b0) begin
      errors++;
      $display("ERROR: write of IRQ_ENABLE gave pslverr %b", slverr);
    end
    expect_read(ADDR_IRQ_ENABLE, 32'h0000_0003);
    for (int unsigned cycle = 1; cycle <= CHECK_CYCLES; cycle++) begin
      @(posedge clk);
      #1;
      check_known("after reset", cycle);
    end
    if (errors == 0)
      $display(
          "PASS: control outputs known in reset and for %0d cycles after %0d accesses",
          CHECK_CYCLES,
          accesses
      );
    else $display("FAIL: %0d errors", errors);
    $finish;
  end
endmodule

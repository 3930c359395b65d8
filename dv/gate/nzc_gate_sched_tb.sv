module nzc_gate_sched_tb;
  import nzc_pkg::*;

  localparam int unsigned CARRIERS = NZC_MAX_CARRIERS;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned CHECK_CYCLES = 64;

  logic clk;
  logic rst_n;
  logic [CARRIERS-1:0] buf_sched_ready;
  logic [CARRIERS-1:0][NZC_AGE_W-1:0] buf_sched_age;
  logic [NZC_TS_W-1:0] ingest_all_timestamp;
  logic [NZC_NUM_ENGINES-1:0] engine_sched_start;
  logic [NZC_NUM_ENGINES-1:0] engine_sched_busy;
  logic [NZC_NUM_ENGINES-1:0] engine_sched_release_valid;
  logic [NZC_NUM_ENGINES-1:0][NZC_CARRIER_W-1:0] engine_sched_release_carrier;
  logic [NZC_NUM_ENGINES-1:0] dma_sched_room;
  logic ctx_all_ready;
  nzc_sched_cfg_t regs_sched_cfg;
  logic regs_sched_clear;
  logic sched_all_grant_valid;
  nzc_grant_t sched_all_grant;
  nzc_sched_stat_t sched_regs_stat;
  logic [CARRIERS-1:0][NZC_COUNT_W-1:0] sched_regs_jobs;
  logic sched_regs_overrun;

  nzc_sched u_sched (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .buf_sched_ready             (buf_sched_ready),
      .buf_sched_age               (buf_sched_age),
      .ingest_all_timestamp        (ingest_all_timestamp),
      .engine_sched_start          (engine_sched_start),
      .engine_sched_busy           (engine_sched_busy),
      .engine_sched_release_valid  (engine_sched_release_valid),
      .engine_sched_release_carrier(engine_sched_release_carrier),
      .dma_sched_room              (dma_sched_room),
      .ctx_all_ready               (ctx_all_ready),
      .regs_sched_cfg              (regs_sched_cfg),
      .regs_sched_clear            (regs_sched_clear),
      .sched_all_grant_valid       (sched_all_grant_valid),
      .sched_all_grant             (sched_all_grant),
      .sched_regs_stat             (sched_regs_stat),
      .sched_regs_jobs             (sched_regs_jobs),
      .sched_regs_overrun          (sched_regs_overrun)
  );

  // idle inputs, as the top level drives them after its own reset
  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    buf_sched_ready = '0;
    buf_sched_age = '0;
    ingest_all_timestamp = '0;
    engine_sched_start = '0;
    engine_sched_busy = '0;
    engine_sched_release_valid = '0;
    engine_sched_release_carrier = '0;
    dma_sched_room = '1;
    ctx_all_ready = 1'b1;
    regs_sched_cfg = '0;
    regs_sched_cfg.window_log2 = 4'd1;
    regs_sched_cfg.wait_bound = NZC_AGE_W'(5184);
    regs_sched_clear = 1'b0;
  end

  always #1111 clk = ~clk;

  int unsigned errors = 0;
  int unsigned grants = 0;

  task automatic check_known(input string phase, input int unsigned cycle);
    // the grant is data and is checked only with its valid
    if ($isunknown(
            sched_all_grant_valid
        ) || $isunknown(
            sched_regs_stat
        ) || $isunknown(
            sched_regs_jobs
        ) || $isunknown(
            sched_regs_overrun
        ) || (sched_all_grant_valid && $isunknown(
            sched_all_grant
        ))) begin
      errors++;
      $display("ERROR: unknown output %s cycle %0d: valid %b overrun %b grant %h stat %h", phase,
               cycle, sched_all_grant_valid, sched_regs_overrun, sched_all_grant, sched_regs_stat);
    end
  endtask

  // the job of carrier 3 is ready in the first cycle after reset and must be granted once
  always @(posedge clk) begin
    if (rst_n && sched_all_grant_valid === 1'b1) begin
      grants++;
      if (sched_all_grant.carrier !== NZC_CARRIER_W'(3)) begin
        errors++;
        $display("ERROR: grant of carrier %0d, not 3", sched_all_grant.carrier);
      end
      buf_sched_ready[3] <= 1'b0;
    end
  end

  initial begin
    @(posedge clk);
    #1;
    check_known("in reset", 0);
    repeat (RESET_CYCLES) @(posedge clk);
    #500;
    rst_n = 1'b1;
    buf_sched_ready[3] = 1'b1;
    buf_sched_age[3] = NZC_AGE_W'(1);
    for (int unsigned cycle = 1; cycle <= CHECK_CYCLES; cycle++) begin
      @(posedge clk);
      #1;
      check_known("after reset", cycle);
    end
    if (grants != 1) begin
      errors++;
      $display("ERROR: %0d grants of the job that was ready after reset, not 1", grants);
    end
    if (errors == 0)
      $display(
          "PASS: control outputs known in reset and for %0d cycles after it, one grant",
          CHECK_CYCLES
      );
    else $display("FAIL: %0d errors", errors);
    $finish;
  end
endmodule

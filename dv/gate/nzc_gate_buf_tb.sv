module nzc_gate_buf_tb;
  import nzc_pkg::*;

  localparam int unsigned CARRIERS = NZC_MAX_CARRIERS;
  localparam int unsigned ENGINES = NZC_NUM_ENGINES;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned CHECK_CYCLES = 2600;
  localparam int unsigned SAMPLE_PERIOD = 4;
  // threshold at a step of 1.0 and the resume index of a segment's first job, from the buffer rules
  localparam int unsigned THRESHOLD = 571;
  localparam int unsigned FIRST_RESUME = NZC_HISTORY;

  logic clk;
  logic rst_n;
  logic [CARRIERS-1:0] tuner_buf_valid;
  nzc_tsmp_t [CARRIERS-1:0] tuner_buf_sample;
  logic [CARRIERS-1:0] tuner_buf_los;
  logic [NZC_TS_W-1:0] ingest_all_timestamp;
  nzc_buf_cfg_t [CARRIERS-1:0] regs_buf_cfg;
  logic [CARRIERS-1:0] regs_buf_epoch;
  logic [CARRIERS-1:0] ctx_buf_reset;
  logic [CARRIERS-1:0][NZC_JOB_SEQ_W-1:0] ctx_buf_reset_seq;
  logic regs_buf_clear;
  logic [CARRIERS-1:0] buf_sched_ready;
  logic [CARRIERS-1:0][NZC_AGE_W-1:0] buf_sched_age;
  logic sched_all_grant_valid;
  nzc_grant_t sched_all_grant;
  logic [ENGINES-1:0] buf_engine_job_valid;
  nzc_job_t [ENGINES-1:0] buf_engine_job;
  logic [ENGINES-1:0] engine_buf_rd_valid;
  nzc_buf_rd_t [ENGINES-1:0] engine_buf_rd;
  logic [ENGINES-1:0] buf_engine_rd_valid;
  logic [ENGINES-1:0][NZC_BUF_DATA_W-1:0] buf_engine_rd_data;
  logic [ENGINES-1:0] engine_buf_done_valid;
  nzc_buf_done_t [ENGINES-1:0] engine_buf_done;
  nzc_buf_stat_t [CARRIERS-1:0] buf_regs_stat;
  logic [CARRIERS-1:0] buf_regs_overflow;

  nzc_buf u_buf (
      .clk                  (clk),
      .rst_n                (rst_n),
      .tuner_buf_valid      (tuner_buf_valid),
      .tuner_buf_sample     (tuner_buf_sample),
      .tuner_buf_los        (tuner_buf_los),
      .ingest_all_timestamp (ingest_all_timestamp),
      .regs_buf_cfg         (regs_buf_cfg),
      .regs_buf_epoch       (regs_buf_epoch),
      .ctx_buf_reset        (ctx_buf_reset),
      .ctx_buf_reset_seq    (ctx_buf_reset_seq),
      .regs_buf_clear       (regs_buf_clear),
      .buf_sched_ready      (buf_sched_ready),
      .buf_sched_age        (buf_sched_age),
      .sched_all_grant_valid(sched_all_grant_valid),
      .sched_all_grant      (sched_all_grant),
      .buf_engine_job_valid (buf_engine_job_valid),
      .buf_engine_job       (buf_engine_job),
      .engine_buf_rd_valid  (engine_buf_rd_valid),
      .engine_buf_rd        (engine_buf_rd),
      .buf_engine_rd_valid  (buf_engine_rd_valid),
      .buf_engine_rd_data   (buf_engine_rd_data),
      .engine_buf_done_valid(engine_buf_done_valid),
      .engine_buf_done      (engine_buf_done),
      .buf_regs_stat        (buf_regs_stat),
      .buf_regs_overflow    (buf_regs_overflow)
  );

  // carrier 2 at a step of 1.0, one tuner sample every four cycles
  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    tuner_buf_valid = '0;
    tuner_buf_sample = '0;
    tuner_buf_los = '0;
    ingest_all_timestamp = '0;
    regs_buf_cfg = '0;
    regs_buf_epoch = '0;
    ctx_buf_reset = '0;
    ctx_buf_reset_seq = '0;
    regs_buf_clear = 1'b0;
    sched_all_grant_valid = 1'b0;
    sched_all_grant = '0;
    engine_buf_rd_valid = '0;
    engine_buf_rd = '0;
    engine_buf_done_valid = '0;
    engine_buf_done = '0;
  end

  always #1111 clk = ~clk;

  always @(posedge clk) begin
    if (rst_n) ingest_all_timestamp <= ingest_all_timestamp + NZC_TS_W'(2);
  end

  int unsigned errors = 0;
  int unsigned written = 0;
  int unsigned jobs = 0;
  int unsigned reads = 0;
  int unsigned ready_at = 0;

  // ages, descriptors and read data are checked only with their valids
  logic [CARRIERS-1:0] age_unknown;
  logic [ENGINES-1:0] job_unknown;

  for (genvar c = 0; c < CARRIERS; c++) begin : g_carrier
    assign age_unknown[c] = buf_sched_ready[c] && (^buf_sched_age[c]) === 1'bx;
  end

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    assign job_unknown[e] = buf_engine_job_valid[e] && (^buf_engine_job[e]) === 1'bx;
  end

  task automatic check_known(input string phase, input int unsigned cycle);
    if ($isunknown(
            buf_sched_ready
        ) || $isunknown(
            buf_engine_job_valid
        ) || $isunknown(
            buf_engine_rd_valid
        ) || age_unknown != '0 || job_unknown != '0 || $isunknown(
            buf_regs_stat
        ) || $isunknown(
            buf_regs_overflow
        )) begin
      errors++;
      $display("ERROR: unknown output %s cycle %0d: ready %h job %b read %b overflow %h", phase,
               cycle, buf_sched_ready, buf_engine_job_valid, buf_engine_rd_valid,
               buf_regs_overflow);
    end
  endtask

  // the first job is granted to engine 1 in the cycle it is offered, and engine 1 reads its first word
  always @(posedge clk) begin
    if (rst_n) begin
      sched_all_grant_valid <= 1'b0;
      engine_buf_rd_valid   <= '0;
      if (buf_sched_ready[2] === 1'b1 && ready_at == 0) begin
        ready_at = written;
        sched_all_grant_valid   <= 1'b1;
        sched_all_grant.engine  <= NZC_ENGINE_W'(1);
        sched_all_grant.carrier <= NZC_CARRIER_W'(2);
      end
      if (buf_engine_job_valid[1] === 1'b1) begin
        jobs++;
        if (buf_engine_job[1].carrier !== NZC_CARRIER_W'(2) || buf_engine_job[1].flags.epoch !== 1'b1 ||
            buf_engine_job[1].resume !== NZC_BUF_IDX_W'(FIRST_RESUME)) begin
          errors++;
          $display("ERROR: job of carrier %0d, epoch flag %b, resume %0d",
                   buf_engine_job[1].carrier, buf_engine_job[1].flags.epoch,
                   buf_engine_job[1].resume);
        end
        engine_buf_rd_valid[1] <= 1'b1;
        engine_buf_rd[1].carrier <= NZC_CARRIER_W'(2);
        engine_buf_rd[1].addr <= '0;
      end
      if (buf_engine_rd_valid[1] === 1'b1) begin
        reads++;
        // lane 0 of word 0 holds sample 0 of the segment
        if (buf_engine_rd_data[1][2*NZC_SAMPLE_W-1:0] !== {16'h0000, 16'h0001}) begin
          errors++;
          $display("ERROR: word 0 of carrier 2 reads %h in lane 0", buf_engine_rd_data[1][31:0]);
        end
      end
      if ($isunknown(buf_engine_rd_valid[0]) || buf_engine_rd_valid[0]) begin
        errors++;
        $display("ERROR: read data for engine 0, which read nothing");
      end
    end
  end

  initial begin
    @(posedge clk);
    #1;
    check_known("in reset", 0);
    repeat (RESET_CYCLES) @(posedge clk);
    #500;
    rst_n = 1'b1;

    // start in the first cycle after reset; the first sample follows two cycles later, because a
    // segment takes the configuration of the cycle two cycles before its first sample
    regs_buf_epoch[2] = 1'b1;
    regs_buf_cfg[2].enable = 1'b1;
    regs_buf_cfg[2].hb_count = NZC_HB_W'(1);
    regs_buf_cfg[2].step = NZC_STEP_W'(1) << NZC_STEP_FRAC;
    for (int unsigned cycle = 1; cycle <= CHECK_CYCLES; cycle++) begin
      tuner_buf_valid[2] = (cycle % SAMPLE_PERIOD == 3);
      tuner_buf_sample[2].epoch = (written == 0);
      tuner_buf_sample[2].smp.re = 16'(0);
      tuner_buf_sample[2].smp.im = 16'(written + 1);
      @(posedge clk);
      if (tuner_buf_valid[2]) written++;
      #1;
      regs_buf_epoch[2] = 1'b0;
      check_known("after reset", cycle);
    end

    // the first job is complete once its whole window is written
    if (ready_at < THRESHOLD || ready_at > THRESHOLD + 1 || jobs != 1 || reads != 1) begin
      errors++;
      $display("ERROR: ready after %0d samples (threshold %0d), %0d jobs, %0d reads", ready_at,
               THRESHOLD, jobs, reads);
    end
    if (errors == 0)
      $display(
          "PASS: control outputs known in reset and for %0d cycles after it, one job and one read",
          CHECK_CYCLES
      );
    else $display("FAIL: %0d errors", errors);
    $finish;
  end
endmodule

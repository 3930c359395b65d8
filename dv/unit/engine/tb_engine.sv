module tb_engine;
  import nzc_pkg::*;

  import "DPI-C" function void eng_stim(
    input int  carrier,
    input real sps,
    input real ppm,
    input real freq,
    input real esn0_db,
    input real amplitude,
    input int  samples,
    input int  seed
  );
  import "DPI-C" function int eng_record_count(
    input int env,
    input int carrier,
    input int stream
  );
  import "DPI-C" function int eng_compare(
    input int env_a,
    input int env_b,
    input int carrier,
    input int stream
  );

  import "DPI-C" function void eng_dump(
    input int env,
    input int carrier,
    input int stream,
    input int count
  );


  logic clk;
  logic rst_n;

  // reset falls before the first clock edge, so checkers never see unreset state
  initial begin
    clk   = 1'b0;
    rst_n = 1'b1;
    #2 rst_n = 1'b0;
    #3;
    forever #1 clk = ~clk;
  end

  int jobs;
  int mixed_jobs;
  int alone1_jobs;
  int r5;
  real sps;
  real ppm;
  int ready_percent;
  string run_name;
  logic [2:0] finished;
  int errors[3];
  int failures;

  // both carriers on one engine, and each alone
  tb_engine_env #(
    .ENV     (0),
    .CARRIERS(4'b0011)
  ) u_mixed (
    .clk             (clk),
    .rst_n           (rst_n),
    .jobs_per_carrier(mixed_jobs),
    .ready_percent   (ready_percent),
    .finished        (finished[0]),
    .errors          (errors[0])
  );

  tb_engine_env #(
    .ENV     (1),
    .CARRIERS(4'b0001)
  ) u_alone0 (
    .clk             (clk),
    .rst_n           (rst_n),
    .jobs_per_carrier(jobs),
    .ready_percent   (ready_percent),
    .finished        (finished[1]),
    .errors          (errors[1])
  );

  tb_engine_env #(
    .ENV     (2),
    .CARRIERS(4'b0010)
  ) u_alone1 (
    .clk             (clk),
    .rst_n           (rst_n),
    .jobs_per_carrier(alone1_jobs),
    .ready_percent   (ready_percent),
    .finished        (finished[2]),
    .errors          (errors[2])
  );

  initial begin
    if (!$value$plusargs("run=%s", run_name)) run_name = "engine";
    if (!$value$plusargs("jobs=%d", jobs)) jobs = 8;
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 70;
    if (!$value$plusargs("r5=%d", r5)) r5 = 0;
    if (!$value$plusargs("sps=%f", sps)) sps = 4.0;
    if (!$value$plusargs("ppm=%f", ppm)) ppm = 0.0;
    mixed_jobs  = r5 != 0 ? 0 : jobs;
    alone1_jobs = mixed_jobs;
    eng_stim(0, sps, ppm, 0.0015, 14.0, 9000.0, int'((jobs + 2) * 256 * sps * 1.01), 3);
    eng_stim(1, 2.5, 0.0, -0.002, 14.0, 7000.0, (jobs + 2) * 700, 4);
    failures = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    wait (finished == 3'b111);
    repeat (200) @(posedge clk);

    for (int env = 0; env < 3; env++) failures += errors[env];
    for (int c = 0; c < 2 && r5 == 0; c++) begin
      for (int stream = 0; stream < 3; stream++) begin
        int first;
        first = eng_compare(0, c + 1, c, stream);
        $display("carrier %0d stream %0d: %0d entries mixed, %0d alone, first difference %0d", c,
                 stream, eng_record_count(0, c, stream), eng_record_count(c + 1, c, stream), first);
        if (first >= 0 || eng_record_count(0, c, stream) == 0) failures++;
        if (first >= 0 && $test$plusargs("dump")) begin
          eng_dump(0, c, stream, first + 12);
          eng_dump(c + 1, c, stream, first + 12);
        end
      end
    end
    if (r5 != 0) begin
      $display(
        "carrier 0 at %0.1f samples a symbol, %0.0f ppm: %0d jobs, advance 0 %0d, advance 3 %0d, timing lock lost after job 10 in %0d jobs, llr entries %0d",
        sps, ppm, jobs, r5_adv0, r5_adv3, r5_unlocked, r5_llr);
      if (r5_unlocked != 0 || r5_llr == 0) failures++;
      if (sps == 4.0 && ppm < 0.0 && r5_adv3 == 0) failures++;
      if (sps == 2.0 && ppm > 0.0 && r5_adv0 == 0) failures++;
    end
    if (failures == 0) $display("NZC_RESULT PASS %s", run_name);
    else $display("NZC_RESULT FAIL %s %0d mismatches", run_name, failures);
    $finish;
  end

  // stuffing, skipping and lock of the carrier run alone
  int r5_adv0;
  int r5_adv3;
  int r5_unlocked;
  int r5_llr;
  int r5_tokens;

  always @(posedge clk) begin
    if (rst_n && u_alone0.u_engine.u_timing.run) begin
      if (u_alone0.u_engine.u_timing.position_sum[31:30] == 2'd0) r5_adv0++;
      if (u_alone0.u_engine.u_timing.position_sum[31:30] == 2'd3) r5_adv3++;
    end
    if (rst_n && u_alone0.u_engine.timing_eq_valid && u_alone0.u_engine.timing_eq_sample.tok) begin
      r5_tokens++;
      if (r5_tokens > 10 && !u_alone0.u_engine.timing_eq_token.timing_lock) r5_unlocked++;
    end
    if (rst_n && u_alone0.dma_valid && u_alone0.dma_out.kind == NZC_OUT_LLR) r5_llr++;
  end

  initial begin
    // a job takes at most about 650 cycles on an engine that owns one carrier
    #20;
    repeat (20_000 + 2_000 * jobs) @(posedge clk);
    $display("mixed: queued %0d owned %0d%0d job ends %0d %0d", u_mixed.queued_total,
             u_mixed.owned[0], u_mixed.owned[1], u_mixed.job_ends[0], u_mixed.job_ends[1]);
    $display("alone: queued %0d %0d owned %0d %0d job ends %0d %0d", u_alone0.queued_total,
             u_alone1.queued_total, u_alone0.owned[0], u_alone1.owned[1], u_alone0.job_ends[0],
             u_alone1.job_ends[1]);
    $display("NZC_RESULT FAIL %s watchdog", run_name);
    $finish;
  end

endmodule

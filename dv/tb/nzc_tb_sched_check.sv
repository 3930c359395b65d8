module nzc_tb_sched_check
  import nzc_pkg::*;
  import nzc_tb_pkg::*;
  import nzc_model_pkg::*;
#(
    parameter int unsigned NUM = NZC_MAX_CARRIERS
) (
    input logic clk,
    input logic rst_n,

    input logic [     NUM-1:0]                buf_sched_ready,
    input logic [     NUM-1:0][NZC_AGE_W-1:0] buf_sched_age,
    input logic [NZC_TS_W-1:0]                ingest_all_timestamp,

    input logic [NZC_NUM_ENGINES-1:0]                    engine_sched_start,
    input logic [NZC_NUM_ENGINES-1:0]                    engine_sched_release_valid,
    input logic [NZC_NUM_ENGINES-1:0][NZC_CARRIER_W-1:0] engine_sched_release_carrier,
    input logic [NZC_NUM_ENGINES-1:0]                    dma_sched_room,
    input logic                                          ctx_all_ready,
    input logic                                          regs_sched_clear,

    input logic                                  sched_all_grant_valid,
    input nzc_grant_t                            sched_all_grant,
    input logic       [NUM-1:0][NZC_COUNT_W-1:0] sched_regs_jobs
);

  bit expected_valid;
  int expected_engine;
  int expected_carrier;
  bit started;
  longint unsigned grants;
  bit enabled = 1'b1;

  initial begin
    if ($test$plusargs("no_sched_check")) enabled = 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      nzc_model_sched_reset(int'(NUM));
      nzc_tb_probe::jobs_running = 0;
      expected_valid = 1'b0;
      started = 1'b1;
    end else if (enabled && started) begin
      // grant output against the model's decision of the previous cycle
      if (sched_all_grant_valid !== expected_valid)
        nzc_tb_report::error($sformatf(
                             "sched: grant valid %b, model %b (model carrier %0d engine %0d)",
                             sched_all_grant_valid,
                             expected_valid,
                             expected_carrier,
                             expected_engine
                             ));
      else if (expected_valid && (int'(sched_all_grant.carrier) != expected_carrier ||
                                  int'(sched_all_grant.engine) != expected_engine))
        nzc_tb_report::error($sformatf(
                             "sched: grant of carrier %0d to engine %0d, model carrier %0d engine %0d",
                             sched_all_grant.carrier,
                             sched_all_grant.engine,
                             expected_carrier,
                             expected_engine
                             ));
      else if (expected_valid) begin
        grants++;
        nzc_tb_report::count("sched");
      end

      for (int e = 0; e < int'(NZC_NUM_ENGINES); e++) begin
        if (engine_sched_start[e]) nzc_tb_probe::jobs_running++;
        if (engine_sched_release_valid[e]) nzc_tb_probe::jobs_running--;
      end

      if (regs_sched_clear) nzc_model_sched_clear();
      for (int c = 0; c < int'(NUM); c++)
      nzc_model_sched_carrier(c, int'(buf_sched_ready[c]), int'(buf_sched_age[c]));
      for (int e = 0; e < int'(NZC_NUM_ENGINES); e++)
      nzc_model_sched_engine(e, int'(engine_sched_start[e]), int'(engine_sched_release_valid[e]),
                             int'(engine_sched_release_carrier[e]), int'(dma_sched_room[e]));
      expected_valid = nzc_model_sched_step(int'(ingest_all_timestamp[31:0]), int'(ctx_all_ready),
                                            expected_engine, expected_carrier) != 0;
    end
  end

  // grant counts per carrier
  bit ended;
  initial ended = 1'b0;
  always @(posedge clk) begin
    if (nzc_tb_report::ending && !ended && enabled && rst_n === 1'b1) begin
      ended = 1'b1;
      for (int c = 0; c < int'(NUM); c++) begin
        if (longint'(sched_regs_jobs[c]) != nzc_model_sched_jobs(c))
          nzc_tb_report::error($sformatf(
                               "sched: carrier %0d %0d jobs counted, model %0d",
                               c,
                               sched_regs_jobs[c],
                               nzc_model_sched_jobs(
                                   c
                               )
                               ));
      end
      nzc_tb_report::note($sformatf("sched check: %0d grants compared", grants));
    end
  end

endmodule

module nzc_tb_buf_check
  import nzc_pkg::*;
  import nzc_tb_pkg::*;
  import nzc_model_pkg::*;
#(
    parameter int unsigned NUM = NZC_MAX_CARRIERS
) (
    input logic clk,
    input logic rst_n,

    input logic         [     NUM-1:0]                tuner_buf_valid,
    input nzc_tsmp_t    [     NUM-1:0]                tuner_buf_sample,
    input logic         [     NUM-1:0]                tuner_buf_los,
    input logic         [NZC_TS_W-1:0]                ingest_all_timestamp,
    input nzc_buf_cfg_t [     NUM-1:0]                regs_buf_cfg,
    input logic         [     NUM-1:0]                regs_buf_epoch,
    input logic                                       regs_buf_clear,
    input logic         [     NUM-1:0]                ctx_buf_reset,
    input logic         [     NUM-1:0][NZC_JOB_SEQ_W-1:0] ctx_buf_reset_seq,
    input logic         [     NUM-1:0]                buf_sched_ready,
    input logic         [     NUM-1:0][NZC_AGE_W-1:0] buf_sched_age,
    input logic                                       sched_all_grant_valid,
    input nzc_grant_t                                 sched_all_grant,

    input logic          [NZC_NUM_ENGINES-1:0] buf_engine_job_valid,
    input nzc_job_t      [NZC_NUM_ENGINES-1:0] buf_engine_job,
    input logic          [NZC_NUM_ENGINES-1:0] engine_buf_done_valid,
    input nzc_buf_done_t [NZC_NUM_ENGINES-1:0] engine_buf_done,
    input nzc_buf_stat_t [            NUM-1:0] buf_regs_stat
);

  localparam int unsigned READY_LAG = 8;

  nzc_job_t expected_job[NZC_NUM_ENGINES];
  bit expected_valid[NZC_NUM_ENGINES];
  bit expected_skip[NZC_NUM_ENGINES];
  int unsigned waiting[NUM];
  bit held_valid[NZC_NUM_ENGINES];
  nzc_buf_done_t held_done[NZC_NUM_ENGINES];
  longint unsigned jobs;
  bit enabled = 1'b1;

  initial begin
    if ($test$plusargs("no_buf_check")) enabled = 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      foreach (expected_valid[e]) expected_valid[e] = 1'b0;
      foreach (expected_skip[e]) expected_skip[e] = 1'b0;
      foreach (waiting[c]) waiting[c] = 0;
      foreach (held_valid[e]) held_valid[e] = 1'b0;
    end else if (enabled) begin
      // descriptors of last cycle's grant
      for (int e = 0; e < int'(NZC_NUM_ENGINES); e++) begin
        if (expected_skip[e]) begin
          expected_skip[e]  = 1'b0;
          expected_valid[e] = 1'b0;
          continue;
        end
        if (buf_engine_job_valid[e] !== expected_valid[e])
          nzc_tb_report::error($sformatf(
                               "buf: engine %0d job valid %b, model %b",
                               e,
                               buf_engine_job_valid[e],
                               expected_valid[e]
                               ));
        else if (expected_valid[e] && buf_engine_job[e] !== expected_job[e])
          nzc_tb_report::error(
              $sformatf("buf: engine %0d job %h, model %h", e, buf_engine_job[e], expected_job[e]));
        expected_valid[e] = 1'b0;
      end

      // samples and settings of this cycle
      for (int c = 0; c < int'(NUM); c++) begin
        void'(nzc_model_buf_cycle(
            c,
            int'(regs_buf_cfg[c].enable),
            int'(regs_buf_cfg[c].hb_count),
            int'(regs_buf_cfg[c].step),
            int'(regs_buf_epoch[c]),
            int'(tuner_buf_valid[c]),
            tuner_buf_sample[c],
            int'(tuner_buf_los[c]),
            longint'(ingest_all_timestamp)
        ));
        if (regs_buf_clear) nzc_model_buf_clear(c);
      end

      // context reports, grant, then last cycle's resume indices
      for (int c = 0; c < int'(NUM); c++) begin
        if (ctx_buf_reset[c]) nzc_model_buf_ctx_pulse(c, int'(ctx_buf_reset_seq[c]));
      end
      if (sched_all_grant_valid) begin
        bit [130:0] descriptor;
        int kind;
        int c;
        int e;
        c = int'(sched_all_grant.carrier);
        e = int'(sched_all_grant.engine);
        if (nzc_tb_probe::engine_exempt[c]) begin
          longint prior;
          prior = nzc_model_engine_mismatches();
          kind = nzc_model_buf_job(c, descriptor);
          nzc_tb_probe::exempt_mismatches += 64'(nzc_model_engine_mismatches() - prior);
        end else kind = nzc_model_buf_job(c, descriptor);
        if (nzc_tb_probe::buf_exempt[c]) begin
          expected_skip[e] = 1'b1;
        end else if (kind < 0) begin
          nzc_tb_report::error($sformatf(
                               "buf: grant of carrier %0d, which the model has no job for", c));
        end else begin
          expected_job[e]   = nzc_job_t'(descriptor);
          expected_valid[e] = 1'b1;
          if (nzc_tb_probe::log_jobs) nzc_tb_probe::granted.push_back(expected_job[e]);
          jobs++;
          nzc_tb_report::count("buf");
        end
      end
      // the lane registers a report, so it frees samples only after the samples of the next cycle
      for (int e = 0; e < int'(NZC_NUM_ENGINES); e++) begin
        if (held_valid[e] && nzc_tb_probe::engine_exempt[held_done[e].carrier]) begin
          longint prior;
          prior = nzc_model_engine_mismatches();
          nzc_model_buf_resume(int'(held_done[e].carrier), int'(held_done[e].resume));
          nzc_tb_probe::exempt_mismatches += 64'(nzc_model_engine_mismatches() - prior);
        end else if (held_valid[e])
          nzc_model_buf_resume(int'(held_done[e].carrier), int'(held_done[e].resume));
        held_valid[e] = engine_buf_done_valid[e];
        held_done[e]  = engine_buf_done[e];
      end

      // ready only for a job the model offers, and not long after
      for (int c = 0; c < int'(NUM); c++) begin
        int age;
        int offered;
        offered = nzc_model_buf_offer(c, age);
        if (nzc_tb_probe::buf_exempt[c]) begin
          waiting[c] = 0;
          continue;
        end
        if (buf_sched_ready[c] && !(sched_all_grant_valid && int'(sched_all_grant.carrier) == c)) begin
          if (!offered)
            nzc_tb_report::error($sformatf("buf: carrier %0d ready without a model job", c));
          else if (offered == 1 && buf_sched_age[c] != age[NZC_AGE_W-1:0])
            nzc_tb_report::error($sformatf(
                                 "buf: carrier %0d age %h, model %h", c, buf_sched_age[c], age));
        end
        waiting[c] = (offered != 0 && !buf_sched_ready[c]) ? waiting[c] + 1 : 0;
        if (waiting[c] == READY_LAG)
          nzc_tb_report::error(
              $sformatf("buf: carrier %0d not ready %0d cycles after the model's job", c, READY_LAG
              ));
      end
    end
  end

  // counts the testbench times its events by, kept whether or not the comparison is on
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      for (int c = 0; c < int'(NUM); c++) begin
        if (tuner_buf_valid[c] && regs_buf_cfg[c].enable) begin
          nzc_tb_probe::buf_taken[c]++;
          if (tuner_buf_sample[c].gap || tuner_buf_sample[c].epoch) nzc_tb_probe::buf_breaks[c]++;
        end
      end
      for (int e = 0; e < int'(NZC_NUM_ENGINES); e++)
      if (engine_buf_done_valid[e]) nzc_tb_probe::buf_reports[engine_buf_done[e].carrier]++;
    end
  end

  // overflow events once the testbench announces the end
  bit ended;
  initial ended = 1'b0;
  always @(posedge clk) begin
    if (nzc_tb_report::ending && !ended && enabled && rst_n === 1'b1) begin
      longint unsigned events;
      ended  = 1'b1;
      events = 0;
      for (int c = 0; c < int'(NUM); c++) begin
        int dropped;
        int high_water;
        void'(nzc_model_buf_stat(c, dropped, high_water));
        events += longint'(dropped);
        if (!nzc_tb_probe::buf_exempt[c] && buf_regs_stat[c].dropped_jobs != 32'(dropped))
          nzc_tb_report::error($sformatf(
                               "buf: carrier %0d %0d overflow events, model %0d",
                               c,
                               buf_regs_stat[c].dropped_jobs,
                               dropped
                               ));
      end
      nzc_tb_report::note($sformatf(
                          "buf check: %0d jobs compared, %0d overflow events", jobs, events));
    end
  end

endmodule

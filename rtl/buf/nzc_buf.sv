module nzc_buf
  import nzc_pkg::*;
#(
    parameter int unsigned NZC_NUM_CARRIERS = NZC_MAX_CARRIERS
) (
    input logic clk,
    input logic rst_n,

    // tuners
    input logic      [NZC_NUM_CARRIERS-1:0] tuner_buf_valid,
    input nzc_tsmp_t [NZC_NUM_CARRIERS-1:0] tuner_buf_sample,
    input logic      [NZC_NUM_CARRIERS-1:0] tuner_buf_los,
    input logic      [        NZC_TS_W-1:0] ingest_all_timestamp,

    // registers and context store
    input nzc_buf_cfg_t [NZC_NUM_CARRIERS-1:0]                    regs_buf_cfg,
    input logic         [NZC_NUM_CARRIERS-1:0]                    regs_buf_epoch,
    input logic         [NZC_NUM_CARRIERS-1:0]                    ctx_buf_reset,
    input logic         [NZC_NUM_CARRIERS-1:0][NZC_JOB_SEQ_W-1:0] ctx_buf_reset_seq,
    input logic                                                   regs_buf_clear,

    // scheduler
    output logic       [NZC_NUM_CARRIERS-1:0]                buf_sched_ready,
    output logic       [NZC_NUM_CARRIERS-1:0][NZC_AGE_W-1:0] buf_sched_age,
    input  logic                                             sched_all_grant_valid,
    input  nzc_grant_t                                       sched_all_grant,

    // engines
    output logic          [NZC_NUM_ENGINES-1:0]                     buf_engine_job_valid,
    output nzc_job_t      [NZC_NUM_ENGINES-1:0]                     buf_engine_job,
    input  logic          [NZC_NUM_ENGINES-1:0]                     engine_buf_rd_valid,
    input  nzc_buf_rd_t   [NZC_NUM_ENGINES-1:0]                     engine_buf_rd,
    output logic          [NZC_NUM_ENGINES-1:0]                     buf_engine_rd_valid,
    output logic          [NZC_NUM_ENGINES-1:0][NZC_BUF_DATA_W-1:0] buf_engine_rd_data,
    input  logic          [NZC_NUM_ENGINES-1:0]                     engine_buf_done_valid,
    input  nzc_buf_done_t [NZC_NUM_ENGINES-1:0]                     engine_buf_done,

    // status
    output nzc_buf_stat_t [NZC_NUM_CARRIERS-1:0] buf_regs_stat,
    output logic          [NZC_NUM_CARRIERS-1:0] buf_regs_overflow
);

  localparam int unsigned CARRIERS = NZC_NUM_CARRIERS;
  localparam int unsigned ENGINES = NZC_NUM_ENGINES;

  // engine read requests
  logic [ENGINES-1:0] rd_valid_s1;
  nzc_buf_rd_t [ENGINES-1:0] rd_s1;
  logic [ENGINES-1:0] rd_valid_s2;
  logic [ENGINES-1:0][NZC_CARRIER_W-1:0] rd_carrier_s2;
  logic [ENGINES-1:0] rd_valid_s3;
  logic [ENGINES-1:0][NZC_BUF_DATA_W-1:0] rd_data_s3;
  logic [CARRIERS-1:0][NZC_BUF_DATA_W-1:0] lane_rd_data_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_s1 <= '0;
      rd_valid_s2 <= '0;
      rd_valid_s3 <= '0;
    end else begin
      rd_valid_s1 <= engine_buf_rd_valid;
      rd_valid_s2 <= rd_valid_s1;
      rd_valid_s3 <= rd_valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned engine = 0; engine < ENGINES; engine++) begin
      if (engine_buf_rd_valid[engine]) begin
        rd_s1[engine] <= engine_buf_rd[engine];
      end
      if (rd_valid_s1[engine]) begin
        rd_carrier_s2[engine] <= rd_s1[engine].carrier;
      end
      if (rd_valid_s2[engine]) begin
        rd_data_s3[engine] <= lane_rd_data_s2[rd_carrier_s2[engine]];
      end
    end
  end

  assign buf_engine_rd_valid = rd_valid_s3;
  assign buf_engine_rd_data  = rd_data_s3;

  // engine done reports, registered at the input because the ports arrive late in the cycle
  logic [ENGINES-1:0] done_valid_s1;
  nzc_buf_done_t [ENGINES-1:0] done_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_s1 <= '0;
    end else begin
      done_valid_s1 <= engine_buf_done_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned engine = 0; engine < ENGINES; engine++) begin
      if (engine_buf_done_valid[engine]) begin
        done_s1[engine] <= engine_buf_done[engine];
      end
    end
  end

  // grant to descriptor, one register for both engines because a grant goes to one engine a cycle
  nzc_job_t [CARRIERS-1:0] lane_job;
  logic [CARRIERS-1:0] lane_grant;
  logic [ENGINES-1:0] job_valid_q;
  nzc_job_t job_q;

  always_comb begin
    for (int unsigned carrier = 0; carrier < CARRIERS; carrier++) begin
      lane_grant[carrier] = sched_all_grant_valid
          && sched_all_grant.carrier == NZC_CARRIER_W'(carrier);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid_q <= '0;
    end else begin
      for (int unsigned engine = 0; engine < ENGINES; engine++) begin
        job_valid_q[engine] <= sched_all_grant_valid
            && sched_all_grant.engine == NZC_ENGINE_W'(engine);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sched_all_grant_valid) begin
      job_q <= lane_job[sched_all_grant.carrier];
      job_q.carrier <= sched_all_grant.carrier;
    end
  end

  assign buf_engine_job_valid = job_valid_q;
  assign buf_engine_job = {ENGINES{job_q}};

  // lanes
  for (genvar carrier = 0; carrier < CARRIERS; carrier++) begin : g_lane
    logic rd_hit_s1;
    logic [NZC_BUF_ADDR_W-1:0] rd_addr_s1;
    logic done_hit_s1;
    logic [NZC_BUF_IDX_W-1:0] done_resume_s1;

    always_comb begin
      rd_hit_s1  = 1'b0;
      rd_addr_s1 = rd_s1[0].addr;
      for (int engine = ENGINES - 1; engine >= 0; engine--) begin
        if (rd_valid_s1[engine] && rd_s1[engine].carrier == NZC_CARRIER_W'(carrier)) begin
          rd_hit_s1  = 1'b1;
          rd_addr_s1 = rd_s1[engine].addr;
        end
      end
    end

    always_comb begin
      done_hit_s1 = 1'b0;
      done_resume_s1 = '0;
      for (int engine = ENGINES - 1; engine >= 0; engine--) begin
        if (done_valid_s1[engine] && done_s1[engine].carrier == NZC_CARRIER_W'(carrier)) begin
          done_hit_s1 = 1'b1;
          done_resume_s1 = done_s1[engine].resume;
        end
      end
    end

    nzc_buf_lane u_lane (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .tuner_lane_valid       (tuner_buf_valid[carrier]),
        .tuner_lane_sample      (tuner_buf_sample[carrier]),
        .tuner_lane_los         (tuner_buf_los[carrier]),
        .ingest_lane_timestamp  (ingest_all_timestamp),
        .regs_lane_cfg          (regs_buf_cfg[carrier]),
        .regs_lane_epoch        (regs_buf_epoch[carrier]),
        .ctx_lane_reset         (ctx_buf_reset[carrier]),
        .ctx_lane_reset_seq     (ctx_buf_reset_seq[carrier]),
        .regs_lane_clear        (regs_buf_clear),
        .lane_sched_ready       (buf_sched_ready[carrier]),
        .lane_sched_age         (buf_sched_age[carrier]),
        .sched_lane_grant       (lane_grant[carrier]),
        .lane_engine_job        (lane_job[carrier]),
        .engine_lane_done_valid (done_hit_s1),
        .engine_lane_done_resume(done_resume_s1),
        .engine_lane_rd_valid_s1(rd_hit_s1),
        .engine_lane_rd_addr_s1 (rd_addr_s1),
        .lane_engine_rd_data_s2 (lane_rd_data_s2[carrier]),
        .lane_regs_stat         (buf_regs_stat[carrier]),
        .lane_regs_overflow     (buf_regs_overflow[carrier])
    );
  end

endmodule

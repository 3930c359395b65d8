module nzc_top
  import nzc_pkg::*;
#(
    parameter int unsigned NZC_NUM_CARRIERS = NZC_MAX_CARRIERS,
    parameter bit NZC_HAS_EQ = 1'b1,
    parameter bit NZC_HAS_OQPSK = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // sample stream
    input  logic [NZC_AXIS_DATA_W-1:0] s_axis_tdata,
    input  logic                       s_axis_tvalid,
    output logic                       s_axis_tready,

    // axi write address
    output logic [  NZC_AXI_ID_W-1:0] m_axi_awid,
    output logic [NZC_AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [               7:0] m_axi_awlen,
    output logic [               2:0] m_axi_awsize,
    output logic [               1:0] m_axi_awburst,
    output logic                      m_axi_awlock,
    output logic [               3:0] m_axi_awcache,
    output logic [               2:0] m_axi_awprot,
    output logic [               3:0] m_axi_awqos,
    output logic                      m_axi_awvalid,
    input  logic                      m_axi_awready,

    // axi write data
    output logic [NZC_AXI_DATA_W-1:0] m_axi_wdata,
    output logic [NZC_AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                      m_axi_wlast,
    output logic                      m_axi_wvalid,
    input  logic                      m_axi_wready,

    // axi write response
    input  logic [NZC_AXI_ID_W-1:0] m_axi_bid,
    input  logic [             1:0] m_axi_bresp,
    input  logic                    m_axi_bvalid,
    output logic                    m_axi_bready,

    // axi read address, never used
    output logic [  NZC_AXI_ID_W-1:0] m_axi_arid,
    output logic [NZC_AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [               7:0] m_axi_arlen,
    output logic [               2:0] m_axi_arsize,
    output logic [               1:0] m_axi_arburst,
    output logic                      m_axi_arlock,
    output logic [               3:0] m_axi_arcache,
    output logic [               2:0] m_axi_arprot,
    output logic [               3:0] m_axi_arqos,
    output logic                      m_axi_arvalid,
    input  logic                      m_axi_arready,

    // axi read data, never used
    input  logic [  NZC_AXI_ID_W-1:0] m_axi_rid,
    input  logic [NZC_AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [               1:0] m_axi_rresp,
    input  logic                      m_axi_rlast,
    input  logic                      m_axi_rvalid,
    output logic                      m_axi_rready,

    // apb
    input  logic                      psel,
    input  logic                      penable,
    input  logic                      pwrite,
    input  logic [NZC_APB_ADDR_W-1:0] paddr,
    input  logic [              31:0] pwdata,
    input  logic [               3:0] pstrb,
    input  logic [               2:0] pprot,
    output logic                      pready,
    output logic [              31:0] prdata,
    output logic                      pslverr,

    output logic irq
);

  localparam int unsigned CARRIERS = NZC_NUM_CARRIERS;
  localparam int unsigned ENGINES = NZC_NUM_ENGINES;

  // reset
  logic rst_sync_n;

  // ingest
  nzc_ingest_cfg_t regs_ingest_cfg;
  logic regs_all_clear;
  nzc_beat_t ingest_tuner_beat;
  logic [NZC_TS_W-1:0] ingest_all_timestamp;
  nzc_ingest_stat_t ingest_regs_stat;
  logic ingest_regs_gap;
  logic [NZC_SAT_W-1:0] ingest_regs_sat;

  // tuners
  nzc_tuner_cfg_t [CARRIERS-1:0] regs_tuner_cfg;
  logic [CARRIERS-1:0] regs_tuner_epoch;
  logic [CARRIERS-1:0] tuner_buf_valid;
  nzc_tsmp_t [CARRIERS-1:0] tuner_buf_sample;
  logic [CARRIERS-1:0] tuner_buf_los;
  nzc_tuner_stat_t [CARRIERS-1:0] tuner_regs_stat;
  logic [CARRIERS-1:0][NZC_SAT_W-1:0] tuner_regs_sat;

  // buffer
  nzc_buf_cfg_t [CARRIERS-1:0] regs_buf_cfg;
  logic [CARRIERS-1:0] regs_buf_epoch;
  logic [CARRIERS-1:0] buf_sched_ready;
  logic [CARRIERS-1:0][NZC_AGE_W-1:0] buf_sched_age;
  logic [ENGINES-1:0] buf_engine_job_valid;
  nzc_job_t [ENGINES-1:0] buf_engine_job;
  logic [ENGINES-1:0] buf_engine_rd_valid;
  logic [ENGINES-1:0][NZC_BUF_DATA_W-1:0] buf_engine_rd_data;
  nzc_buf_stat_t [CARRIERS-1:0] buf_regs_stat;
  logic [CARRIERS-1:0] buf_regs_overflow;

  // scheduler
  nzc_sched_cfg_t regs_sched_cfg;
  logic sched_all_grant_valid;
  nzc_grant_t sched_all_grant;
  nzc_sched_stat_t sched_regs_stat;
  logic [CARRIERS-1:0][NZC_COUNT_W-1:0] sched_regs_jobs;
  logic sched_regs_overrun;

  // context store
  logic regs_ctx_req_valid;
  nzc_ctx_reg_req_t regs_ctx_req;
  logic ctx_regs_req_ready;
  logic ctx_regs_rsp_valid;
  nzc_ctx_reg_rsp_t ctx_regs_rsp;
  logic [CARRIERS-1:0] regs_ctx_flip;
  logic [CARRIERS-1:0] ctx_regs_flip_done;
  logic [CARRIERS-1:0] ctx_buf_reset;
  logic [CARRIERS-1:0][NZC_JOB_SEQ_W-1:0] ctx_buf_reset_seq;
  logic [CARRIERS-1:0] ctx_regs_cfg_error;
  nzc_ctx_stat_t [CARRIERS-1:0] ctx_regs_stat;
  logic ctx_all_ready;

  // engines
  logic [ENGINES-1:0] engine_sched_start;
  logic [ENGINES-1:0] engine_sched_busy;
  logic [ENGINES-1:0] engine_sched_release_valid;
  logic [ENGINES-1:0][NZC_CARRIER_W-1:0] engine_sched_release_carrier;
  logic [ENGINES-1:0] engine_buf_rd_valid;
  nzc_buf_rd_t [ENGINES-1:0] engine_buf_rd;
  logic [ENGINES-1:0] engine_buf_done_valid;
  nzc_buf_done_t [ENGINES-1:0] engine_buf_done;
  logic [ENGINES-1:0][NZC_CTX_BANKS-1:0] engine_ctx_req_valid;
  nzc_ctx_req_t [ENGINES-1:0][NZC_CTX_BANKS-1:0] engine_ctx_req;
  logic [ENGINES-1:0][NZC_CTX_BANKS-1:0] ctx_engine_req_ready;
  logic [ENGINES-1:0][NZC_CTX_BANKS-1:0] ctx_engine_rsp_valid;
  nzc_ctx_rsp_t [ENGINES-1:0][NZC_CTX_BANKS-1:0] ctx_engine_rsp;
  logic [ENGINES-1:0] engine_dma_valid;
  nzc_eng_out_t [ENGINES-1:0] engine_dma_out;
  logic [ENGINES-1:0] engine_regs_status_valid;
  nzc_eng_status_t [ENGINES-1:0] engine_regs_status;
  logic [ENGINES-1:0][NZC_SAT_SOURCES-1:0][NZC_SAT_W-1:0] engine_regs_sat;

  // dma
  logic [ENGINES-1:0] dma_sched_room;
  nzc_ring_cfg_t [CARRIERS-1:0] regs_dma_ring;
  logic [CARRIERS-1:0][NZC_RING_IDX_W-1:0] regs_dma_rd_idx;
  logic [CARRIERS-1:0] regs_dma_start;
  logic [CARRIERS-1:0] regs_dma_restart;
  nzc_axi_cfg_t regs_dma_axi_cfg;
  nzc_dma_stat_t [CARRIERS-1:0] dma_regs_stat;
  logic [CARRIERS-1:0] dma_regs_error;
  logic [CARRIERS-1:0] dma_regs_frame;

  nzc_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // sample domain
  nzc_ingest u_ingest (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .s_axis_tdata        (s_axis_tdata),
      .s_axis_tvalid       (s_axis_tvalid),
      .s_axis_tready       (s_axis_tready),
      .regs_ingest_cfg     (regs_ingest_cfg),
      .regs_ingest_clear   (regs_all_clear),
      .ingest_tuner_beat   (ingest_tuner_beat),
      .ingest_all_timestamp(ingest_all_timestamp),
      .ingest_regs_stat    (ingest_regs_stat),
      .ingest_regs_gap     (ingest_regs_gap),
      .ingest_regs_sat     (ingest_regs_sat)
  );

  for (genvar carrier = 0; carrier < CARRIERS; carrier++) begin : g_tuner
    nzc_tuner u_tuner (
        .clk              (clk),
        .rst_n            (rst_sync_n),
        .ingest_tuner_beat(ingest_tuner_beat),
        .regs_tuner_cfg   (regs_tuner_cfg[carrier]),
        .regs_tuner_epoch (regs_tuner_epoch[carrier]),
        .tuner_buf_valid  (tuner_buf_valid[carrier]),
        .tuner_buf_sample (tuner_buf_sample[carrier]),
        .tuner_buf_los    (tuner_buf_los[carrier]),
        .tuner_regs_stat  (tuner_regs_stat[carrier]),
        .tuner_regs_sat   (tuner_regs_sat[carrier])
    );
  end

  nzc_buf #(
      .NZC_NUM_CARRIERS(CARRIERS)
  ) u_buf (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .tuner_buf_valid      (tuner_buf_valid),
      .tuner_buf_sample     (tuner_buf_sample),
      .tuner_buf_los        (tuner_buf_los),
      .ingest_all_timestamp (ingest_all_timestamp),
      .regs_buf_cfg         (regs_buf_cfg),
      .regs_buf_epoch       (regs_buf_epoch),
      .ctx_buf_reset        (ctx_buf_reset),
      .ctx_buf_reset_seq    (ctx_buf_reset_seq),
      .regs_buf_clear       (regs_all_clear),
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

  // symbol domain
  nzc_sched #(
      .NZC_NUM_CARRIERS(CARRIERS)
  ) u_sched (
      .clk                         (clk),
      .rst_n                       (rst_sync_n),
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
      .regs_sched_clear            (regs_all_clear),
      .sched_all_grant_valid       (sched_all_grant_valid),
      .sched_all_grant             (sched_all_grant),
      .sched_regs_stat             (sched_regs_stat),
      .sched_regs_jobs             (sched_regs_jobs),
      .sched_regs_overrun          (sched_regs_overrun)
  );

  nzc_ctx #(
      .NZC_NUM_CARRIERS(CARRIERS),
      .NZC_HAS_EQ      (NZC_HAS_EQ)
  ) u_ctx (
      .clk                         (clk),
      .rst_n                       (rst_sync_n),
      .engine_ctx_req_valid        (engine_ctx_req_valid),
      .engine_ctx_req              (engine_ctx_req),
      .ctx_engine_req_ready        (ctx_engine_req_ready),
      .ctx_engine_rsp_valid        (ctx_engine_rsp_valid),
      .ctx_engine_rsp              (ctx_engine_rsp),
      .regs_ctx_clear              (regs_all_clear),
      .regs_ctx_req_valid          (regs_ctx_req_valid),
      .regs_ctx_req                (regs_ctx_req),
      .ctx_regs_req_ready          (ctx_regs_req_ready),
      .ctx_regs_rsp_valid          (ctx_regs_rsp_valid),
      .ctx_regs_rsp                (ctx_regs_rsp),
      .sched_all_grant_valid       (sched_all_grant_valid),
      .sched_all_grant             (sched_all_grant),
      .engine_sched_release_valid  (engine_sched_release_valid),
      .engine_sched_release_carrier(engine_sched_release_carrier),
      .regs_ctx_flip               (regs_ctx_flip),
      .ctx_regs_flip_done          (ctx_regs_flip_done),
      .ctx_buf_reset               (ctx_buf_reset),
      .ctx_buf_reset_seq           (ctx_buf_reset_seq),
      .ctx_regs_cfg_error          (ctx_regs_cfg_error),
      .ctx_regs_stat               (ctx_regs_stat),
      .ctx_all_ready               (ctx_all_ready)
  );

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
    nzc_engine #(
        .NZC_HAS_EQ   (NZC_HAS_EQ),
        .NZC_HAS_OQPSK(NZC_HAS_OQPSK)
    ) u_engine (
        .clk                         (clk),
        .rst_n                       (rst_sync_n),
        .buf_engine_job_valid        (buf_engine_job_valid[engine]),
        .buf_engine_job              (buf_engine_job[engine]),
        .engine_sched_start          (engine_sched_start[engine]),
        .engine_sched_busy           (engine_sched_busy[engine]),
        .engine_sched_release_valid  (engine_sched_release_valid[engine]),
        .engine_sched_release_carrier(engine_sched_release_carrier[engine]),
        .engine_buf_rd_valid         (engine_buf_rd_valid[engine]),
        .engine_buf_rd               (engine_buf_rd[engine]),
        .buf_engine_rd_valid         (buf_engine_rd_valid[engine]),
        .buf_engine_rd_data          (buf_engine_rd_data[engine]),
        .engine_buf_done_valid       (engine_buf_done_valid[engine]),
        .engine_buf_done             (engine_buf_done[engine]),
        .engine_ctx_req_valid        (engine_ctx_req_valid[engine]),
        .engine_ctx_req              (engine_ctx_req[engine]),
        .ctx_engine_req_ready        (ctx_engine_req_ready[engine]),
        .ctx_engine_rsp_valid        (ctx_engine_rsp_valid[engine]),
        .ctx_engine_rsp              (ctx_engine_rsp[engine]),
        .engine_dma_valid            (engine_dma_valid[engine]),
        .engine_dma_out              (engine_dma_out[engine]),
        .engine_regs_status_valid    (engine_regs_status_valid[engine]),
        .engine_regs_status          (engine_regs_status[engine]),
        .engine_regs_sat             (engine_regs_sat[engine])
    );
  end

  // output and control
  nzc_dma #(
      .NZC_NUM_CARRIERS(CARRIERS)
  ) u_dma (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .engine_dma_valid(engine_dma_valid),
      .engine_dma_out  (engine_dma_out),
      .dma_sched_room  (dma_sched_room),
      .regs_dma_ring   (regs_dma_ring),
      .regs_dma_rd_idx (regs_dma_rd_idx),
      .regs_dma_start  (regs_dma_start),
      .regs_dma_restart(regs_dma_restart),
      .regs_dma_axi_cfg(regs_dma_axi_cfg),
      .regs_dma_clear  (regs_all_clear),
      .dma_regs_stat   (dma_regs_stat),
      .dma_regs_error  (dma_regs_error),
      .dma_regs_frame  (dma_regs_frame),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awlock    (m_axi_awlock),
      .m_axi_awcache   (m_axi_awcache),
      .m_axi_awprot    (m_axi_awprot),
      .m_axi_awqos     (m_axi_awqos),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .m_axi_arid      (m_axi_arid),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_arsize    (m_axi_arsize),
      .m_axi_arburst   (m_axi_arburst),
      .m_axi_arlock    (m_axi_arlock),
      .m_axi_arcache   (m_axi_arcache),
      .m_axi_arprot    (m_axi_arprot),
      .m_axi_arqos     (m_axi_arqos),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready),
      .m_axi_rid       (m_axi_rid),
      .m_axi_rdata     (m_axi_rdata),
      .m_axi_rresp     (m_axi_rresp),
      .m_axi_rlast     (m_axi_rlast),
      .m_axi_rvalid    (m_axi_rvalid),
      .m_axi_rready    (m_axi_rready)
  );

  nzc_regs #(
      .NZC_NUM_CARRIERS(CARRIERS),
      .NZC_HAS_EQ      (NZC_HAS_EQ),
      .NZC_HAS_OQPSK   (NZC_HAS_OQPSK)
  ) u_regs (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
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

endmodule

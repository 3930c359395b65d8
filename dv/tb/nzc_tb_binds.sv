bind nzc_tuner nzc_tb_tuner_check tuner_check (
    .clk              (clk),
    .rst_n            (rst_n),
    .ingest_tuner_beat(ingest_tuner_beat),
    .regs_tuner_cfg   (regs_tuner_cfg),
    .regs_tuner_epoch (regs_tuner_epoch),
    .tuner_buf_valid  (tuner_buf_valid),
    .tuner_buf_sample (tuner_buf_sample),
    .tuner_buf_los    (tuner_buf_los),
    .tuner_regs_stat  (tuner_regs_stat)
);

bind nzc_buf nzc_tb_buf_check buf_check (
    .clk                  (clk),
    .rst_n                (rst_n),
    .tuner_buf_valid      (tuner_buf_valid),
    .tuner_buf_sample     (tuner_buf_sample),
    .tuner_buf_los        (tuner_buf_los),
    .ingest_all_timestamp (ingest_all_timestamp),
    .regs_buf_cfg         (regs_buf_cfg),
    .regs_buf_epoch       (regs_buf_epoch),
    .regs_buf_clear       (regs_buf_clear),
    .ctx_buf_reset        (ctx_buf_reset),
    .ctx_buf_reset_seq    (ctx_buf_reset_seq),
    .buf_sched_ready      (buf_sched_ready),
    .buf_sched_age        (buf_sched_age),
    .sched_all_grant_valid(sched_all_grant_valid),
    .sched_all_grant      (sched_all_grant),
    .buf_engine_job_valid (buf_engine_job_valid),
    .buf_engine_job       (buf_engine_job),
    .engine_buf_done_valid(engine_buf_done_valid),
    .engine_buf_done      (engine_buf_done),
    .buf_regs_stat        (buf_regs_stat)
);

bind nzc_dma nzc_tb_dma_check dma_check (
    .clk             (clk),
    .rst_n           (rst_n),
    .engine_dma_valid(engine_dma_valid),
    .engine_dma_out  (engine_dma_out),
    .regs_dma_ring   (regs_dma_ring),
    .regs_dma_rd_idx (regs_dma_rd_idx),
    .regs_dma_start  (regs_dma_start),
    .regs_dma_restart(regs_dma_restart),
    .dma_regs_stat   (dma_regs_stat),
    .dma_regs_error  (dma_regs_error),
    .dma_regs_frame  (dma_regs_frame),
    .m_axi_awid      (m_axi_awid),
    .m_axi_awaddr    (m_axi_awaddr),
    .m_axi_awlen     (m_axi_awlen),
    .m_axi_awvalid   (m_axi_awvalid),
    .m_axi_awready   (m_axi_awready),
    .m_axi_wdata     (m_axi_wdata),
    .m_axi_wstrb     (m_axi_wstrb),
    .m_axi_wvalid    (m_axi_wvalid),
    .m_axi_wready    (m_axi_wready),
    .m_axi_bid       (m_axi_bid),
    .m_axi_bresp     (m_axi_bresp),
    .m_axi_bvalid    (m_axi_bvalid),
    .m_axi_bready    (m_axi_bready)
);

bind nzc_ingest nzc_tb_ingest_check ingest_check (
    .clk                 (clk),
    .rst_n               (rst_n),
    .s_axis_tdata        (s_axis_tdata),
    .s_axis_tvalid       (s_axis_tvalid),
    .s_axis_tready       (s_axis_tready),
    .regs_ingest_cfg     (regs_ingest_cfg),
    .regs_ingest_clear   (regs_ingest_clear),
    .ingest_tuner_beat   (ingest_tuner_beat),
    .ingest_all_timestamp(ingest_all_timestamp),
    .ingest_regs_stat    (ingest_regs_stat),
    .ingest_regs_gap     (ingest_regs_gap),
    .ingest_regs_sat     (ingest_regs_sat)
);

bind nzc_sched nzc_tb_sched_check sched_check (
    .clk                         (clk),
    .rst_n                       (rst_n),
    .buf_sched_ready             (buf_sched_ready),
    .buf_sched_age               (buf_sched_age),
    .ingest_all_timestamp        (ingest_all_timestamp),
    .engine_sched_start          (engine_sched_start),
    .engine_sched_release_valid  (engine_sched_release_valid),
    .engine_sched_release_carrier(engine_sched_release_carrier),
    .dma_sched_room              (dma_sched_room),
    .ctx_all_ready               (ctx_all_ready),
    .regs_sched_clear            (regs_sched_clear),
    .sched_all_grant_valid       (sched_all_grant_valid),
    .sched_all_grant             (sched_all_grant),
    .sched_regs_jobs             (sched_regs_jobs)
);

rtl/sva/nzc_buf_lane_sva.sv
rtl/sva/nzc_buf_sva.sv
rtl/sva/nzc_carrier_oqpsk_sva.sv
rtl/sva/nzc_carrier_quad_sva.sv
rtl/sva/nzc_carrier_sva.sv
rtl/sva/nzc_ctx_bank_sva.sv
rtl/sva/nzc_ctx_sva.sv
rtl/sva/nzc_dma_order_sva.sv
rtl/sva/nzc_dma_ring_sva.sv
rtl/sva/nzc_dma_sva.sv
rtl/sva/nzc_engine_sva.sv
rtl/sva/nzc_eq_sva.sv
rtl/sva/nzc_fifo_sva.sv
rtl/sva/nzc_frame_corr_sva.sv
rtl/sva/nzc_frame_sva.sv
rtl/sva/nzc_ingest_sva.sv
rtl/sva/nzc_mf_sva.sv
rtl/sva/nzc_ram_1p_sva.sv
rtl/sva/nzc_ram_2p_sva.sv
rtl/sva/nzc_regs_sva.sv
rtl/sva/nzc_sched_sva.sv
rtl/sva/nzc_timing_sva.sv
rtl/sva/nzc_tuner_fir_sva.sv
rtl/sva/nzc_tuner_hb_sva.sv
rtl/sva/nzc_tuner_los_fir_sva.sv
rtl/sva/nzc_tuner_sva.sv

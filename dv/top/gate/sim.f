// the synthesized nzc_sched comes first, so Verilator keeps it and drops the RTL module of the same name
build/syn/gate/nzc_sched_gate.v
-Wno-MODDUP
-f rtl/nzc_no_eq.f
// every checker but nzc_sched_sva, which binds to signals inside the RTL module
rtl/sva/nzc_buf_lane_sva.sv
rtl/sva/nzc_buf_sva.sv
rtl/sva/nzc_carrier_oqpsk_sva.sv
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
rtl/sva/nzc_timing_sva.sv
rtl/sva/nzc_tuner_fir_sva.sv
rtl/sva/nzc_tuner_hb_sva.sv
rtl/sva/nzc_tuner_los_fir_sva.sv
rtl/sva/nzc_tuner_sva.sv
dv/tb/nzc_tb_axis_if.sv
dv/tb/nzc_tb_axi_if.sv
dv/tb/nzc_tb_apb_if.sv
dv/tb/nzc_tb_pkg.sv
dv/tb/nzc_model_pkg.sv
dv/tb/nzc_tb_watchdog.sv
dv/tb/nzc_tb_ingest_check.sv
dv/tb/nzc_tb_tuner_check.sv
dv/tb/nzc_tb_buf_check.sv
dv/tb/nzc_tb_dma_check.sv
dv/tb/nzc_tb_sched_check.sv
dv/tb/nzc_tb_binds.sv
dv/tb/nzc_tb_load_cover.sv
dv/tb/nzc_tb_load_binds.sv
dv/tb/nzc_tb_top.sv
dv/tb/nzc_tb_regs.c
dv/tb/nzc_tb_cfg.c
dv/model/nzc_model_top.c
dv/model/nzc_model_ingest.c
dv/model/nzc_model_tuner.c
dv/model/nzc_model_buf.c
dv/model/nzc_model_dma.c
dv/model/nzc_model_sched.c
dv/model/nzc_model_mf.c
dv/model/nzc_model_timing.c
dv/model/nzc_model_carrier.c
dv/model/nzc_model_frame.c
dv/model/nzc_model_eq.c
dv/model/nzc_model_engine.c
--top-module nzc_tb_top

// the functional copies of the synthesized units come first, so Verilator keeps them and drops the RTL
// modules of the same names. nzc_tuner and nzc_buf stay RTL, because with their copies the build does not
// fit in the memory the layouts leave.
build/syn/gate/nzc_ingest_gate.v
build/syn/gate/nzc_sched_gate.v
build/syn/gate/nzc_ctx_gate.v
build/syn/gate/nzc_regs_gate.v
build/syn/gate/nzc_dma_gate.v
-Wno-MODDUP
dv/top/gate/nzc_gate.vlt
+define+NZC_GATE_CTX
-f rtl/nzc.f
// the checkers of the RTL units; those of the copies bind to signals inside the RTL they replace
rtl/sva/nzc_carrier_oqpsk_sva.sv
rtl/sva/nzc_carrier_sva.sv
rtl/sva/nzc_engine_sva.sv
rtl/sva/nzc_eq_sva.sv
rtl/sva/nzc_fifo_sva.sv
rtl/sva/nzc_frame_corr_sva.sv
rtl/sva/nzc_frame_sva.sv
rtl/sva/nzc_mf_sva.sv
rtl/sva/nzc_ram_1p_sva.sv
rtl/sva/nzc_ram_2p_sva.sv
rtl/sva/nzc_timing_sva.sv
rtl/sva/nzc_tuner_sva.sv
rtl/sva/nzc_tuner_hb_sva.sv
rtl/sva/nzc_tuner_fir_sva.sv
rtl/sva/nzc_tuner_los_fir_sva.sv
rtl/sva/nzc_buf_sva.sv
rtl/sva/nzc_buf_lane_sva.sv
-f dv/tb/nzc_tb_top.f
dv/tb/nzc_tb_load_cover.sv
dv/tb/nzc_tb_load_binds.sv

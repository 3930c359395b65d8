// the functional copies of the synthesized units come first, so Verilator keeps them and drops the RTL
// modules of the same names. nzc_tuner and the engine stay RTL, because with the copy of nzc_buf the build
// already needs about 14 GB.
build/syn/gate/nzc_ingest_gate.v
build/syn/gate/nzc_buf_gate.v
build/syn/gate/nzc_sched_gate.v
build/syn/gate/nzc_ctx_gate.v
build/syn/gate/nzc_regs_gate.v
build/syn/gate/nzc_dma_gate.v
-Wno-MODDUP
dv/top/gate/nzc_gate.vlt
+define+NZC_GATE_CTX
-f rtl/nzc.f
// the checkers of the RTL units. those of the copied units bind to signals inside the RTL they replace,
// except the port checker of nzc_buf, which binds to the copy's ports.
rtl/sva/nzc_carrier_oqpsk_sva.sv
rtl/sva/nzc_carrier_quad_sva.sv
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
-f dv/tb/nzc_tb_top.f
dv/tb/nzc_tb_load_cover.sv
dv/tb/nzc_tb_load_binds.sv

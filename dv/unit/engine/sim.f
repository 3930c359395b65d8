rtl/nzc_pkg.sv
rtl/nzc_ctx_word_pkg.sv
rtl/engine/nzc_frame_pkg.sv
rtl/engine/nzc_mf_fir.sv
rtl/engine/nzc_mf_agc.sv
rtl/engine/nzc_mf.sv
rtl/engine/nzc_timing_interp.sv
rtl/engine/nzc_timing_loop.sv
rtl/engine/nzc_timing_magnitude.sv
rtl/engine/nzc_timing.sv
rtl/engine/nzc_engine.sv
-y rtl/engine
rtl/sva/nzc_mf_sva.sv
rtl/sva/nzc_timing_sva.sv
rtl/sva/nzc_carrier_oqpsk_sva.sv
rtl/sva/nzc_carrier_quad_sva.sv
rtl/sva/nzc_carrier_sva.sv
rtl/sva/nzc_frame_corr_sva.sv
rtl/sva/nzc_frame_sva.sv
rtl/sva/nzc_engine_sva.sv
dv/unit/engine/tb_engine_env.sv
dv/unit/engine/tb_engine.sv
dv/unit/engine/nzc_engine_stim.c
--top-module tb_engine

rtl/nzc_pkg.sv
rtl/nzc_ctx_word_pkg.sv
rtl/engine/nzc_timing_interp.sv
rtl/engine/nzc_timing_loop.sv
rtl/engine/nzc_timing_magnitude.sv
rtl/engine/nzc_timing.sv
rtl/sva/nzc_timing_sva.sv
dv/unit/timing/tb_timing.sv
dv/unit/timing/timing_dpi.c
dv/model/nzc_model_timing.c
dv/model/nzc_model_mf.c
--top-module tb_timing

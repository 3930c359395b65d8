rtl/nzc_pkg.sv
rtl/nzc_ctx_word_pkg.sv
rtl/engine/nzc_eq_filter.sv
rtl/engine/nzc_eq_update.sv
rtl/engine/nzc_engine_close.sv
rtl/engine/nzc_eq_ctx.sv
rtl/engine/nzc_eq.sv
rtl/sva/nzc_eq_sva.sv
dv/unit/eq/tb_eq.sv
dv/unit/eq/eq_tb.c
dv/model/nzc_model_eq.c
dv/model/nzc_model_mf.c
--top-module tb_eq

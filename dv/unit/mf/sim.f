rtl/nzc_pkg.sv
rtl/nzc_ctx_word_pkg.sv
rtl/engine/nzc_mf_fir.sv
rtl/engine/nzc_mf_agc.sv
rtl/engine/nzc_mf.sv
rtl/sva/nzc_mf_sva.sv
dv/unit/mf/tb_mf.sv
dv/model/nzc_model_mf.c
dv/unit/mf/nzc_mf_dpi.c
--top-module tb_mf

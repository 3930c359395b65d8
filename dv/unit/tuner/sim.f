rtl/nzc_pkg.sv
rtl/common/nzc_ram_2p.sv
-f rtl/tuner/nzc_tuner.f
rtl/sva/nzc_ram_2p_sva.sv
rtl/sva/nzc_tuner_sva.sv
rtl/sva/nzc_tuner_hb_sva.sv
rtl/sva/nzc_tuner_los_fir_sva.sv
rtl/sva/nzc_tuner_fir_sva.sv
dv/unit/tuner/tb_tuner.sv
dv/model/nzc_model_tuner.c
dv/unit/tuner/nzc_tuner_dpi.c
dv/unit/tuner/nzc_tuner_spectrum.c
--top-module tb_tuner

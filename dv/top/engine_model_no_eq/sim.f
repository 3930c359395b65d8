-f rtl/nzc.f
-f rtl/nzc_sva.f
dv/tb/nzc_tb_axis_if.sv
dv/tb/nzc_tb_axi_if.sv
dv/tb/nzc_tb_apb_if.sv
dv/tb/nzc_tb_pkg.sv
dv/top/engine_model/tb_engine_model_top.sv
dv/top/engine_model/tb_engine_model.sv
dv/top/engine_model/tb_engine_model.c
dv/model/nzc_model_mf.c
dv/model/nzc_model_timing.c
dv/model/nzc_model_carrier.c
dv/model/nzc_model_frame.c
dv/model/nzc_model_eq.c
dv/model/nzc_model_engine.c
dv/model/nzc_model_tuner.c
--top-module tb_engine_model
-GNZC_HAS_EQ=0

rtl/nzc_pkg.sv
rtl/common/nzc_ram_1p.sv
rtl/sva/nzc_ram_1p_sva.sv
-f rtl/buf/nzc_buf.f
rtl/sva/nzc_buf_lane_sva.sv
rtl/sva/nzc_buf_sva.sv
dv/unit/buf/tb_buf_model_pkg.sv
dv/unit/buf/tb_buf.sv
dv/model/nzc_model_buf.c
dv/unit/buf/nzc_buf_dpi.c
--top-module tb_buf

-f rtl/nzc_no_eq.f
-f rtl/nzc_sva.f
-f dv/tb/nzc_tb_top.f
dv/tb/nzc_tb_load_cover.sv
dv/tb/nzc_tb_load_binds.sv

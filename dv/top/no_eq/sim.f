-f rtl/nzc_no_eq.f
-f rtl/nzc_sva.f
-f dv/tb/nzc_tb_top.f

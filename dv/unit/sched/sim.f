rtl/nzc_pkg.sv
-f rtl/sched/nzc_sched.f
rtl/sva/nzc_sched_sva.sv
dv/unit/sched/tb_sched.sv
--top-module tb_sched

rtl/sched/nzc_sched.sv

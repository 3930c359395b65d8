# bounded wait with engines that accept jobs (room and store ready held high)
[options]
mode bmc
depth 40

[engines]
abc bmc3

[script]
read_slang -DNZC_FORMAL_LIVE -DNZC_FORMAL_WAIT_LIMIT=26 nzc_pkg.sv nzc_sched.sv nzc_sched_formal.sv --top nzc_sched_formal
prep -top nzc_sched_formal

[files]
../rtl/nzc_pkg.sv
../rtl/sched/nzc_sched.sv
nzc_sched_formal.sv

# ownership, grant conditions and data-age order, with free room and store-ready inputs
[options]
mode bmc
depth 30

[engines]
abc bmc3

[script]
read_slang -DNZC_FORMAL_WAIT_LIMIT=0 nzc_pkg.sv nzc_sched.sv nzc_sched_formal.sv --top nzc_sched_formal
prep -top nzc_sched_formal

[files]
../rtl/nzc_pkg.sv
../rtl/sched/nzc_sched.sv
nzc_sched_formal.sv

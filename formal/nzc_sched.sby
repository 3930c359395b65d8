# ownership, grant conditions and data-age order, with free room and store-ready inputs
# bmc: bounded, depth 30, every property
# own: k-induction, depth 3, ownership and grant conditions with the lemmas of the harness
[tasks]
bmc
own

[options]
bmc: mode bmc
bmc: depth 30
own: mode prove
own: depth 3

[engines]
bmc: abc bmc3
own: smtbmc yices

[script]
bmc: read_slang -DNZC_FORMAL_WAIT_LIMIT=0 nzc_pkg.sv nzc_sched.sv nzc_sched_formal.sv --top nzc_sched_formal
own: read_slang -DNZC_FORMAL_INDUCTION -DNZC_FORMAL_WAIT_LIMIT=0 nzc_pkg.sv nzc_sched.sv nzc_sched_formal.sv --top nzc_sched_formal
prep -top nzc_sched_formal

[files]
../rtl/nzc_pkg.sv
../rtl/sched/nzc_sched.sv
nzc_sched_formal.sv

# bounded wait with engines that accept jobs (room and store ready held high)
# bmc: bounded, depth 40, every property
# wait: k-induction, depth 30, the wait bound, ownership and grant conditions with the lemmas of the harness
[tasks]
bmc
wait

[options]
bmc: mode bmc
bmc: depth 40
wait: mode prove
wait: depth 30

[engines]
bmc: abc bmc3
wait: smtbmc yices

[script]
bmc: read_slang -DNZC_FORMAL_LIVE -DNZC_FORMAL_WAIT_LIMIT=26 nzc_pkg.sv nzc_sched.sv nzc_sched_formal.sv --top nzc_sched_formal
wait: read_slang -DNZC_FORMAL_INDUCTION -DNZC_FORMAL_LIVE -DNZC_FORMAL_WAIT_LIMIT=26 nzc_pkg.sv nzc_sched.sv nzc_sched_formal.sv --top nzc_sched_formal
prep -top nzc_sched_formal

[files]
../rtl/nzc_pkg.sv
../rtl/sched/nzc_sched.sv
nzc_sched_formal.sv

# mutant 26 against the carrier loop from reset, k-induction with the miter's lemmas
# unit: rtl/engine/nzc_carrier.sv
# Both copies start from the same power-up state. The lemmas hold every register of the two copies
# equal except freq_used, which differs only until the first job load clears it, while the block
# estimate is still off. The sine tables and the arrays are mapped to logic and flops, because a
# table memory would start from any contents in the induction step.
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang @ROOT@/rtl/nzc_pkg.sv @ROOT@/rtl/nzc_ctx_word_pkg.sv @ROOT@/rtl/engine/nzc_carrier_sincos.sv @ROOT@/rtl/engine/nzc_carrier_cordic.sv @ROOT@/rtl/engine/nzc_carrier_freq.sv @ROOT@/rtl/engine/nzc_carrier_dd.sv @ROOT@/rtl/engine/nzc_carrier_quad.sv @ROOT@/rtl/engine/nzc_carrier_oqpsk.sv @ROOT@/rtl/engine/nzc_carrier_drop.sv @ROOT@/rtl/engine/nzc_carrier_known.sv @ROOT@/rtl/engine/nzc_carrier_rotate.sv @ROOT@/rtl/engine/nzc_carrier_loop.sv @ROOT@/rtl/engine/nzc_carrier_slip.sv @ROOT@/rtl/engine/nzc_engine_close.sv @ROOT@/rtl/engine/nzc_carrier_job.sv @ROOT@/rtl/engine/nzc_carrier.sv @MUTANT@ @MUTANT_UNIT@ @ROOT@/formal/nzc_carrier_m26_miter.sv --top nzc_carrier_m26_miter
prep -top nzc_carrier_m26_miter
memory_map
opt_clean

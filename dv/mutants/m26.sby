# mutant 26 against the carrier loop from reset, k-induction with the miter's lemmas
# unit: rtl/engine/nzc_carrier.sv
# The estimate enables of both copies are cut free and assumed equal: the mutated register is an output
# of nzc_carrier_freq and feeds nothing that forms the estimate.
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang @ROOT@/rtl/nzc_pkg.sv @ROOT@/rtl/nzc_ctx_word_pkg.sv @ROOT@/rtl/engine/nzc_carrier_sincos.sv @ROOT@/rtl/engine/nzc_carrier_cordic.sv @ROOT@/rtl/engine/nzc_carrier_freq.sv @ROOT@/rtl/engine/nzc_carrier_dd.sv @ROOT@/rtl/engine/nzc_carrier_oqpsk.sv @ROOT@/rtl/engine/nzc_carrier_drop.sv @ROOT@/rtl/engine/nzc_carrier_known.sv @ROOT@/rtl/engine/nzc_carrier.sv @MUTANT@ @MUTANT_UNIT@ @ROOT@/formal/nzc_carrier_m26_miter.sv --top nzc_carrier_m26_miter
prep -top nzc_carrier_m26_miter
cutpoint w:u_gold.u_freq.estimate_en w:u_mutant.u_freq.estimate_en

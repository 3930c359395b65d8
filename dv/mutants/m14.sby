# mutant 14 against the matched filter from reset, k-induction with the miter's lemmas
# unit: rtl/engine/nzc_mf.sv
# The inputs of the filter and of the gain stage are cut free in both copies and assumed equal: the
# mutated register feeds none of them. The product registers are cut free too; the miter keeps them equal
# wherever their operands were equal.
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang @ROOT@/rtl/nzc_pkg.sv @ROOT@/rtl/nzc_ctx_word_pkg.sv @ROOT@/rtl/engine/nzc_mf_fir.sv @ROOT@/rtl/engine/nzc_mf_agc.sv @ROOT@/rtl/engine/nzc_mf.sv @MUTANT@ @MUTANT_UNIT@ @ROOT@/formal/nzc_mf_m14_miter.sv --top nzc_mf_m14_miter
prep -top nzc_mf_m14_miter
cutpoint w:u_gold.run_q w:u_gold.push w:u_gold.stage_pair w:u_gold.pair_index_q w:u_gold.coef_q w:u_gold.agc_copy w:u_gold.next_agc_enable_q w:u_gold.next_agc_step_shift_q w:u_gold.next_agc_target_q w:u_gold.next_tol_q w:u_gold.next_gain_q
cutpoint w:u_mutant.run_q w:u_mutant.push w:u_mutant.stage_pair w:u_mutant.pair_index_q w:u_mutant.coef_q w:u_mutant.agc_copy w:u_mutant.next_agc_enable_q w:u_mutant.next_agc_step_shift_q w:u_mutant.next_agc_target_q w:u_mutant.next_tol_q w:u_mutant.next_gain_q
cutpoint w:u_gold.u_fir.prod_q* w:u_mutant.u_fir.prod_q* w:u_gold.u_agc.m9_prod_q* w:u_mutant.u_agc.m9_prod_q*
cutpoint w:u_gold.u_agc.q1_square_q* w:u_mutant.u_agc.q1_square_q*

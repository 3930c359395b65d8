# the memories are mapped to flops before the comparison, because the default memory pass packs the
# mutant's extra write into wider words and no register name would match
[gold]
read_slang @ROOT@/rtl/nzc_pkg.sv @ROOT@/rtl/engine/nzc_eq_filter.sv --top nzc_eq_filter
prep -top nzc_eq_filter
memory_collect
memory_map
opt_clean -purge

[gate]
read_slang @ROOT@/rtl/nzc_pkg.sv @MUTANT@ --top nzc_eq_filter_mutant
rename nzc_eq_filter_mutant nzc_eq_filter
prep -top nzc_eq_filter
memory_collect
memory_map
opt_clean -purge

[strategy simple]
use sat
depth 10

[strategy sby]
use sby
depth 10
engine smtbmc yices

rtl/nzc_pkg.sv
rtl/nzc_ctx_word_pkg.sv
-f rtl/regs/nzc_regs.f
rtl/sva/nzc_regs_sva.sv
dv/unit/regs/tb_regs_ctx.sv
dv/unit/regs/tb_regs.sv
dv/unit/regs/nzc_regs_table.c
--top-module tb_regs

rtl/ctx/nzc_ctx_bank.sv
rtl/ctx/nzc_ctx.sv

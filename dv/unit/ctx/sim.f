rtl/nzc_pkg.sv
rtl/common/nzc_secded_pkg.sv
rtl/common/nzc_secded_enc.sv
rtl/common/nzc_secded_dec.sv
rtl/common/nzc_ram_1p.sv
rtl/sva/nzc_ram_1p_sva.sv
-f rtl/ctx/nzc_ctx.f
rtl/sva/nzc_ctx_bank_sva.sv
rtl/sva/nzc_ctx_sva.sv
dv/unit/ctx/tb_ctx.sv
--top-module tb_ctx

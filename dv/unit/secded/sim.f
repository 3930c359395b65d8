rtl/common/nzc_secded_pkg.sv
rtl/common/nzc_secded_enc.sv
rtl/common/nzc_secded_dec.sv
dv/unit/secded/tb_secded.sv
dv/unit/secded/nzc_hsiao_ref.c
--top-module tb_secded

rtl/nzc_pkg.sv
rtl/nzc_ctx_word_pkg.sv
rtl/engine/nzc_carrier_sincos.sv
rtl/engine/nzc_carrier_cordic.sv
rtl/engine/nzc_carrier_freq.sv
rtl/engine/nzc_carrier_dd.sv
rtl/engine/nzc_carrier_quad.sv
rtl/engine/nzc_carrier_oqpsk.sv
rtl/engine/nzc_carrier_drop.sv
rtl/engine/nzc_carrier_known.sv
rtl/engine/nzc_carrier_rotate.sv
rtl/engine/nzc_carrier_loop.sv
rtl/engine/nzc_carrier_slip.sv
rtl/engine/nzc_engine_close.sv
rtl/engine/nzc_carrier_job.sv
rtl/engine/nzc_carrier.sv
rtl/sva/nzc_carrier_oqpsk_sva.sv
rtl/sva/nzc_carrier_quad_sva.sv
rtl/sva/nzc_carrier_sva.sv
dv/unit/carrier/tb_carrier.sv
dv/unit/carrier/carrier_dpi.c
dv/model/nzc_model_carrier.c
dv/model/nzc_model_mf.c
dv/unit/carrier/carrier_stim.c
--top-module tb_carrier

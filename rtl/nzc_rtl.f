rtl/nzc_pkg.sv
rtl/nzc_ctx_word_pkg.sv
rtl/common/nzc_secded_pkg.sv
rtl/common/nzc_rst_sync.sv
rtl/common/nzc_ram_1p.sv
rtl/common/nzc_ram_2p.sv
rtl/common/nzc_fifo.sv
rtl/common/nzc_secded_enc.sv
rtl/common/nzc_secded_dec.sv
rtl/ingest/nzc_ingest_dc.sv
rtl/ingest/nzc_ingest_power.sv
rtl/ingest/nzc_ingest.sv
-f rtl/tuner/nzc_tuner.f
-f rtl/buf/nzc_buf.f
-f rtl/sched/nzc_sched.f
-f rtl/ctx/nzc_ctx.f
-f rtl/engine/nzc_engine.f
-f rtl/dma/nzc_dma.f
-f rtl/regs/nzc_regs.f
rtl/nzc_top.sv

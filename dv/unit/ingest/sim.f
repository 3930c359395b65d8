rtl/nzc_pkg.sv
rtl/ingest/nzc_ingest_dc.sv
rtl/ingest/nzc_ingest_power.sv
rtl/ingest/nzc_ingest.sv
rtl/sva/nzc_ingest_sva.sv
dv/unit/ingest/tb_ingest.sv
dv/model/nzc_model_ingest.c
dv/unit/ingest/nzc_ingest_dpi.c
--top-module tb_ingest

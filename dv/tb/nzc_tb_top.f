dv/tb/nzc_tb_axis_if.sv
dv/tb/nzc_tb_axi_if.sv
dv/tb/nzc_tb_apb_if.sv
dv/tb/nzc_tb_pkg.sv
dv/tb/nzc_model_pkg.sv
dv/tb/nzc_tb_watchdog.sv
dv/tb/nzc_tb_ingest_check.sv
dv/tb/nzc_tb_tuner_check.sv
dv/tb/nzc_tb_buf_check.sv
dv/tb/nzc_tb_dma_check.sv
dv/tb/nzc_tb_sched_check.sv
dv/tb/nzc_tb_binds.sv
dv/tb/nzc_tb_swap_check.sv
dv/tb/nzc_tb_swap_binds.sv
dv/tb/nzc_tb_top.sv
dv/tb/nzc_tb_regs.c
dv/tb/nzc_tb_cfg.c
dv/model/nzc_model_top.c
dv/model/nzc_model_ingest.c
dv/model/nzc_model_tuner.c
dv/model/nzc_model_buf.c
dv/model/nzc_model_dma.c
dv/model/nzc_model_sched.c
dv/model/nzc_model_mf.c
dv/model/nzc_model_timing.c
dv/model/nzc_model_carrier.c
dv/model/nzc_model_frame.c
dv/model/nzc_model_eq.c
dv/model/nzc_model_engine.c
--top-module nzc_tb_top

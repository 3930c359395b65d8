rtl/nzc_pkg.sv
rtl/nzc_ctx_word_pkg.sv
rtl/engine/nzc_frame_pkg.sv
rtl/engine/nzc_frame_tables.sv
rtl/engine/nzc_frame_scale.sv
rtl/engine/nzc_frame_stamp.sv
rtl/engine/nzc_frame_corr.sv
rtl/engine/nzc_frame_sync.sv
rtl/engine/nzc_frame_llr.sv
rtl/engine/nzc_frame_cordic.sv
rtl/engine/nzc_frame_pilot.sv
rtl/engine/nzc_frame_ctx.sv
rtl/engine/nzc_frame_record.sv
rtl/engine/nzc_frame_align.sv
rtl/engine/nzc_frame_head.sv
rtl/engine/nzc_frame_feedback.sv
rtl/engine/nzc_frame_estimate.sv
rtl/engine/nzc_frame_tail.sv
rtl/engine/nzc_frame_save.sv
rtl/engine/nzc_frame.sv
rtl/sva/nzc_frame_corr_sva.sv
rtl/sva/nzc_frame_sva.sv
dv/unit/frame/tb_frame.sv
dv/model/nzc_model_mf.c
dv/model/nzc_model_frame.c
dv/unit/frame/frame_dpi.c
dv/unit/frame/frame_stim.c
--top-module tb_frame

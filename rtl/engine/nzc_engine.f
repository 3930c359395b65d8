rtl/engine/nzc_mf_fir.sv
rtl/engine/nzc_mf_agc.sv
rtl/engine/nzc_mf.sv
rtl/engine/nzc_timing_interp.sv
rtl/engine/nzc_timing_loop.sv
rtl/engine/nzc_timing_magnitude.sv
rtl/engine/nzc_timing.sv
rtl/engine/nzc_eq_filter.sv
rtl/engine/nzc_eq_update.sv
rtl/engine/nzc_engine_close.sv
rtl/engine/nzc_eq_ctx.sv
rtl/engine/nzc_eq.sv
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
rtl/engine/nzc_carrier_job.sv
rtl/engine/nzc_carrier.sv
rtl/engine/nzc_frame_pkg.sv
rtl/engine/nzc_frame_tables.sv
rtl/engine/nzc_frame_corr.sv
rtl/engine/nzc_frame_sync.sv
rtl/engine/nzc_frame_scale.sv
rtl/engine/nzc_frame_llr.sv
rtl/engine/nzc_frame_cordic.sv
rtl/engine/nzc_frame_pilot.sv
rtl/engine/nzc_frame_stamp.sv
rtl/engine/nzc_frame_ctx.sv
rtl/engine/nzc_frame_record.sv
rtl/engine/nzc_frame_align.sv
rtl/engine/nzc_frame_head.sv
rtl/engine/nzc_frame_feedback.sv
rtl/engine/nzc_frame_estimate.sv
rtl/engine/nzc_frame_tail.sv
rtl/engine/nzc_frame_save.sv
rtl/engine/nzc_frame.sv
rtl/engine/nzc_engine.sv

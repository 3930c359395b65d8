module nzc_carrier_m26_miter
  import nzc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic eq_carrier_valid,
    input nzc_stage_t eq_carrier_sample,
    input nzc_token_t eq_carrier_token,
    input logic frame_carrier_fb_valid,
    input nzc_frame_fb_t frame_carrier_fb,
    input logic ctx_carrier_req_ready,
    input logic ctx_carrier_rsp_valid,
    input nzc_ctx_rsp_t ctx_carrier_rsp
);

  logic started_q = 1'b0;
  logic loaded_q;
  logic state_equal;
  logic freq_state_equal;
  logic dd_state_equal;
  logic oqpsk_state_equal;

  logic gold_frame_valid;
  nzc_stage_t gold_frame_sample;
  nzc_token_t gold_frame_token;
  logic gold_eq_err_valid;
  nzc_eq_err_t gold_eq_err;
  logic gold_timing_fb_valid;
  nzc_timing_fb_t gold_timing_fb;
  logic gold_ctx_req_valid;
  nzc_ctx_req_t gold_ctx_req;
  logic gold_engine_saved_valid;
  logic [NZC_CARRIER_W-1:0] gold_engine_saved_carrier;
  logic [NZC_SAT_W-1:0] gold_regs_sat;
  logic mutant_frame_valid;
  nzc_stage_t mutant_frame_sample;
  nzc_token_t mutant_frame_token;
  logic mutant_eq_err_valid;
  nzc_eq_err_t mutant_eq_err;
  logic mutant_timing_fb_valid;
  nzc_timing_fb_t mutant_timing_fb;
  logic mutant_ctx_req_valid;
  nzc_ctx_req_t mutant_ctx_req;
  logic mutant_engine_saved_valid;
  logic [NZC_CARRIER_W-1:0] mutant_engine_saved_carrier;
  logic [NZC_SAT_W-1:0] mutant_regs_sat;

  nzc_carrier u_gold (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .eq_carrier_valid            (eq_carrier_valid),
      .eq_carrier_sample           (eq_carrier_sample),
      .eq_carrier_token            (eq_carrier_token),
      .frame_carrier_fb_valid      (frame_carrier_fb_valid),
      .frame_carrier_fb            (frame_carrier_fb),
      .ctx_carrier_req_ready       (ctx_carrier_req_ready),
      .ctx_carrier_rsp_valid       (ctx_carrier_rsp_valid),
      .ctx_carrier_rsp             (ctx_carrier_rsp),
      .carrier_frame_valid         (gold_frame_valid),
      .carrier_frame_sample        (gold_frame_sample),
      .carrier_frame_token         (gold_frame_token),
      .carrier_eq_err_valid        (gold_eq_err_valid),
      .carrier_eq_err              (gold_eq_err),
      .carrier_timing_fb_valid     (gold_timing_fb_valid),
      .carrier_timing_fb           (gold_timing_fb),
      .carrier_ctx_req_valid       (gold_ctx_req_valid),
      .carrier_ctx_req             (gold_ctx_req),
      .carrier_engine_saved_valid  (gold_engine_saved_valid),
      .carrier_engine_saved_carrier(gold_engine_saved_carrier),
      .carrier_regs_sat            (gold_regs_sat)
  );

  nzc_carrier_mutant u_mutant (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .eq_carrier_valid            (eq_carrier_valid),
      .eq_carrier_sample           (eq_carrier_sample),
      .eq_carrier_token            (eq_carrier_token),
      .frame_carrier_fb_valid      (frame_carrier_fb_valid),
      .frame_carrier_fb            (frame_carrier_fb),
      .ctx_carrier_req_ready       (ctx_carrier_req_ready),
      .ctx_carrier_rsp_valid       (ctx_carrier_rsp_valid),
      .ctx_carrier_rsp             (ctx_carrier_rsp),
      .carrier_frame_valid         (mutant_frame_valid),
      .carrier_frame_sample        (mutant_frame_sample),
      .carrier_frame_token         (mutant_frame_token),
      .carrier_eq_err_valid        (mutant_eq_err_valid),
      .carrier_eq_err              (mutant_eq_err),
      .carrier_timing_fb_valid     (mutant_timing_fb_valid),
      .carrier_timing_fb           (mutant_timing_fb),
      .carrier_ctx_req_valid       (mutant_ctx_req_valid),
      .carrier_ctx_req             (mutant_ctx_req),
      .carrier_engine_saved_valid  (mutant_engine_saved_valid),
      .carrier_engine_saved_carrier(mutant_engine_saved_carrier),
      .carrier_regs_sat            (mutant_regs_sat)
  );

  // both copies start in reset, from the same power-up state
  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
      assume (state_equal && freq_state_equal && dd_state_equal && oqpsk_state_equal);
      assume (u_gold.u_job.save_word0_q == u_mutant.u_job.save_word0_q);
      assume (u_gold.u_job.save_word1_q == u_mutant.u_job.save_word1_q);
    end
  end

  // a job load has started since reset, which clears freq_used in both copies
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= 1'b0;
    end else if (u_gold.u_job.load_start) begin
      loaded_q <= 1'b1;
    end
  end

  // every output
  always_comb begin
    if (started_q) begin
      assert (gold_frame_valid == mutant_frame_valid);
      assert (gold_frame_sample == mutant_frame_sample);
      assert (gold_frame_token == mutant_frame_token);
      assert (gold_eq_err_valid == mutant_eq_err_valid);
      assert (gold_eq_err == mutant_eq_err);
      assert (gold_timing_fb_valid == mutant_timing_fb_valid);
      assert (gold_timing_fb == mutant_timing_fb);
      assert (gold_ctx_req_valid == mutant_ctx_req_valid);
      assert (gold_ctx_req == mutant_ctx_req);
      assert (gold_engine_saved_valid == mutant_engine_saved_valid);
      assert (gold_engine_saved_carrier == mutant_engine_saved_carrier);
      assert (gold_regs_sat == mutant_regs_sat);
    end
  end

  // lemmas: every register outside nzc_carrier_freq is the same in both copies, except saved words
  // 0 and 1 that will not be written
  always_comb begin
    state_equal = 1'b1;
    for (int i = 0; i < 6; i++) begin
      state_equal &= u_gold.u_rotate.ctl_q[i] == u_mutant.u_rotate.ctl_q[i];
    end
    state_equal &= u_gold.token_q == u_mutant.token_q;
    state_equal &= u_gold.carrier_frame_valid == u_mutant.carrier_frame_valid;
    state_equal &= u_gold.carrier_frame_sample == u_mutant.carrier_frame_sample;
    state_equal &= u_gold.u_rotate.sample_s1 == u_mutant.u_rotate.sample_s1;
    state_equal &= u_gold.u_rotate.theta_s1 == u_mutant.u_rotate.theta_s1;
    state_equal &= u_gold.u_rotate.sample_s2 == u_mutant.u_rotate.sample_s2;
    state_equal &= u_gold.u_rotate.idx_s2 == u_mutant.u_rotate.idx_s2;
    state_equal &= u_gold.u_rotate.sample_s3 == u_mutant.u_rotate.sample_s3;
    state_equal &= u_gold.u_rotate.cos_s3 == u_mutant.u_rotate.cos_s3;
    state_equal &= u_gold.u_rotate.sin_s3 == u_mutant.u_rotate.sin_s3;
    state_equal &= u_gold.u_rotate.prod_rc_s4 == u_mutant.u_rotate.prod_rc_s4;
    state_equal &= u_gold.u_rotate.prod_is_s4 == u_mutant.u_rotate.prod_is_s4;
    state_equal &= u_gold.u_rotate.prod_ic_s4 == u_mutant.u_rotate.prod_ic_s4;
    state_equal &= u_gold.u_rotate.prod_rs_s4 == u_mutant.u_rotate.prod_rs_s4;
    state_equal &= u_gold.u_rotate.sum_re_s5 == u_mutant.u_rotate.sum_re_s5;
    state_equal &= u_gold.u_rotate.sum_im_s5 == u_mutant.u_rotate.sum_im_s5;
    state_equal &= u_gold.u_rotate.sat_s6 == u_mutant.u_rotate.sat_s6;
    state_equal &= u_gold.u_rotate.z_s6 == u_mutant.u_rotate.z_s6;
    for (int i = 0; i < 12; i++) begin
      state_equal &= u_gold.u_cordic.valid_q[i] == u_mutant.u_cordic.valid_q[i];
      state_equal &= u_gold.u_cordic.x_q[i] == u_mutant.u_cordic.x_q[i];
      state_equal &= u_gold.u_cordic.y_q[i] == u_mutant.u_cordic.y_q[i];
      state_equal &= u_gold.u_cordic.angle_q[i] == u_mutant.u_cordic.angle_q[i];
    end
    state_equal &= u_gold.u_loop.sym_s19 == u_mutant.u_loop.sym_s19;
    state_equal &= u_gold.u_loop.err_s19 == u_mutant.u_loop.err_s19;
    state_equal &= u_gold.u_loop.freq_s19 == u_mutant.u_loop.freq_s19;
    state_equal &= u_gold.u_loop.good_s19 == u_mutant.u_loop.good_s19;
    state_equal &= u_gold.u_loop.known_pipe_q == u_mutant.u_loop.known_pipe_q;
    state_equal &= u_gold.u_loop.known_s19 == u_mutant.u_loop.known_s19;
    state_equal &= u_gold.u_loop.framed_pipe_q == u_mutant.u_loop.framed_pipe_q;
    state_equal &= u_gold.u_loop.framed_s19 == u_mutant.u_loop.framed_s19;
    state_equal &= u_gold.u_job.load_disc_q == u_mutant.u_job.load_disc_q;
    state_equal &= u_gold.u_job.load_ctx_lost_q == u_mutant.u_job.load_ctx_lost_q;
    for (int i = 0; i < 2; i++) begin
      state_equal &= u_gold.u_known.fb_q[i] == u_mutant.u_known.fb_q[i];
    end
    state_equal &= u_gold.u_known.gap_q == u_mutant.u_known.gap_q;
    state_equal &= u_gold.u_known.span_q == u_mutant.u_known.span_q;
    state_equal &= u_gold.u_known.last_known_q == u_mutant.u_known.last_known_q;
    state_equal &= u_gold.u_known.framed_q == u_mutant.u_known.framed_q;
    state_equal &= u_gold.u_loop.sym_s20 == u_mutant.u_loop.sym_s20;
    state_equal &= u_gold.u_loop.dp_s20 == u_mutant.u_loop.dp_s20;
    state_equal &= u_gold.u_loop.di_s20 == u_mutant.u_loop.di_s20;
    state_equal &= u_gold.u_loop.df_s20 == u_mutant.u_loop.df_s20;
    state_equal &= u_gold.u_loop.fb_valid_s1 == u_mutant.u_loop.fb_valid_s1;
    state_equal &= u_gold.u_loop.fb_rotation_s1 == u_mutant.u_loop.fb_rotation_s1;
    state_equal &= u_gold.u_loop.pilot_term_s1 == u_mutant.u_loop.pilot_term_s1;
    state_equal &= u_gold.u_loop.corr_inc_s21 == u_mutant.u_loop.corr_inc_s21;
    state_equal &= u_gold.u_loop.nu_inc_s21 == u_mutant.u_loop.nu_inc_s21;
    state_equal &= u_gold.u_loop.cfg_q == u_mutant.u_loop.cfg_q;
    state_equal &= u_gold.u_loop.theta_main_q == u_mutant.u_loop.theta_main_q;
    state_equal &= u_gold.u_loop.theta_corr_q == u_mutant.u_loop.theta_corr_q;
    state_equal &= u_gold.u_loop.nu_q == u_mutant.u_loop.nu_q;
    state_equal &= u_gold.u_loop.phi_prev_q == u_mutant.u_loop.phi_prev_q;
    state_equal &= u_gold.u_loop.prev_valid_q == u_mutant.u_loop.prev_valid_q;
    state_equal &= u_gold.u_loop.score_q == u_mutant.u_loop.score_q;
    state_equal &= u_gold.u_loop.lock_q == u_mutant.u_loop.lock_q;
    state_equal &= u_gold.u_loop.lock_s20 == u_mutant.u_loop.lock_s20;
    state_equal &= u_gold.u_loop.held_q == u_mutant.u_loop.held_q;
    state_equal &= u_gold.u_loop.hold_count_q == u_mutant.u_loop.hold_count_q;
    state_equal &= u_gold.u_loop.gear_q == u_mutant.u_loop.gear_q;
    state_equal &= u_gold.u_loop.recover_q == u_mutant.u_loop.recover_q;
    state_equal &= u_gold.u_loop.eq_event_q == u_mutant.u_loop.eq_event_q;
    state_equal &= u_gold.u_drop.sym_index_q == u_mutant.u_drop.sym_index_q;
    state_equal &= u_gold.u_drop.count_q == u_mutant.u_drop.count_q;
    state_equal &= u_gold.u_drop.low_q == u_mutant.u_drop.low_q;
    state_equal &= u_gold.u_drop.drop_pulse == u_mutant.u_drop.drop_pulse;
    state_equal &= u_gold.u_job.capture_run_q == u_mutant.u_job.capture_run_q;
    state_equal &= u_gold.u_job.capture_count_q == u_mutant.u_job.capture_count_q;
    state_equal &= u_gold.u_job.u_close.run_q == u_mutant.u_job.u_close.run_q;
    state_equal &= u_gold.u_job.u_close.count_q == u_mutant.u_job.u_close.count_q;
    state_equal &= u_gold.u_job.u_close.carrier_q == u_mutant.u_job.u_close.carrier_q;
    state_equal &= u_gold.u_job.u_close.report_q == u_mutant.u_job.u_close.report_q;
    state_equal &= u_gold.u_job.load_pending_q == u_mutant.u_job.load_pending_q;
    state_equal &= u_gold.u_job.load_started_q == u_mutant.u_job.load_started_q;
    state_equal &= u_gold.u_job.load_carrier_q == u_mutant.u_job.load_carrier_q;
    state_equal &= u_gold.u_job.load_fresh_q == u_mutant.u_job.load_fresh_q;
    state_equal &= u_gold.u_job.load_timing_lock_q == u_mutant.u_job.load_timing_lock_q;
    state_equal &= u_gold.u_job.load_los_q == u_mutant.u_job.load_los_q;
    state_equal &= u_gold.u_job.load_mod_q == u_mutant.u_job.load_mod_q;
    state_equal &= u_gold.u_job.load_issue_q == u_mutant.u_job.load_issue_q;
    state_equal &= u_gold.u_job.load_rsp_q == u_mutant.u_job.load_rsp_q;
    state_equal &= u_gold.u_job.load_wait_q == u_mutant.u_job.load_wait_q;
    state_equal &= u_gold.u_job.job_active_q == u_mutant.u_job.job_active_q;
    state_equal &= u_gold.u_job.job_carrier_q == u_mutant.u_job.job_carrier_q;
    state_equal &= u_gold.u_job.job_timing_lock_q == u_mutant.u_job.job_timing_lock_q;
    state_equal &= u_gold.u_job.job_los_q == u_mutant.u_job.job_los_q;
    state_equal &= u_gold.u_job.job_fresh_q == u_mutant.u_job.job_fresh_q;
    state_equal &= u_gold.u_job.mod_q == u_mutant.u_job.mod_q;
    state_equal &= u_gold.u_job.save_pending_q == u_mutant.u_job.save_pending_q;
    state_equal &= u_gold.u_job.save_carrier_q == u_mutant.u_job.save_carrier_q;
    state_equal &= u_gold.u_job.save_issue_q == u_mutant.u_job.save_issue_q;
    state_equal &= u_gold.u_job.save_word2_q == u_mutant.u_job.save_word2_q;
    state_equal &= u_gold.u_job.stall_save_q == u_mutant.u_job.stall_save_q;
    state_equal &= gold_engine_saved_valid == mutant_engine_saved_valid;
    state_equal &= gold_engine_saved_carrier == mutant_engine_saved_carrier;
    state_equal &= gold_regs_sat == mutant_regs_sat;
  end

  always_comb begin
    dd_state_equal = 1'b1;
    dd_state_equal &= u_gold.g_dd.u_dd.rot_valid_q == u_mutant.g_dd.u_dd.rot_valid_q;
    dd_state_equal &= u_gold.g_dd.u_dd.cos_s4 == u_mutant.g_dd.u_dd.cos_s4;
    dd_state_equal &= u_gold.g_dd.u_dd.sin_s4 == u_mutant.g_dd.u_dd.sin_s4;
    dd_state_equal &= u_gold.g_dd.u_dd.cos_s5 == u_mutant.g_dd.u_dd.cos_s5;
    dd_state_equal &= u_gold.g_dd.u_dd.sin_s5 == u_mutant.g_dd.u_dd.sin_s5;
    dd_state_equal &= u_gold.g_dd.u_dd.cos_s6 == u_mutant.g_dd.u_dd.cos_s6;
    dd_state_equal &= u_gold.g_dd.u_dd.sin_s6 == u_mutant.g_dd.u_dd.sin_s6;
    dd_state_equal &= u_gold.g_dd.u_dd.ref_diag_q == u_mutant.g_dd.u_dd.ref_diag_q;
    dd_state_equal &= u_gold.g_dd.u_dd.valid_s7 == u_mutant.g_dd.u_dd.valid_s7;
    dd_state_equal &= u_gold.g_dd.u_dd.oqpsk_s7 == u_mutant.g_dd.u_dd.oqpsk_s7;
    dd_state_equal &= u_gold.g_dd.u_dd.odd_s7 == u_mutant.g_dd.u_dd.odd_s7;
    dd_state_equal &= u_gold.g_dd.u_dd.z_s7 == u_mutant.g_dd.u_dd.z_s7;
    dd_state_equal &= u_gold.g_dd.u_dd.cos_s7 == u_mutant.g_dd.u_dd.cos_s7;
    dd_state_equal &= u_gold.g_dd.u_dd.sin_s7 == u_mutant.g_dd.u_dd.sin_s7;
    dd_state_equal &= u_gold.g_dd.u_dd.abs_re_s7 == u_mutant.g_dd.u_dd.abs_re_s7;
    dd_state_equal &= u_gold.g_dd.u_dd.abs_im_s7 == u_mutant.g_dd.u_dd.abs_im_s7;
    dd_state_equal &= u_gold.g_dd.u_dd.tan_re_s7 == u_mutant.g_dd.u_dd.tan_re_s7;
    dd_state_equal &= u_gold.g_dd.u_dd.tan_im_s7 == u_mutant.g_dd.u_dd.tan_im_s7;
    dd_state_equal &= u_gold.g_dd.u_dd.valid_s8 == u_mutant.g_dd.u_dd.valid_s8;
    dd_state_equal &= u_gold.g_dd.u_dd.valid_s9 == u_mutant.g_dd.u_dd.valid_s9;
    dd_state_equal &= u_gold.g_dd.u_dd.valid_s10 == u_mutant.g_dd.u_dd.valid_s10;
    dd_state_equal &= u_gold.g_dd.u_dd.valid_s11 == u_mutant.g_dd.u_dd.valid_s11;
    dd_state_equal &= u_gold.g_dd.u_dd.err_re_s8 == u_mutant.g_dd.u_dd.err_re_s8;
    dd_state_equal &= u_gold.g_dd.u_dd.err_im_s8 == u_mutant.g_dd.u_dd.err_im_s8;
    dd_state_equal &= u_gold.g_dd.u_dd.cos_s8 == u_mutant.g_dd.u_dd.cos_s8;
    dd_state_equal &= u_gold.g_dd.u_dd.sin_s8 == u_mutant.g_dd.u_dd.sin_s8;
    dd_state_equal &= u_gold.g_dd.u_dd.prod_rc_s9 == u_mutant.g_dd.u_dd.prod_rc_s9;
    dd_state_equal &= u_gold.g_dd.u_dd.prod_is_s9 == u_mutant.g_dd.u_dd.prod_is_s9;
    dd_state_equal &= u_gold.g_dd.u_dd.prod_ic_s9 == u_mutant.g_dd.u_dd.prod_ic_s9;
    dd_state_equal &= u_gold.g_dd.u_dd.prod_rs_s9 == u_mutant.g_dd.u_dd.prod_rs_s9;
    dd_state_equal &= u_gold.g_dd.u_dd.sum_re_s10 == u_mutant.g_dd.u_dd.sum_re_s10;
    dd_state_equal &= u_gold.g_dd.u_dd.sum_im_s10 == u_mutant.g_dd.u_dd.sum_im_s10;
    dd_state_equal &= u_gold.g_dd.u_dd.err_s11 == u_mutant.g_dd.u_dd.err_s11;
    dd_state_equal &= u_gold.g_dd.u_dd.known_s7 == u_mutant.g_dd.u_dd.known_s7;
    dd_state_equal &= u_gold.g_dd.u_dd.known_s8 == u_mutant.g_dd.u_dd.known_s8;
    dd_state_equal &= u_gold.g_dd.u_dd.known_s9 == u_mutant.g_dd.u_dd.known_s9;
    dd_state_equal &= u_gold.g_dd.u_dd.known_s10 == u_mutant.g_dd.u_dd.known_s10;
    dd_state_equal &= u_gold.g_dd.u_dd.known_s11 == u_mutant.g_dd.u_dd.known_s11;
    dd_state_equal &= u_gold.g_dd.u_dd.err_sat == u_mutant.g_dd.u_dd.err_sat;
    dd_state_equal &= gold_eq_err_valid == mutant_eq_err_valid;
    dd_state_equal &= gold_eq_err == mutant_eq_err;
  end

  always_comb begin
    oqpsk_state_equal = 1'b1;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.hist1_q == u_mutant.g_oqpsk.u_oqpsk.hist1_q;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.hist2_q == u_mutant.g_oqpsk.u_oqpsk.hist2_q;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.hist3_q == u_mutant.g_oqpsk.u_oqpsk.hist3_q;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.hist4_re_q == u_mutant.g_oqpsk.u_oqpsk.hist4_re_q;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.position_q == u_mutant.g_oqpsk.u_oqpsk.position_q;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.swap_q == u_mutant.g_oqpsk.u_oqpsk.swap_q;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_slip.sym_index_q == u_mutant.g_oqpsk.u_slip.sym_index_q;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_slip.freq_q == u_mutant.g_oqpsk.u_slip.freq_q;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_slip.valid_s1 == u_mutant.g_oqpsk.u_slip.valid_s1;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_slip.first_s1 == u_mutant.g_oqpsk.u_slip.first_s1;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_slip.last_s1 == u_mutant.g_oqpsk.u_slip.last_s1;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_slip.upper_s1 == u_mutant.g_oqpsk.u_slip.upper_s1;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_slip.dp_s1 == u_mutant.g_oqpsk.u_slip.dp_s1;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_slip.freq_s1 == u_mutant.g_oqpsk.u_slip.freq_s1;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_slip.move_q == u_mutant.g_oqpsk.u_slip.move_q;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_slip.valid_s2 == u_mutant.g_oqpsk.u_slip.valid_s2;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_slip.first_s2 == u_mutant.g_oqpsk.u_slip.first_s2;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_slip.high_q == u_mutant.g_oqpsk.u_slip.high_q;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_slip.low_q == u_mutant.g_oqpsk.u_slip.low_q;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_slip.end_s2 == u_mutant.g_oqpsk.u_slip.end_s2;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_slip.upper_s2 == u_mutant.g_oqpsk.u_slip.upper_s2;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_slip.locked_now_q == u_mutant.g_oqpsk.u_slip.locked_now_q;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_slip.carry_q == u_mutant.g_oqpsk.u_slip.carry_q;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_slip.locked_q == u_mutant.g_oqpsk.u_slip.locked_q;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_slip.pending_q == u_mutant.g_oqpsk.u_slip.pending_q;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_slip.pulse_q == u_mutant.g_oqpsk.u_slip.pulse_q;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_slip.first_out_q == u_mutant.g_oqpsk.u_slip.first_out_q;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.swap_target_q == u_mutant.g_oqpsk.u_oqpsk.swap_target_q;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.swap_pending_q == u_mutant.g_oqpsk.u_oqpsk.swap_pending_q;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.half_pending_q == u_mutant.g_oqpsk.u_oqpsk.half_pending_q;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.quarter_pending_q == u_mutant.g_oqpsk.u_oqpsk.quarter_pending_q;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.back_pending_q == u_mutant.g_oqpsk.u_oqpsk.back_pending_q;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.window_valid_s7 == u_mutant.g_oqpsk.u_oqpsk.window_valid_s7;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.window_first_s7 == u_mutant.g_oqpsk.u_oqpsk.window_first_s7;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.window_last_s7 == u_mutant.g_oqpsk.u_oqpsk.window_last_s7;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.window_term_s7 == u_mutant.g_oqpsk.u_oqpsk.window_term_s7;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.window_valid_s8 == u_mutant.g_oqpsk.u_oqpsk.window_valid_s8;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.window_last_s8 == u_mutant.g_oqpsk.u_oqpsk.window_last_s8;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.window_sum_q == u_mutant.g_oqpsk.u_oqpsk.window_sum_q;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.level_s7 == u_mutant.g_oqpsk.u_oqpsk.level_s7;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.window_level_q == u_mutant.g_oqpsk.u_oqpsk.window_level_q;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_slip.turn_s1 == u_mutant.g_oqpsk.u_slip.turn_s1;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_slip.turn_s2 == u_mutant.g_oqpsk.u_slip.turn_s2;
    oqpsk_state_equal &= u_gold.u_loop.quarter_s20 == u_mutant.u_loop.quarter_s20;
    oqpsk_state_equal &= u_gold.u_loop.quarter_back_s20 == u_mutant.u_loop.quarter_back_s20;
    oqpsk_state_equal &= u_gold.u_loop.g_quarter.window_end_pipe_q == u_mutant.u_loop.g_quarter.window_end_pipe_q;
    oqpsk_state_equal &= u_gold.u_loop.g_quarter.window_neg_pipe_q == u_mutant.u_loop.g_quarter.window_neg_pipe_q;
    oqpsk_state_equal &= u_gold.u_loop.g_quarter.window_end_s19 == u_mutant.u_loop.g_quarter.window_end_s19;
    oqpsk_state_equal &= u_gold.u_loop.g_quarter.window_neg_s19 == u_mutant.u_loop.g_quarter.window_neg_s19;
    oqpsk_state_equal &= u_gold.u_loop.g_quarter.block_q == u_mutant.u_loop.g_quarter.block_q;
    oqpsk_state_equal &= u_gold.u_loop.g_quarter.back_q == u_mutant.u_loop.g_quarter.back_q;
    oqpsk_state_equal &= u_gold.u_loop.g_quarter.err_sum_q == u_mutant.u_loop.g_quarter.err_sum_q;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.detect_s6 == u_mutant.g_oqpsk.u_oqpsk.detect_s6;
    for (int i = 0; i < 12; i++) begin
      oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.u_detect_cordic.valid_q[i]
          == u_mutant.g_oqpsk.u_oqpsk.u_detect_cordic.valid_q[i];
      oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.u_detect_cordic.x_q[i]
          == u_mutant.g_oqpsk.u_oqpsk.u_detect_cordic.x_q[i];
      oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.u_detect_cordic.y_q[i]
          == u_mutant.g_oqpsk.u_oqpsk.u_detect_cordic.y_q[i];
      oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.u_detect_cordic.angle_q[i]
          == u_mutant.g_oqpsk.u_oqpsk.u_detect_cordic.angle_q[i];
    end
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.u_quad.re_re_q == u_mutant.g_oqpsk.u_oqpsk.u_quad.re_re_q;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.u_quad.im_im_q == u_mutant.g_oqpsk.u_oqpsk.u_quad.im_im_q;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.u_quad.re_im_q == u_mutant.g_oqpsk.u_oqpsk.u_quad.re_im_q;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.u_quad.square_re_q == u_mutant.g_oqpsk.u_oqpsk.u_quad.square_re_q;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.u_quad.square_im_q == u_mutant.g_oqpsk.u_oqpsk.u_quad.square_im_q;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.u_quad.sq_re_re_q == u_mutant.g_oqpsk.u_oqpsk.u_quad.sq_re_re_q;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.u_quad.sq_im_im_q == u_mutant.g_oqpsk.u_oqpsk.u_quad.sq_im_im_q;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.u_quad.sq_re_im_q == u_mutant.g_oqpsk.u_oqpsk.u_quad.sq_re_im_q;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.u_quad.fourth_re_q == u_mutant.g_oqpsk.u_oqpsk.u_quad.fourth_re_q;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.u_quad.fourth_im_q == u_mutant.g_oqpsk.u_oqpsk.u_quad.fourth_im_q;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.u_quad.even_re_q == u_mutant.g_oqpsk.u_oqpsk.u_quad.even_re_q;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.u_quad.even_im_q == u_mutant.g_oqpsk.u_oqpsk.u_quad.even_im_q;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.u_quad.pair_re_q == u_mutant.g_oqpsk.u_oqpsk.u_quad.pair_re_q;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.u_quad.pair_im_q == u_mutant.g_oqpsk.u_oqpsk.u_quad.pair_im_q;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.u_quad.last_re_q == u_mutant.g_oqpsk.u_oqpsk.u_quad.last_re_q;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.u_quad.last_im_q == u_mutant.g_oqpsk.u_oqpsk.u_quad.last_im_q;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.u_quad.window_re_q == u_mutant.g_oqpsk.u_oqpsk.u_quad.window_re_q;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.u_quad.window_im_q == u_mutant.g_oqpsk.u_oqpsk.u_quad.window_im_q;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.u_quad.norm_re_q == u_mutant.g_oqpsk.u_oqpsk.u_quad.norm_re_q;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.u_quad.norm_im_q == u_mutant.g_oqpsk.u_oqpsk.u_quad.norm_im_q;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.u_quad.norm_top_q == u_mutant.g_oqpsk.u_oqpsk.u_quad.norm_top_q;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.u_quad.sum_q == u_mutant.g_oqpsk.u_oqpsk.u_quad.sum_q;
    for (int i = 0; i < 12; i++) begin
      oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.u_quad.u_cordic.valid_q[i]
          == u_mutant.g_oqpsk.u_oqpsk.u_quad.u_cordic.valid_q[i];
      oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.u_quad.u_cordic.x_q[i]
          == u_mutant.g_oqpsk.u_oqpsk.u_quad.u_cordic.x_q[i];
      oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.u_quad.u_cordic.y_q[i]
          == u_mutant.g_oqpsk.u_oqpsk.u_quad.u_cordic.y_q[i];
      oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.u_quad.u_cordic.angle_q[i]
          == u_mutant.g_oqpsk.u_oqpsk.u_quad.u_cordic.angle_q[i];
    end
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.valid_s7 == u_mutant.g_oqpsk.u_oqpsk.valid_s7;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.valid_s8 == u_mutant.g_oqpsk.u_oqpsk.valid_s8;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.valid_s9 == u_mutant.g_oqpsk.u_oqpsk.valid_s9;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.diff_i_s7 == u_mutant.g_oqpsk.u_oqpsk.diff_i_s7;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.diff_q_s7 == u_mutant.g_oqpsk.u_oqpsk.diff_q_s7;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.mid_i_s7 == u_mutant.g_oqpsk.u_oqpsk.mid_i_s7;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.mid_q_s7 == u_mutant.g_oqpsk.u_oqpsk.mid_q_s7;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.metric_s7 == u_mutant.g_oqpsk.u_oqpsk.metric_s7;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.prod_i_s8 == u_mutant.g_oqpsk.u_oqpsk.prod_i_s8;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.prod_q_s8 == u_mutant.g_oqpsk.u_oqpsk.prod_q_s8;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.metric_s8 == u_mutant.g_oqpsk.u_oqpsk.metric_s8;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.fb_s9 == u_mutant.g_oqpsk.u_oqpsk.fb_s9;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.err_sat == u_mutant.g_oqpsk.u_oqpsk.err_sat;
    oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.fb_valid_q == u_mutant.g_oqpsk.u_oqpsk.fb_valid_q;
    for (int i = 0; i < 5; i++) begin
      oqpsk_state_equal &= u_gold.g_oqpsk.u_oqpsk.fb_q[i] == u_mutant.g_oqpsk.u_oqpsk.fb_q[i];
    end
  end

  // lemmas: nzc_carrier_freq is the same in both copies except freq_used
  always_comb begin
    freq_state_equal = 1'b1;
    freq_state_equal &= u_gold.u_freq.count_q == u_mutant.u_freq.count_q;
    for (int i = 0; i < 8; i++) begin
      freq_state_equal &= u_gold.u_freq.hist_q[i] == u_mutant.u_freq.hist_q[i];
    end
    freq_state_equal &= u_gold.u_freq.use_s1 == u_mutant.u_freq.use_s1;
    freq_state_equal &= u_gold.u_freq.last_s1 == u_mutant.u_freq.last_s1;
    freq_state_equal &= u_gold.u_freq.lock_s1 == u_mutant.u_freq.lock_s1;
    freq_state_equal &= u_gold.u_freq.diff_s1 == u_mutant.u_freq.diff_s1;
    freq_state_equal &= u_gold.u_freq.use_s2 == u_mutant.u_freq.use_s2;
    freq_state_equal &= u_gold.u_freq.last_s2 == u_mutant.u_freq.last_s2;
    freq_state_equal &= u_gold.u_freq.lock_s2 == u_mutant.u_freq.lock_s2;
    freq_state_equal &= u_gold.u_freq.idx_s2 == u_mutant.u_freq.idx_s2;
    freq_state_equal &= u_gold.u_freq.use_s3 == u_mutant.u_freq.use_s3;
    freq_state_equal &= u_gold.u_freq.last_s3 == u_mutant.u_freq.last_s3;
    freq_state_equal &= u_gold.u_freq.lock_s3 == u_mutant.u_freq.lock_s3;
    freq_state_equal &= u_gold.u_freq.cos_s3 == u_mutant.u_freq.cos_s3;
    freq_state_equal &= u_gold.u_freq.sin_s3 == u_mutant.u_freq.sin_s3;
    freq_state_equal &= u_gold.u_freq.sum_re_q == u_mutant.u_freq.sum_re_q;
    freq_state_equal &= u_gold.u_freq.sum_im_q == u_mutant.u_freq.sum_im_q;
    freq_state_equal &= u_gold.u_freq.last_s4 == u_mutant.u_freq.last_s4;
    freq_state_equal &= u_gold.u_freq.lock_s4 == u_mutant.u_freq.lock_s4;
    freq_state_equal &= u_gold.u_freq.held_s1 == u_mutant.u_freq.held_s1;
    freq_state_equal &= u_gold.u_freq.held_s2 == u_mutant.u_freq.held_s2;
    freq_state_equal &= u_gold.u_freq.held_s3 == u_mutant.u_freq.held_s3;
    freq_state_equal &= u_gold.u_freq.held_s4 == u_mutant.u_freq.held_s4;
    for (int i = 0; i < 12; i++) begin
      freq_state_equal &= u_gold.u_freq.u_cordic.valid_q[i] == u_mutant.u_freq.u_cordic.valid_q[i];
      freq_state_equal &= u_gold.u_freq.u_cordic.x_q[i] == u_mutant.u_freq.u_cordic.x_q[i];
      freq_state_equal &= u_gold.u_freq.u_cordic.y_q[i] == u_mutant.u_freq.u_cordic.y_q[i];
      freq_state_equal &= u_gold.u_freq.u_cordic.angle_q[i] == u_mutant.u_freq.u_cordic.angle_q[i];
    end
    freq_state_equal &= u_gold.u_freq.estimate_s5 == u_mutant.u_freq.estimate_s5;
    freq_state_equal &= u_gold.u_freq.estimate_s6 == u_mutant.u_freq.estimate_s6;
    freq_state_equal &= u_gold.u_freq.square_re_s5 == u_mutant.u_freq.square_re_s5;
    freq_state_equal &= u_gold.u_freq.square_im_s5 == u_mutant.u_freq.square_im_s5;
    freq_state_equal &= u_gold.u_freq.power_s6 == u_mutant.u_freq.power_s6;
    freq_state_equal &= u_gold.u_freq.freq_valid == u_mutant.u_freq.freq_valid;
    freq_state_equal &= u_gold.u_freq.freq_value == u_mutant.u_freq.freq_value;
  end

  always_comb begin
    assert (state_equal);
    assert (dd_state_equal);
    assert (oqpsk_state_equal);
    assert (freq_state_equal);
  end

  // lemmas: before the first load the configuration is the reset one, the block estimate is off and
  // its pipeline is empty, so freq_used is read by nothing
  always_comb begin
    if (!loaded_q) begin
      assert (u_gold.u_job.load_wait_q == '0);
      assert (!u_gold.u_loop.cfg_q.blk_en);
      assert (!u_gold.u_freq.estimate_s5 && !u_gold.u_freq.estimate_s6);
      for (int i = 0; i < 12; i++) begin
        assert (!u_gold.u_freq.u_cordic.valid_q[i]);
      end
      assert (!u_gold.u_job.job_active_q);
      assert (!u_gold.u_job.save_pending_q);
    end
  end

  // lemmas: after it freq_used is the same, and saved words 0 and 1 differ only while no save is
  // pending
  always_comb begin
    assert (!loaded_q || u_gold.u_freq.freq_used == u_mutant.u_freq.freq_used);
    assert (!u_gold.u_job.save_pending_q || u_gold.u_job.save_word0_q == u_mutant.u_job.save_word0_q);
    assert (!u_gold.u_job.save_pending_q || u_gold.u_job.save_word1_q == u_mutant.u_job.save_word1_q);
  end

endmodule

module nzc_frame
  import nzc_pkg::*;
  import nzc_ctx_word_pkg::*;
  import nzc_frame_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                carrier_frame_valid,
    input  nzc_stage_t                          carrier_frame_sample,
    input  nzc_token_t                          carrier_frame_token,
    output logic                                frame_carrier_fb_valid,
    output nzc_frame_fb_t                       frame_carrier_fb,
    output logic                                frame_ctx_req_valid,
    output nzc_ctx_req_t                        frame_ctx_req,
    input  logic                                ctx_frame_req_ready,
    input  logic                                ctx_frame_rsp_valid,
    input  nzc_ctx_rsp_t                        ctx_frame_rsp,
    output logic                                frame_dma_valid,
    output nzc_eng_out_t                        frame_dma_out,
    output logic                                frame_engine_saved_valid,
    output logic            [NZC_CARRIER_W-1:0] frame_engine_saved_carrier,
    output logic                                frame_regs_status_valid,
    output nzc_eng_status_t                     frame_regs_status,
    output logic            [    NZC_SAT_W-1:0] frame_regs_sat
);

  localparam int unsigned SAVE_WORDS = 10;
  localparam logic [1:0] STATE_SEARCH = 2'd0;

  // job registers
  nzc_frame_head_e head_q;
  logic close_step;
  logic job_token;
  logic [NZC_CARRIER_W-1:0] pend_carrier;
  nzc_mod_e pend_modulation;
  nzc_token_t job_q;
  logic job_lost_q;
  logic job_suppress_q;
  logic job_close_q;
  logic own_state_dbe_q;
  nzc_frame_cfg_t cfg_q;
  logic [1:0] bits_per_symbol;
  logic [15:0] job_flag_bits;

  // stream alignment
  logic in_sample;
  logic in_sym;
  logic sym_last_s1;
  logic sym_last_s7;
  logic sym_valid_s8;
  logic [8:0] sym_pos_s7;
  logic [8:0] sym_pos_s8;
  nzc_cplx_t sym_data_s7;
  nzc_cplx_t sym_data_s8;
  nzc_frame_sym_evt_t sym_evt_s7;
  logic sample_eq_reset;
  logic [63:0] cl_word_ts;
  logic [63:0] cl_word_info;

  // correlator and synchronizer
  logic [127:0] hist_i;
  logic [127:0] hist_q;
  logic [7:0] hist_count;
  logic corr_valid_s7;
  logic corr_full_s7;
  logic corr_search_s7;
  logic corr_check_s7;
  logic [2:0] corr_uw_rot_s7;
  logic [2:0] corr_sign_rot_s7;
  logic corr_pilot_s7;
  logic [2:0] corr_pilot_rot_s7;
  logic [1:0] sync_state;
  logic [1:0] sync_seg;
  logic [6:0] sync_pos;
  logic [12:0] sync_ch;
  logic [16:0] sync_pay;
  logic [3:0] sync_miss;
  logic sync_early;
  logic [2:0] sync_early_rot;
  logic sync_late;
  logic step_payload;
  logic step_frame_start;
  logic step_fb;
  logic [2:0] step_fb_rot;
  logic step_slip;
  logic status_slip;
  logic step_shift;
  logic step_release;
  logic step_unchecked;
  logic step_open;
  logic step_open_flywheel;
  logic step_open_back;
  logic step_open_slip;
  logic step_frame_loss;
  logic step_check;
  logic [NZC_KNOWN_GAP_W-1:0] step_gap;
  logic [NZC_KNOWN_SPAN_W-1:0] step_span;
  logic pilot_check;
  logic pilot_phase_valid;
  logic [15:0] pilot_phase;
  logic sync_load;
  logic sync_force_search;
  logic sync_force_init;
  logic hist_load_valid;
  logic [1:0] hist_load_word;
  logic hist_zero;
  logic count_clear;
  logic count_load_valid;

  // symbol path
  logic payload_s8;
  logic known_s8;
  logic frame_start_s8;
  logic [2:0] rot_r_q;
  logic rot_apply;
  logic power_valid;
  logic [23:0] power_value;
  logic radial_valid;
  logic [16:0] radial_value;
  logic llr_valid;
  nzc_out_llr_t llr_entry;
  logic llr_next;
  logic [1:0] rot_sat;
  logic [1:0] llr_sat;
  logic hard_mismatch;

  // estimators and scale
  logic [23:0] a_est_q;
  logic [31:0] p_est_q;
  logic est_valid_q;
  logic scale_start;
  logic scale_done;
  logic [15:0] scale_value;
  logic [5:0] shift_value;
  logic [15:0] snr_value;
  logic [15:0] noise_var_value;
  logic noise_var_sat;
  logic scale_ready_q;

  // records
  logic [31:0] next_seq_q;
  logic [15:0] rec_flags_q;
  logic [63:0] rec_ts_q;
  logic prev_timing_lock_q;
  logic stamp_start;
  logic stamp_event;
  logic stamp_valid;
  logic [63:0] stamp_value;
  logic rq_valid_q;
  logic rq_push;

  // tail, status and output
  logic tail_run_q;
  logic tail_load_ready;
  logic tail_estimate;
  logic tail_free;
  logic job_end_pending_q;
  logic job_end_fire;
  logic capture_fire;
  logic capture_wait;
  logic captured_q;

  // context access
  logic load_start;
  logic load_done;
  logic rsp_fire;
  logic [NZC_FRAME_WORD_W-1:0] rsp_word;
  logic block_load;
  logic [22:0] pilot_part_re;
  logic [22:0] pilot_part_im;
  logic [22:0] uw_part_re;
  logic [22:0] uw_part_im;
  logic [22:0] block_load_re;
  logic [22:0] block_load_im;
  nzc_frame_ctx_word_t rsp_data;
  logic save_hold;
  logic save_pending_q;
  nzc_frame_ctx_word_t [SAVE_WORDS-1:0] state_word;

  // read data arrives corrected, so a single-bit error needs no action here
  logic unused_rsp_sbe;
  assign unused_rsp_sbe = ctx_frame_rsp.sbe;
  assign rsp_data = nzc_frame_ctx_word_t'(ctx_frame_rsp.rdata);

  // the head folds the token's context loss into job_lost_q
  logic unused_job_ctx_lost;
  assign unused_job_ctx_lost = job_q.ctx_lost;

  assign job_token = carrier_frame_valid && carrier_frame_sample.tok;

  // stream positions and alignment to the synchronizer
  nzc_frame_align u_align (
      .clk                 (clk),
      .rst_n               (rst_n),
      .carrier_frame_valid (carrier_frame_valid),
      .carrier_frame_sample(carrier_frame_sample),
      .job_suppress_q      (job_suppress_q),
      .in_sample           (in_sample),
      .in_sym              (in_sym),
      .sym_last_s1         (sym_last_s1),
      .sym_last_s7         (sym_last_s7),
      .sym_valid_s8        (sym_valid_s8),
      .sym_pos_s7          (sym_pos_s7),
      .sym_pos_s8          (sym_pos_s8),
      .sym_data_s7         (sym_data_s7),
      .sym_data_s8         (sym_data_s8),
      .sym_evt_s7          (sym_evt_s7)
  );

  // job head, configuration and context responses
  nzc_frame_head u_head (
      .clk                (clk),
      .rst_n              (rst_n),
      .job_token          (job_token),
      .carrier_frame_token(carrier_frame_token),
      .tail_run_q         (tail_run_q),
      .tail_load_ready    (tail_load_ready),
      .load_done          (load_done),
      .rsp_fire           (rsp_fire),
      .rsp_word           (rsp_word),
      .rsp_rdata          (ctx_frame_rsp.rdata),
      .rsp_dbe            (ctx_frame_rsp.dbe),
      .scale_done         (scale_done),
      .snr_value          (snr_value),
      .head_q             (head_q),
      .close_step         (close_step),
      .load_start         (load_start),
      .save_hold          (save_hold),
      .scale_start        (scale_start),
      .scale_ready_q      (scale_ready_q),
      .pend_carrier       (pend_carrier),
      .pend_modulation    (pend_modulation),
      .job_q              (job_q),
      .cfg_q              (cfg_q),
      .own_state_dbe_q    (own_state_dbe_q),
      .job_lost_q         (job_lost_q),
      .job_close_q        (job_close_q),
      .job_suppress_q     (job_suppress_q),
      .bits_per_symbol    (bits_per_symbol),
      .job_flag_bits      (job_flag_bits),
      .sync_load          (sync_load),
      .sync_force_init    (sync_force_init),
      .sync_force_search  (sync_force_search),
      .hist_load_valid    (hist_load_valid),
      .hist_load_word     (hist_load_word),
      .hist_zero          (hist_zero),
      .count_clear        (count_clear),
      .count_load_valid   (count_load_valid),
      .block_load         (block_load),
      .block_load_re      (block_load_re),
      .block_load_im      (block_load_im)
  );

  // unique-word and pilot correlator
  nzc_frame_corr u_corr (
      .clk               (clk),
      .rst_n             (rst_n),
      .job_token         (job_token),
      .close_step        (close_step),
      .sym_valid         (in_sym),
      .sym_sample        (carrier_frame_sample.data),
      .cfg_uw            (cfg_q.uw),
      .cfg_pilot         (cfg_q.pilot),
      .cfg_uw_len        (cfg_q.uw_len),
      .cfg_pilot_len     (cfg_q.pilot_len),
      .cfg_search_thr    (cfg_q.search_thr),
      .cfg_check_thr     (cfg_q.check_thr),
      .cfg_pilot_thr     (cfg_q.pilot_thr),
      .cfg_all_rotations (job_q.modulation == NZC_MOD_8PSK),
      .hist_load_valid   (hist_load_valid),
      .hist_load_word    (hist_load_word),
      .hist_load_data    (rsp_data.state_history.signs),
      .hist_zero         (hist_zero),
      .count_clear       (count_clear),
      .count_load_valid  (count_load_valid),
      .count_load_data   (rsp_data.state_sync.hist_count),
      .sync_state        (sync_state),
      .sync_seg          (sync_seg),
      .sync_pos          (sync_pos),
      .sync_late         (sync_late),
      .step_valid        (corr_valid_s7),
      .step_sample       (sym_data_s7),
      .uw_part_load_valid(block_load),
      .uw_part_load_re   (block_load_re),
      .uw_part_load_im   (block_load_im),
      .uw_part_clear     (sync_force_init || sync_force_search),
      .uw_part_re        (uw_part_re),
      .uw_part_im        (uw_part_im),
      .pilot_phase_valid (pilot_phase_valid),
      .pilot_phase       (pilot_phase),
      .hist_i            (hist_i),
      .hist_q            (hist_q),
      .hist_count        (hist_count),
      .corr_valid_s7     (corr_valid_s7),
      .corr_full_s7      (corr_full_s7),
      .corr_search_s7    (corr_search_s7),
      .corr_check_s7     (corr_check_s7),
      .corr_uw_rot_s7    (corr_uw_rot_s7),
      .corr_sign_rot_s7  (corr_sign_rot_s7),
      .corr_pilot_s7     (corr_pilot_s7),
      .corr_pilot_rot_s7 (corr_pilot_rot_s7)
  );

  // frame synchronizer
  nzc_frame_sync #(
      .GAP_W (NZC_KNOWN_GAP_W),
      .SPAN_W(NZC_KNOWN_SPAN_W)
  ) u_sync (
      .clk                 (clk),
      .rst_n               (rst_n),
      .step_valid          (corr_valid_s7),
      .step_position       (sym_pos_s7),
      .corr_full           (corr_full_s7),
      .corr_search         (corr_search_s7),
      .corr_check          (corr_check_s7),
      .corr_uw_rot         (corr_uw_rot_s7),
      .corr_uw_sign_rot    (corr_sign_rot_s7),
      .corr_pilot          (corr_pilot_s7),
      .corr_pilot_rot      (corr_pilot_rot_s7),
      .oqpsk               (job_q.modulation == NZC_MOD_OQPSK),
      .cfg_uw_len          (cfg_q.uw_len),
      .cfg_payload_len     (cfg_q.payload_len),
      .cfg_pilot_len       (cfg_q.pilot_len),
      .cfg_pilot_spacing   (cfg_q.pilot_spacing),
      .cfg_pilot_after_last(cfg_q.pilot_after_last),
      .cfg_max_miss        (cfg_q.max_miss),
      .load_valid          (sync_load),
      .load_state          (rsp_data.state_sync.state),
      .load_seg            (rsp_data.state_sync.seg),
      .load_pos            (rsp_data.state_sync.pos),
      .load_ch             (rsp_data.state_sync.ch),
      .load_pay            (rsp_data.state_sync.pay),
      .load_miss           (rsp_data.state_sync.miss),
      .load_early          (rsp_data.state_sync.early),
      .load_early_rot      (rsp_data.state_sync.early_rot),
      .load_late           (rsp_data.state_sync.late),
      .force_search        (sync_force_search),
      .force_init          (sync_force_init),
      .sync_state          (sync_state),
      .sync_seg            (sync_seg),
      .sync_pos            (sync_pos),
      .sync_ch             (sync_ch),
      .sync_pay            (sync_pay),
      .sync_miss           (sync_miss),
      .sync_early          (sync_early),
      .sync_early_rot      (sync_early_rot),
      .sync_late           (sync_late),
      .step_payload        (step_payload),
      .step_frame_start    (step_frame_start),
      .step_fb             (step_fb),
      .step_fb_rot         (step_fb_rot),
      .step_slip           (step_slip),
      .step_shift          (step_shift),
      .step_release        (step_release),
      .step_unchecked      (step_unchecked),
      .step_open           (step_open),
      .step_open_flywheel  (step_open_flywheel),
      .step_open_back      (step_open_back),
      .step_frame_loss     (step_frame_loss),
      .step_check          (step_check),
      .step_gap            (step_gap),
      .step_span           (step_span)
  );

  // phase of every pilot block
  nzc_frame_pilot u_pilot (
      .clk            (clk),
      .rst_n          (rst_n),
      .job_token      (job_token),
      .close_step     (close_step),
      .sym_valid      (in_sym),
      .sym_sample     (carrier_frame_sample.data),
      .cfg_known      (cfg_q.pilot),
      .cfg_known_len  (cfg_q.pilot_len),
      .sync_state     (sync_state),
      .sync_seg       (sync_seg),
      .sync_pos       (sync_pos),
      .sync_late      (1'b0),
      .step_valid     (corr_valid_s7),
      .step_sample    (sym_data_s7),
      .part_load_valid(block_load),
      .part_load_re   (block_load_re),
      .part_load_im   (block_load_im),
      .part_clear     (sync_force_init || sync_force_search),
      .part_re        (pilot_part_re),
      .part_im        (pilot_part_im),
      .phase_valid    (pilot_phase_valid),
      .phase          (pilot_phase)
  );

  // feedback and the symbols in flight
  nzc_frame_feedback u_feedback (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .close_step            (close_step),
      .job_carrier           (job_q.job.carrier),
      .step_valid            (corr_valid_s7),
      .step_payload          (step_payload),
      .step_frame_start      (step_frame_start),
      .step_fb               (step_fb),
      .step_fb_rot           (step_fb_rot),
      .step_check            (step_check),
      .step_gap              (step_gap),
      .step_span             (step_span),
      .sync_state            (sync_state),
      .sync_seg              (sync_seg),
      .sync_pos              (sync_pos),
      .cfg_pilot_len         (cfg_q.pilot_len),
      .pilot_phase           (pilot_phase),
      .sym_pos_s7            (sym_pos_s7),
      .sym_pos_s8            (sym_pos_s8),
      .pilot_check           (pilot_check),
      .frame_carrier_fb_valid(frame_carrier_fb_valid),
      .frame_carrier_fb      (frame_carrier_fb),
      .payload_s8            (payload_s8),
      .known_s8              (known_s8),
      .frame_start_s8        (frame_start_s8),
      .rot_apply             (rot_apply),
      .rot_r_q               (rot_r_q)
  );

  nzc_frame_llr u_llr (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (sym_valid_s8),
      .in_sample     (sym_data_s8),
      .in_rotate     (rot_apply),
      .in_rotation   (rot_r_q),
      .in_payload    (payload_s8),
      .in_known      (known_s8),
      .in_frame_start(frame_start_s8),
      .job_modulation(job_q.modulation),
      .job_scale     (scale_value),
      .job_shift     (shift_value),
      .power_valid   (power_valid),
      .power_value   (power_value),
      .radial_valid  (radial_valid),
      .radial_value  (radial_value),
      .llr_valid     (llr_valid),
      .llr_entry     (llr_entry),
      .llr_next      (llr_next),
      .rot_sat       (rot_sat),
      .llr_sat       (llr_sat),
      .hard_mismatch (hard_mismatch)
  );

  // per-job scale, SNR and noise variance
  nzc_frame_scale u_scale (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (scale_start),
      .est_amplitude(a_est_q[23:8]),
      .est_power    (p_est_q),
      .modulation   (pend_modulation),
      .llr_frac     (cfg_q.llr_frac),
      .done         (scale_done),
      .scale        (scale_value),
      .shift        (shift_value),
      .snr          (snr_value),
      .noise_var    (noise_var_value),
      .noise_var_sat(noise_var_sat)
  );

  nzc_frame_stamp u_stamp (
      .clk              (clk),
      .rst_n            (rst_n),
      .job_start        (stamp_start),
      .job_base_ts      (job_q.job.base_ts),
      .job_sample_number(job_q.job.sample_number),
      .job_hb_count     (job_q.job.hb_count),
      .cfg_ts_offset    (cfg_q.ts_offset),
      .cfg_step         (cfg_q.step),
      .cfg_uw_len       (cfg_q.uw_len),
      .event_valid      (stamp_event),
      .event_position   (sym_pos_s7),
      .event_back       (step_open_back),
      .stamp_valid      (stamp_valid),
      .stamp_value      (stamp_value)
  );

  assign stamp_event = step_open;

  // an offset-qpsk rail swap at a unique word also reaches the first symbols of the frame it opens,
  // and so does any rotation of a word found a symbol away from its place
  assign step_open_slip = step_slip && step_fb && (step_fb_rot[1] || step_shift)
      && job_q.modulation == NZC_MOD_OQPSK;
  assign stamp_start = close_step;

  // a quarter turn found by the carrier stage reaches the status only where a frame carries it
  assign status_slip = step_slip
      || (corr_valid_s7 && sym_evt_s7.slip && sync_state != STATE_SEARCH);


  // record holding and output entries
  nzc_frame_record u_record (
      .clk               (clk),
      .rst_n             (rst_n),
      .close_step        (close_step),
      .job_close_q       (job_close_q),
      .job_fresh         (job_q.fresh),
      .job_lost_q        (job_lost_q),
      .job_disc          (job_q.job.flags.disc),
      .job_timing_lock   (job_q.timing_lock),
      .job_modulation    (job_q.modulation),
      .job_carrier       (job_q.job.carrier),
      .job_seq           (job_q.job.seq),
      .job_flag_bits     (job_flag_bits),
      .own_state_dbe_q   (own_state_dbe_q),
      .bits_per_symbol   (bits_per_symbol),
      .sync_state        (sync_state),
      .sync_seg          (sync_seg),
      .sync_pay          (sync_pay),
      .sync_force_init   (sync_force_init),
      .step_valid        (corr_valid_s7),
      .step_last         (corr_valid_s7 && sym_last_s7),
      .tail_free         (tail_free),
      .sync_pos          (sync_pos),
      .cfg_uw_len        (cfg_q.uw_len),
      .ev_eq             (sym_evt_s7.eq),
      .ev_eq_mid         (sym_evt_s7.eq_mid),
      .ev_drop           (sym_evt_s7.drop),
      .ev_drop_mid       (sym_evt_s7.drop_mid),
      .ev_acq            (sym_evt_s7.acq),
      .ev_slip           (sym_evt_s7.slip),
      .step_release      (step_release),
      .step_slip         (step_slip),
      .step_unchecked    (step_unchecked),
      .step_open         (step_open),
      .step_open_flywheel(step_open_flywheel),
      .step_open_slip    (step_open_slip),
      .rot_sat           (rot_sat),
      .stamp_valid       (stamp_valid),
      .stamp_value       (stamp_value),
      .rsp_fire          (rsp_fire),
      .rsp_word          (rsp_word),
      .rsp_rdata         (ctx_frame_rsp.rdata),
      .rsp_dbe           (ctx_frame_rsp.dbe),
      .llr_valid         (llr_valid),
      .llr_entry         (llr_entry),
      .llr_next          (llr_next),
      .scale_ready_q     (scale_ready_q),
      .job_end_pending_q (job_end_pending_q),
      .snr_value         (snr_value),
      .noise_var_value   (noise_var_value),
      .rq_push           (rq_push),
      .rq_valid_q        (rq_valid_q),
      .next_seq_q        (next_seq_q),
      .rec_flags_q       (rec_flags_q),
      .rec_ts_q          (rec_ts_q),
      .cl_word_ts        (cl_word_ts),
      .cl_word_info      (cl_word_info),
      .prev_timing_lock_q(prev_timing_lock_q),
      .job_end_fire      (job_end_fire),
      .frame_dma_valid   (frame_dma_valid),
      .frame_dma_out     (frame_dma_out)
  );

  // estimators
  nzc_frame_estimate u_estimate (
      .clk            (clk),
      .rst_n          (rst_n),
      .close_step     (close_step),
      .sync_force_init(sync_force_init),
      .cfg_est_shift  (cfg_q.est_shift),
      .load_valid     (rsp_fire && rsp_word == NZC_FRAME_STATE_ESTIMATE),
      .load_dbe       (ctx_frame_rsp.dbe),
      .load_a_est     (rsp_data.state_estimate.a_est),
      .load_p_est     (rsp_data.state_estimate.p_est),
      .load_est_valid (rsp_data.state_estimate.est_valid),
      .update         (tail_estimate),
      .radial_valid   (radial_valid),
      .radial_value   (radial_value),
      .power_valid    (power_valid),
      .power_value    (power_value),
      .a_est_q        (a_est_q),
      .p_est_q        (p_est_q),
      .est_valid_q    (est_valid_q)
  );

  // job tail, capture and status
  assign sample_eq_reset = in_sample && !job_suppress_q && (carrier_frame_sample.evt.eq_div
      || carrier_frame_sample.evt.eq_acq);

  nzc_frame_tail u_tail (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .close_step             (close_step),
      .sym_last_s1            (sym_last_s1),
      .job_carrier            (job_q.job.carrier),
      .job_fresh              (job_q.fresh),
      .job_los                (job_q.job.flags.los),
      .job_disc               (job_q.job.flags.disc),
      .job_timing_lock        (job_q.timing_lock),
      .job_close_q            (job_close_q),
      .job_lost_q             (job_lost_q),
      .job_suppress_q         (job_suppress_q),
      .own_state_dbe_q        (own_state_dbe_q),
      .prev_timing_lock_q     (prev_timing_lock_q),
      .sync_state             (sync_state),
      .cfg_lock_snr           (cfg_q.lock_snr),
      .step_slip              (status_slip),
      .step_frame_loss        (step_frame_loss),
      .sample_eq_reset        (sample_eq_reset),
      .save_pending_q         (save_pending_q),
      .job_end_fire           (job_end_fire),
      .snr_value              (snr_value),
      .tail_run_q             (tail_run_q),
      .tail_load_ready        (tail_load_ready),
      .tail_estimate          (tail_estimate),
      .tail_free              (tail_free),
      .captured_q             (captured_q),
      .capture_wait           (capture_wait),
      .capture_fire           (capture_fire),
      .job_end_pending_q      (job_end_pending_q),
      .frame_regs_status_valid(frame_regs_status_valid),
      .frame_regs_status      (frame_regs_status),
      .rot_sat                (rot_sat),
      .llr_sat                (llr_sat),
      .scale_done             (scale_done),
      .noise_var_sat          (noise_var_sat),
      .frame_regs_sat         (frame_regs_sat)
  );

  // state words for the write-back
  nzc_frame_save #(
      .SAVE_WORDS(SAVE_WORDS)
  ) u_save (
      .pilot_part_re     (pilot_part_re),
      .pilot_part_im     (pilot_part_im),
      .uw_part_re        (uw_part_re),
      .uw_part_im        (uw_part_im),
      .hist_i            (hist_i),
      .hist_q            (hist_q),
      .hist_count        (hist_count),
      .a_est_q           (a_est_q),
      .p_est_q           (p_est_q),
      .est_valid_q       (est_valid_q),
      .sync_state        (sync_state),
      .sync_seg          (sync_seg),
      .sync_pos          (sync_pos),
      .sync_ch           (sync_ch),
      .sync_pay          (sync_pay),
      .sync_miss         (sync_miss),
      .sync_early        (sync_early),
      .sync_early_rot    (sync_early_rot),
      .sync_late         (sync_late),
      .prev_timing_lock_q(prev_timing_lock_q),
      .next_seq_q        (next_seq_q),
      .rec_flags_q       (rec_flags_q),
      .rec_ts_q          (rec_ts_q),
      .cl_word_ts        (cl_word_ts),
      .cl_word_info      (cl_word_info),
      .state_word        (state_word)
  );

  // context loads and write-back
  nzc_frame_ctx #(
      .SAVE_WORDS(SAVE_WORDS)
  ) u_ctx (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .load_start                (load_start),
      .load_carrier              (pend_carrier),
      .save_hold                 (save_hold),
      .tail_run_q                (tail_run_q),
      .captured_q                (captured_q),
      .capture_fire              (capture_fire),
      .capture_wait              (capture_wait),
      .capture_carrier           (job_q.job.carrier),
      .state_word                (state_word),
      .load_done                 (load_done),
      .rsp_fire                  (rsp_fire),
      .rsp_word                  (rsp_word),
      .save_pending_q            (save_pending_q),
      .frame_ctx_req_valid       (frame_ctx_req_valid),
      .frame_ctx_req             (frame_ctx_req),
      .ctx_frame_req_ready       (ctx_frame_req_ready),
      .ctx_frame_rsp_valid       (ctx_frame_rsp_valid),
      .frame_engine_saved_valid  (frame_engine_saved_valid),
      .frame_engine_saved_carrier(frame_engine_saved_carrier)
  );

endmodule

module nzc_carrier
  import nzc_pkg::*;
  import nzc_ctx_word_pkg::*;
#(
    parameter bit NZC_HAS_EQ = 1'b1,
    parameter bit NZC_HAS_OQPSK = 1'b1
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               eq_carrier_valid,
    input  nzc_stage_t                         eq_carrier_sample,
    input  nzc_token_t                         eq_carrier_token,
    output logic                               carrier_frame_valid,
    output nzc_stage_t                         carrier_frame_sample,
    output nzc_token_t                         carrier_frame_token,
    input  logic                               frame_carrier_fb_valid,
    input  nzc_frame_fb_t                      frame_carrier_fb,
    output logic                               carrier_eq_err_valid,
    output nzc_eq_err_t                        carrier_eq_err,
    output logic                               carrier_timing_fb_valid,
    output nzc_timing_fb_t                     carrier_timing_fb,
    output logic                               carrier_ctx_req_valid,
    output nzc_ctx_req_t                       carrier_ctx_req,
    input  logic                               ctx_carrier_req_ready,
    input  logic                               ctx_carrier_rsp_valid,
    input  nzc_ctx_rsp_t                       ctx_carrier_rsp,
    output logic                               carrier_engine_saved_valid,
    output logic           [NZC_CARRIER_W-1:0] carrier_engine_saved_carrier,
    output logic           [    NZC_SAT_W-1:0] carrier_regs_sat
);

  localparam int unsigned DELAY = 6;
  localparam int unsigned CORDIC_STAGES = 12;

  // stream
  logic in_sample_en;
  logic in_token_en;
  logic in_known;
  nzc_token_t token_q;
  logic rotate_valid_s6;
  logic rotate_tok_s6;
  logic rotate_last_s6;
  logic rotate_sym_s6;
  logic rotate_known_s6;
  nzc_stage_evt_t rotate_evt_s6;
  logic rotate_dd_valid_s3;
  logic signed [15:0] rotate_dd_cos_s3;
  logic signed [15:0] rotate_dd_sin_s3;
  nzc_cplx_t rotate_z_s6;
  logic [1:0] rotate_sat_s6;
  logic rotate_sample_s6;
  nzc_cplx_t oqpsk_cordic_sample_s6;
  nzc_cplx_t oqpsk_frame_sample_s6;
  nzc_stage_t frame_sample_s6;
  logic [1:0] dd_sat;
  logic oqpsk_timing_sat;
  logic oqpsk_swap_sat;
  logic oqpsk_loop_swap_target;
  logic [NZC_CTX_WORD_W-1:0] oqpsk_job_history;
  logic [15:0] oqpsk_loop_angle;
  logic [15:0] oqpsk_freq_angle;
  logic oqpsk_loop_window_end_s8;
  logic oqpsk_loop_window_neg_s8;
  logic freq_quad;
  logic drop_frame_event_s20;
  logic [3:0] drop_job_carry;
  logic drop_job_low;
  logic [NZC_KNOWN_GAP_W-1:0] known_job_gap;
  logic [NZC_KNOWN_SPAN_W-1:0] known_job_span;
  logic known_fb_valid;
  logic known_clear;
  logic known_rotate_framed;
  logic rotate_loop_framed_s6;
  logic known_job_framed;
  logic frame_search;

  // loops
  logic cordic_loop_valid;
  logic [15:0] cordic_loop_angle;
  logic [31:0] loop_rotate_theta;
  logic signed [31:0] loop_job_nu;
  logic [15:0] loop_job_phi_prev;
  logic loop_job_prev_valid;
  logic [7:0] loop_job_score;
  logic loop_lock;
  logic loop_held;
  logic loop_job_held;
  logic [1:0] loop_job_hold_count;
  logic loop_job_turn;
  logic loop_job_turn_back;
  logic [2:0] loop_freq_gear;
  logic [2:0] loop_job_gear_next;
  logic loop_job_recover;
  logic loop_job_detect;
  logic [15:0] loop_freq_angle;
  logic [1:0] loop_freq_order;
  logic loop_drop_sym_s19;
  logic loop_drop_good_s19;
  logic loop_slip_valid_s20;
  logic signed [31:0] loop_slip_dp_s20;
  logic signed [31:0] loop_slip_di_s20;
  logic signed [31:0] loop_slip_df_s20;
  logic loop_slip_lock_s20;
  logic slip_frame_event;
  logic slip_freq_sat;
  nzc_carrier_state_history_t job_save_history;
  logic loop_oqpsk_swap;
  logic loop_oqpsk_half;
  logic loop_quarter_s20;
  logic loop_quarter_back_s20;
  logic loop_nu_sat;
  logic loop_freq_blk_en;
  logic [4:0] loop_freq_kb;
  logic [7:0] loop_freq_blk_min;
  logic [14:0] loop_dd_ref_radius;
  logic [6:0] loop_drop_thr;
  logic freq_loop_valid;
  logic signed [31:0] freq_loop_value;
  logic freq_loop_used;

  // job control
  logic job_start;
  logic job_capture;
  logic [NZC_CARRIER_W-1:0] job_carrier;
  nzc_mod_e job_modulation;
  logic job_timing_lock;
  logic job_fresh;
  logic job_los;
  nzc_mod_e job_load_modulation;
  logic job_load_timing_lock;
  logic job_load_disc;
  logic job_load_ctx_lost;
  logic job_load_init;
  logic job_load_cfg0;
  logic job_load_cfg1;
  logic job_load_state0;
  logic job_load_state1;
  logic job_load_state2;
  nzc_carrier_ctx_word_t rsp_word;
  nzc_carrier_state_phase_t job_save_phase;
  nzc_carrier_state_lock_t job_save_lock;

  assign in_sample_en = eq_carrier_valid && !eq_carrier_sample.tok;
  assign in_token_en = eq_carrier_valid && eq_carrier_sample.tok;
  assign rsp_word = nzc_carrier_ctx_word_t'(ctx_carrier_rsp.rdata);

  always_ff @(posedge clk) begin
    if (in_token_en) begin
      token_q <= eq_carrier_token;
    end
  end

  logic unused_rsp_sbe;
  assign unused_rsp_sbe = ctx_carrier_rsp.sbe;

  // stages 1 to 6: derotation
  nzc_carrier_rotate #(
      .DELAY(DELAY)
  ) u_rotate (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (eq_carrier_valid),
      .in_sample   (eq_carrier_sample),
      .in_known    (in_known),
      .in_framed   (known_rotate_framed),
      .theta       (loop_rotate_theta),
      .valid_s6    (rotate_valid_s6),
      .tok_s6      (rotate_tok_s6),
      .last_s6     (rotate_last_s6),
      .sym_s6      (rotate_sym_s6),
      .known_s6    (rotate_known_s6),
      .framed_s6   (rotate_loop_framed_s6),
      .evt_s6      (rotate_evt_s6),
      .rot_valid_s3(rotate_dd_valid_s3),
      .cos_s3      (rotate_dd_cos_s3),
      .sin_s3      (rotate_dd_sin_s3),
      .z_s6        (rotate_z_s6),
      .sat_s6      (rotate_sat_s6)
  );

  assign rotate_sample_s6 = rotate_valid_s6 && !rotate_tok_s6;

  assign frame_sample_s6 = '{
          tok: rotate_tok_s6,
          last: rotate_last_s6,
          sym: rotate_sym_s6,
          evt: '{
              eq_div: rotate_evt_s6.eq_div,
              eq_acq: rotate_evt_s6.eq_acq,
              carrier_drop: rotate_evt_s6.carrier_drop || drop_frame_event_s20,
              carrier_slip: rotate_evt_s6.carrier_slip || slip_frame_event
          },
          data: rotate_tok_s6 ? '0 : oqpsk_frame_sample_s6
      };

  // stage 7: output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carrier_frame_valid  <= 1'b0;
      carrier_frame_sample <= '0;
    end else begin
      carrier_frame_valid <= rotate_valid_s6;
      if (rotate_valid_s6) begin
        carrier_frame_sample <= frame_sample_s6;
      end
    end
  end

  assign carrier_frame_token = token_q;

  // offset-qpsk realignment and the timing error returned to nzc_timing
  if (NZC_HAS_OQPSK) begin : g_oqpsk
    nzc_carrier_oqpsk u_oqpsk (
        .clk(clk),
        .rst_n(rst_n),
        .oqpsk(job_modulation == NZC_MOD_OQPSK),
        .carrier(job_carrier),
        .sample_valid_s6(rotate_sample_s6),
        .sample_sym_s6(rotate_sym_s6),
        .z_s6(rotate_z_s6),
        .load_valid(job_load_init || job_load_state2),
        .load_word(job_load_init || ctx_carrier_rsp.dbe ? '0 : ctx_carrier_rsp.rdata),
        .swap_fb(loop_oqpsk_swap),
        .half_fb(loop_oqpsk_half),
        .quarter_s20(loop_quarter_s20),
        .quarter_back_s20(loop_quarter_back_s20),
        .lock(loop_lock),
        .ref_radius(loop_dd_ref_radius),
        .aligned_s6(oqpsk_cordic_sample_s6),
        .frame_s6(oqpsk_frame_sample_s6),
        .swap_target(oqpsk_loop_swap_target),
        .swap_sat(oqpsk_swap_sat),
        .save_word(oqpsk_job_history),
        .detect_angle(oqpsk_loop_angle),
        .quad_angle(oqpsk_freq_angle),
        .window_end_s8(oqpsk_loop_window_end_s8),
        .window_neg_s8(oqpsk_loop_window_neg_s8),
        .carrier_timing_fb_valid(carrier_timing_fb_valid),
        .carrier_timing_fb(carrier_timing_fb),
        .err_sat(oqpsk_timing_sat)
    );

    // cycle slips made by the loops
    logic slip_load_clear;
    nzc_carrier_state_history_t slip_history;
    logic [7:0] slip_carry;
    logic slip_locked;
    logic slip_pending;

    assign slip_load_clear = job_load_init || ctx_carrier_rsp.dbe;

    nzc_carrier_slip u_slip (
        .clk            (clk),
        .rst_n          (rst_n),
        .job_start      (job_start),
        .oqpsk          (job_modulation == NZC_MOD_OQPSK),
        .load_valid     (job_load_init || job_load_state2),
        .load_carry     (slip_load_clear ? '0 : rsp_word.state_history.slip_carry),
        .load_locked    (!slip_load_clear && rsp_word.state_history.slip_locked),
        .load_pending   (!slip_load_clear && rsp_word.state_history.slip_pending),
        .sym_valid      (loop_slip_valid_s20),
        .sym_dp         (loop_slip_dp_s20),
        .sym_di         (loop_slip_di_s20),
        .sym_df         (loop_slip_df_s20),
        .sym_lock       (loop_slip_lock_s20),
        .sym_turn       (loop_quarter_s20),
        .sample_valid_s6(rotate_sample_s6),
        .sample_sym_s6  (rotate_sym_s6),
        .slip_pulse     (slip_frame_event),
        .save_carry     (slip_carry),
        .save_locked    (slip_locked),
        .save_pending   (slip_pending),
        .freq_sat       (slip_freq_sat)
    );

    // the slip fields and the hold count sit in bits that the realignment leaves at zero
    assign slip_history = '{
            turn_back: loop_job_turn_back,
            turn: loop_job_turn,
            hold_count: loop_job_hold_count,
            slip_pending: slip_pending,
            slip_locked: slip_locked,
            slip_carry: slip_carry,
            default: '0
        };
    assign job_save_history = nzc_carrier_state_history_t'(oqpsk_job_history
        | NZC_CTX_WORD_W'(slip_history));
  end else begin : g_no_oqpsk
    assign oqpsk_cordic_sample_s6 = rotate_z_s6;
    assign oqpsk_frame_sample_s6 = rotate_z_s6;
    assign oqpsk_loop_swap_target = 1'b0;
    assign oqpsk_swap_sat = 1'b0;
    assign oqpsk_job_history = '0;
    // a swap, a quarter turn and the third state word only exist with the offset-qpsk path
    logic [7:0] unused_swap_fb;
    assign unused_swap_fb = {
      loop_oqpsk_swap,
      loop_oqpsk_half,
      loop_quarter_s20,
      loop_quarter_back_s20,
      loop_job_hold_count,
      loop_job_turn,
      loop_job_turn_back
    };
    assign oqpsk_loop_angle = '0;
    assign oqpsk_freq_angle = '0;
    assign oqpsk_loop_window_end_s8 = 1'b0;
    assign oqpsk_loop_window_neg_s8 = 1'b0;
    assign carrier_timing_fb_valid = 1'b0;
    assign carrier_timing_fb = '0;
    assign oqpsk_timing_sat = 1'b0;
    assign job_save_history = '0;
    assign slip_frame_event = 1'b0;
    assign slip_freq_sat = 1'b0;
    // the slip detector only serves offset qpsk
    logic unused_slip;
    assign unused_slip = ^{loop_slip_valid_s20, loop_slip_dp_s20, loop_slip_di_s20, loop_slip_df_s20,
                           loop_slip_lock_s20, oqpsk_job_history};
  end

  // decision-directed error to the equalizer, twelve cycles after the sample
  if (NZC_HAS_EQ) begin : g_dd
    nzc_carrier_dd u_dd (
        .clk                 (clk),
        .rst_n               (rst_n),
        .rot_valid_s3        (rotate_dd_valid_s3),
        .cos_s3              (rotate_dd_cos_s3),
        .sin_s3              (rotate_dd_sin_s3),
        .sample_valid_s6     (rotate_sample_s6),
        .sample_sym_s6       (rotate_sym_s6),
        .sample_known_s6     (rotate_known_s6),
        .z_s6                (rotate_z_s6),
        .modulation          (job_modulation),
        .cfg_ref             (loop_dd_ref_radius),
        .lock                (loop_lock),
        .carrier             (job_carrier),
        .carrier_eq_err_valid(carrier_eq_err_valid),
        .carrier_eq_err      (carrier_eq_err),
        .err_sat             (dd_sat)
    );
  end else begin : g_no_dd
    assign carrier_eq_err_valid = 1'b0;
    assign carrier_eq_err = '0;
    assign dd_sat = '0;
    // the reference radius only serves the equalizer error
    logic [14:0] unused_ref;
    logic [ 1:0] unused_rot;
    assign unused_ref = loop_dd_ref_radius;
    assign unused_rot = {rotate_dd_valid_s3, ^{rotate_dd_cos_s3, rotate_dd_sin_s3}};
  end

  // symbol angle, stages 7 to 18
  nzc_carrier_cordic u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rotate_sample_s6 && rotate_sym_s6),
      .in_sample(oqpsk_cordic_sample_s6),
      .out_valid(cordic_loop_valid),
      .out_angle(cordic_loop_angle)
  );

  // stages 19 to 21: detectors, loop filter and accumulators
  nzc_carrier_loop #(
      .CORDIC_STAGES(CORDIC_STAGES),
      .NZC_HAS_OQPSK(NZC_HAS_OQPSK)
  ) u_loop (
      .clk             (clk),
      .rst_n           (rst_n),
      .modulation      (job_modulation),
      .carrier         (job_carrier),
      .timing_lock     (job_timing_lock),
      .los             (job_los),
      .load_modulation (job_load_modulation),
      .load_timing_lock(job_load_timing_lock),
      .load_init       (job_load_init),
      .load_cfg0       (job_load_cfg0),
      .load_cfg1       (job_load_cfg1),
      .load_state0     (job_load_state0),
      .load_state1     (job_load_state1),
      .load_state2     (job_load_state2),
      .load_lost       (ctx_carrier_rsp.dbe),
      .load_search     (frame_search),
      .load_word       (rsp_word),
      .capture         (job_capture),
      .framed          (known_job_framed),
      .sample_valid    (in_sample_en),
      .sample_eq_event (eq_carrier_sample.evt.eq_div || eq_carrier_sample.evt.eq_acq),
      .known_s6        (rotate_known_s6),
      .framed_s6       (rotate_loop_framed_s6),
      .sym_valid       (cordic_loop_valid),
      .sym_angle       (cordic_loop_angle),
      .detect_angle    (oqpsk_loop_angle),
      .window_end_s8   (oqpsk_loop_window_end_s8),
      .window_neg_s8   (oqpsk_loop_window_neg_s8),
      .fb_valid        (frame_carrier_fb_valid),
      .fb              (frame_carrier_fb),
      .swap_target     (oqpsk_loop_swap_target),
      .freq_valid      (freq_loop_valid),
      .freq_value      (freq_loop_value),
      .freq_used       (freq_loop_used),
      .theta           (loop_rotate_theta),
      .nu_save         (loop_job_nu),
      .phi_prev        (loop_job_phi_prev),
      .prev_valid      (loop_job_prev_valid),
      .score           (loop_job_score),
      .lock            (loop_lock),
      .held            (loop_held),
      .held_save       (loop_job_held),
      .hold_count_save (loop_job_hold_count),
      .turn_save       (loop_job_turn),
      .turn_back_save  (loop_job_turn_back),
      .gear            (loop_freq_gear),
      .gear_next       (loop_job_gear_next),
      .recover_next    (loop_job_recover),
      .fd_detect       (loop_job_detect),
      .loop_angle      (loop_freq_angle),
      .loop_order      (loop_freq_order),
      .sym_s19         (loop_drop_sym_s19),
      .sym_good_s19    (loop_drop_good_s19),
      .slip_valid_s20  (loop_slip_valid_s20),
      .slip_dp_s20     (loop_slip_dp_s20),
      .slip_di_s20     (loop_slip_di_s20),
      .slip_df_s20     (loop_slip_df_s20),
      .slip_lock_s20   (loop_slip_lock_s20),
      .swap_fb         (loop_oqpsk_swap),
      .half_fb         (loop_oqpsk_half),
      .quarter_s20     (loop_quarter_s20),
      .quarter_back_s20(loop_quarter_back_s20),
      .nu_sat          (loop_nu_sat),
      .cfg_blk_en      (loop_freq_blk_en),
      .cfg_kb          (loop_freq_kb),
      .cfg_blk_min     (loop_freq_blk_min),
      .cfg_ref_radius  (loop_dd_ref_radius),
      .cfg_drop_thr    (loop_drop_thr)
  );

  // block frequency estimate, lands 37 positions after the block's last symbol. offset qpsk takes the
  // fourth-power angle of the sample windows
  assign freq_quad = NZC_HAS_OQPSK && job_modulation == NZC_MOD_OQPSK;

  nzc_carrier_freq u_freq (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (job_start),
      .sym_valid  (cordic_loop_valid),
      .sym_angle  (freq_quad ? oqpsk_freq_angle : loop_freq_angle),
      .quad       (freq_quad),
      .lock       (loop_lock),
      .held       (loop_held),
      .timing_lock(job_timing_lock),
      .mod_order  (freq_quad ? 2'd2 : loop_freq_order),
      .gear       (loop_freq_gear),
      .cfg_blk_en (loop_freq_blk_en && !job_fresh),
      .cfg_kb     (loop_freq_kb),
      .cfg_min    (loop_freq_blk_min),
      .freq_valid (freq_loop_valid),
      .freq_value (freq_loop_value),
      .freq_used  (freq_loop_used)
  );

  // short-window lock metric, the drop marks the output fourteen positions after the window
  nzc_carrier_drop u_drop (
      .clk         (clk),
      .rst_n       (rst_n),
      .job_start   (job_start),
      .load_init   (job_load_init),
      .load_state  (job_load_state1),
      .load_lost   (ctx_carrier_rsp.dbe),
      .load_carry  (rsp_word.state_lock.drop_count),
      .load_low    (rsp_word.state_lock.low),
      .sym_valid   (loop_drop_sym_s19),
      .sym_good    (loop_drop_good_s19),
      .cfg_drop_thr(loop_drop_thr),
      .drop_pulse  (drop_frame_event_s20),
      .save_carry  (drop_job_carry),
      .save_low    (drop_job_low)
  );

  // unique-word and pilot spans announced by nzc_frame
  assign known_fb_valid = frame_carrier_fb_valid && frame_carrier_fb.carrier == job_carrier
      && !job_capture;
  assign known_clear = ctx_carrier_rsp.dbe || job_load_disc;
  assign frame_search = job_load_disc || job_load_ctx_lost;

  nzc_carrier_known u_known (
      .clk(clk),
      .rst_n(rst_n),
      .job_start(job_start),
      .load_init(job_load_init),
      .load_state(job_load_state1),
      .load_clear(known_clear),
      .load_gap(rsp_word.state_lock.known_gap),
      .load_span(rsp_word.state_lock.known_span),
      .load_framed(!known_clear && !job_load_ctx_lost && rsp_word.state_lock.framed),
      .fb_valid(known_fb_valid),
      .fb_gap(frame_carrier_fb.gap),
      .fb_span(frame_carrier_fb.span),
      .sample_valid(in_sample_en),
      .sample_sym(eq_carrier_sample.sym),
      .sample_known(in_known),
      .sample_framed(known_rotate_framed),
      .save_gap(known_job_gap),
      .save_span(known_job_span),
      .save_framed(known_job_framed)
  );

  // job control and context traffic
  assign job_save_phase = '{nu: loop_job_nu, theta: loop_rotate_theta};
  assign job_save_lock = '{
          known_span: known_job_span,
          known_gap: known_job_gap,
          detect: loop_job_detect,
          timing: job_timing_lock,
          low: drop_job_low,
          gear: loop_job_gear_next,
          lock: loop_lock,
          score: loop_job_score,
          held: loop_job_held,
          framed: known_job_framed,
          recover: loop_job_recover,
          drop_count: drop_job_carry,
          prev_valid: loop_job_prev_valid,
          phi_prev: loop_job_phi_prev,
          default: '0
      };

  nzc_carrier_job #(
      .NZC_HAS_OQPSK(NZC_HAS_OQPSK)
  ) u_job (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .token_valid                 (in_token_en),
      .token                       (eq_carrier_token),
      .last_valid                  (in_sample_en && eq_carrier_sample.last),
      .carrier_ctx_req_valid       (carrier_ctx_req_valid),
      .carrier_ctx_req             (carrier_ctx_req),
      .ctx_carrier_req_ready       (ctx_carrier_req_ready),
      .ctx_carrier_rsp_valid       (ctx_carrier_rsp_valid),
      .carrier_engine_saved_valid  (carrier_engine_saved_valid),
      .carrier_engine_saved_carrier(carrier_engine_saved_carrier),
      .job_start                   (job_start),
      .job_capture                 (job_capture),
      .job_carrier                 (job_carrier),
      .job_modulation              (job_modulation),
      .job_timing_lock             (job_timing_lock),
      .job_fresh                   (job_fresh),
      .job_los                     (job_los),
      .load_modulation             (job_load_modulation),
      .load_timing_lock            (job_load_timing_lock),
      .load_disc                   (job_load_disc),
      .load_ctx_lost               (job_load_ctx_lost),
      .load_init                   (job_load_init),
      .load_cfg0                   (job_load_cfg0),
      .load_cfg1                   (job_load_cfg1),
      .load_state0                 (job_load_state0),
      .load_state1                 (job_load_state1),
      .load_state2                 (job_load_state2),
      .save_phase                  (job_save_phase),
      .save_lock                   (job_save_lock),
      .save_history                (job_save_history)
  );

  // saturation count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carrier_regs_sat <= '0;
    end else begin
      carrier_regs_sat <= NZC_SAT_W'(rotate_sat_s6[0]) + NZC_SAT_W'(rotate_sat_s6[1])
          + NZC_SAT_W'(loop_nu_sat) + NZC_SAT_W'(dd_sat[0]) + NZC_SAT_W'(dd_sat[1])
          + NZC_SAT_W'(oqpsk_timing_sat) + NZC_SAT_W'(oqpsk_swap_sat) + NZC_SAT_W'(slip_freq_sat);
    end
  end

endmodule

module nzc_carrier_loop
  import nzc_pkg::*;
  import nzc_ctx_word_pkg::*;
#(
    parameter int unsigned CORDIC_STAGES = 12,
    parameter bit NZC_HAS_OQPSK = 1'b1
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  nzc_mod_e                                  modulation,
    input  logic                  [NZC_CARRIER_W-1:0] carrier,
    input  logic                                      timing_lock,
    input  logic                                      los,
    input  nzc_mod_e                                  load_modulation,
    input  logic                                      load_timing_lock,
    input  logic                                      load_init,
    input  logic                                      load_cfg0,
    input  logic                                      load_cfg1,
    input  logic                                      load_state0,
    input  logic                                      load_state1,
    input  logic                                      load_state2,
    input  logic                                      load_lost,
    input  logic                                      load_search,
    input  nzc_carrier_ctx_word_t                     load_word,
    input  logic                                      capture,
    input  logic                                      framed,
    input  logic                                      sample_valid,
    input  logic                                      sample_eq_event,
    input  logic                                      known_s6,
    input  logic                                      framed_s6,
    input  logic                                      sym_valid,
    input  logic                  [             15:0] sym_angle,
    input  logic                  [             15:0] detect_angle,
    input  logic                                      window_end_s8,
    input  logic                                      window_neg_s8,
    input  logic                                      fb_valid,
    input  nzc_frame_fb_t                             fb,
    input  logic                                      swap_target,
    input  logic                                      freq_valid,
    input  logic signed           [             31:0] freq_value,
    input  logic                                      freq_used,
    output logic                  [             31:0] theta,
    output logic signed           [             31:0] nu_save,
    output logic                  [             15:0] phi_prev,
    output logic                                      prev_valid,
    output logic                  [              7:0] score,
    output logic                                      lock,
    output logic                                      held,
    output logic                                      held_save,
    output logic                  [              1:0] hold_count_save,
    output logic                                      turn_save,
    output logic                                      turn_back_save,
    output logic                  [              2:0] gear,
    output logic                  [              2:0] gear_next,
    output logic                                      recover_next,
    output logic                                      fd_detect,
    output logic                  [             15:0] loop_angle,
    output logic                  [              1:0] loop_order,
    output logic                                      sym_s19,
    output logic                                      sym_good_s19,
    output logic                                      slip_valid_s20,
    output logic signed           [             31:0] slip_dp_s20,
    output logic signed           [             31:0] slip_di_s20,
    output logic signed           [             31:0] slip_df_s20,
    output logic                                      slip_lock_s20,
    output logic                                      swap_fb,
    output logic                                      half_fb,
    output logic                                      quarter_s20,
    output logic                                      quarter_back_s20,
    output logic                                      nu_sat,
    output logic                                      cfg_blk_en,
    output logic                  [              4:0] cfg_kb,
    output logic                  [              7:0] cfg_blk_min,
    output logic                  [             14:0] cfg_ref_radius,
    output logic                  [              6:0] cfg_drop_thr
);

  localparam logic [2:0] GEAR_SETTLED = 3'd4;
  localparam logic [2:0] GEAR_LAST = 3'd7;
  localparam int unsigned HOLD_COUNT_W = 2;
  localparam logic [HOLD_COUNT_W-1:0] HOLD_LAST = HOLD_COUNT_W'(1);
  localparam logic signed [31:0] QUARTER_TURN = 32'sh4000_0000;
  localparam int unsigned TURN_ERR_W = 20;
  localparam logic [7:0] TURN_SCORE = 8'd255;

  typedef struct packed {
    logic [4:0] kp;
    logic [4:0] ki;
    logic [4:0] kf;
    logic pll_en;
    logic fll_en;
    logic blk_en;
    logic pilot_en;
    logic [4:0] kpil;
    logic [4:0] kb;
    logic [7:0] lock_on;
    logic [7:0] lock_off;
    logic [31:0] nu_init;
    logic [14:0] ref_radius;
    logic [6:0] drop_thr;
    logic [7:0] blk_min;
  } carrier_cfg_t;

  logic [1:0] mod_order;
  logic [15:0] mod_offset;
  logic loop_oqpsk;
  logic [15:0] loop_offset;
  logic load_fd_detect;
  logic [15:0] fd_angle;
  logic [1:0] fd_order;
  logic [15:0] rho;
  logic [15:0] err_wrap;
  logic signed [15:0] err_now;
  logic [15:0] sym_rho;
  logic [15:0] sym_wrap;
  logic signed [15:0] sym_err;
  logic signed [15:0] diff_scaled;
  logic signed [15:0] freq_now;
  logic signed [15:0] good_limit;
  logic [CORDIC_STAGES-1:0] known_pipe_q;
  logic [CORDIC_STAGES-1:0] framed_pipe_q;
  logic known_s19;
  logic framed_s19;
  logic decide_s19;
  logic signed [15:0] err_s19;
  logic signed [15:0] freq_s19;
  logic good_s19;
  logic sym_s20;
  logic lock_s20;
  logic signed [31:0] dp_s20;
  logic signed [31:0] di_s20;
  logic signed [31:0] df_s20;
  logic signed [31:0] phase_inc_s20;
  logic signed [31:0] corr_inc_s21;
  logic signed [32:0] nu_inc_s21;
  logic signed [33:0] nu_sum;
  logic signed [31:0] nu_next;
  logic fb_valid_s1;
  logic [2:0] fb_rotation_s1;
  logic fb_pilot;
  logic [2:0] fb_rotation;
  logic [2:0] fb_turn;
  logic fb_here;
  logic fb_turned;
  logic turn_block;
  logic turn_back;
  logic [15:0] pilot_half;
  logic [15:0] pilot_wrap;
  logic signed [15:0] pilot_residual;
  logic signed [31:0] pilot_term_s1;
  logic [31:0] fb_inc_s1;
  logic [31:0] theta_main_q;
  logic [31:0] theta_corr_q;
  logic signed [31:0] nu_q;
  logic [15:0] phi_prev_q;
  logic prev_valid_q;
  logic [7:0] score_q;
  logic lock_q;
  logic held_q;
  logic [HOLD_COUNT_W-1:0] hold_count_q;
  logic [HOLD_COUNT_W-1:0] hold_count_next;
  logic hold_unlocked;
  logic hold_end;
  logic [8:0] score_up;
  logic [8:0] score_down;
  logic [7:0] score_next;
  carrier_cfg_t cfg_q;
  carrier_cfg_t cfg_from_rsp;
  logic [2:0] gear_q;
  logic recover_q;
  logic eq_event_q;
  logic block_hold;
  logic freq_apply;
  logic gear_settled;
  logic gear_restart;

  // stage 19: phase and frequency detectors
  always_comb begin
    case (modulation)
      NZC_MOD_BPSK: begin
        mod_order  = 2'd1;
        mod_offset = 16'd0;
      end
      NZC_MOD_8PSK: begin
        mod_order  = 2'd3;
        mod_offset = 16'd0;
      end
      default: begin
        mod_order  = 2'd2;
        mod_offset = 16'd8192;
      end
    endcase
  end

  // offset qpsk: the phase error takes the detector vector under the binary rule, the lock detector
  // keeps the realigned symbol
  assign loop_oqpsk = modulation == NZC_MOD_OQPSK;
  assign loop_angle = loop_oqpsk ? detect_angle : sym_angle;
  assign loop_order = loop_oqpsk ? 2'd1 : mod_order;
  assign loop_offset = loop_oqpsk ? 16'd0 : mod_offset;

  assign rho = loop_angle - loop_offset;
  assign err_wrap = rho + (16'd1 << (5'd15 - 5'(loop_order)));
  assign err_now = $signed(
      (err_wrap & ((16'd1 << (5'd16 - 5'(loop_order))) - 16'd1)) - (16'd1 << (5'd15 - 5'(loop_order)))
  );
  // the frequency detector keeps the realigned symbol until timing is locked, because the detector
  // vector assumes each rail at its centre
  assign fd_detect = loop_oqpsk && timing_lock;
  assign load_fd_detect = load_modulation == NZC_MOD_OQPSK && load_timing_lock;
  assign fd_angle = fd_detect ? detect_angle : sym_angle;
  assign fd_order = fd_detect ? 2'd1 : mod_order;
  assign diff_scaled = $signed((fd_angle - phi_prev_q) << fd_order);
  assign freq_now = prev_valid_q ? (diff_scaled >>> fd_order) : 16'sd0;

  assign sym_rho = sym_angle - mod_offset;
  assign sym_wrap = sym_rho + (16'd1 << (5'd15 - 5'(mod_order)));
  assign sym_err = $signed(
      (sym_wrap & ((16'd1 << (5'd16 - 5'(mod_order))) - 16'd1)) - (16'd1 << (5'd15 - 5'(mod_order)))
  );
  assign good_limit = $signed(16'd1 << (5'd14 - 5'(mod_order)));

  // known symbols and frame position beside the angle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known_pipe_q  <= '0;
      framed_pipe_q <= '0;
    end else begin
      known_pipe_q  <= {known_pipe_q[CORDIC_STAGES-2:0], known_s6};
      framed_pipe_q <= {framed_pipe_q[CORDIC_STAGES-2:0], framed_s6};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_s19 <= 1'b0;
    end else begin
      sym_s19 <= sym_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sym_valid) begin
      known_s19 <= known_pipe_q[CORDIC_STAGES-1];
      framed_s19 <= framed_pipe_q[CORDIC_STAGES-1];
      err_s19 <= err_now;
      freq_s19 <= freq_now;
      good_s19 <= (sym_err < 0 ? -sym_err : sym_err) < good_limit;
    end
  end

  assign sym_good_s19 = good_s19 || known_s19;

  // stage 20: loop filter terms
  // offset qpsk keeps its loops on a known symbol, which the detector vector takes by its I rail
  assign decide_s19   = !known_s19 || loop_oqpsk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_s20 <= 1'b0;
    end else begin
      sym_s20 <= sym_s19;
    end
  end

  always_ff @(posedge clk) begin
    if (sym_s19) begin
      lock_s20 <= lock_q;
      dp_s20 <= cfg_q.pll_en && decide_s19 ? (32'(err_s19) <<< 16) >>> cfg_q.kp : 32'sd0;
      di_s20 <= cfg_q.pll_en && decide_s19 ? (32'(err_s19) <<< 16) >>> cfg_q.ki : 32'sd0;
      df_s20 <= (cfg_q.fll_en && !lock_q && !held_q) ? (32'(freq_s19) <<< 16) >>> cfg_q.kf : 32'sd0;
    end
  end

  // stage 21: increments, then the accumulators
  // pilot residual, wrapped to half the symmetry angle around the rotation found
  assign fb_here = fb_valid && fb.carrier == carrier && !capture;
  assign fb_pilot = fb.pilot && cfg_q.pilot_en;
  assign fb_rotation = fb.rotate ? fb.rotation : 3'd0;

  // offset qpsk: a quarter turn toggles the rail swap, and theta takes the half turn left over. after a
  // quarter turn of this stage only the half turn can be left, and the swap stays
  assign fb_turned = modulation == NZC_MOD_OQPSK && turn_block;
  assign swap_fb = fb_here && fb.rotate && fb.rotation[1] && !fb_turned;
  assign fb_turn = modulation == NZC_MOD_OQPSK && fb_rotation[1] ?
      {fb_rotation[2] ^ (fb_turned ? turn_back : swap_target), 2'b00} : fb_rotation;
  assign half_fb = fb_here && fb.rotate && fb_turn[2];
  assign pilot_half = 16'd1 << (5'd15 - 5'(mod_order));
  assign pilot_wrap = fb.phase - {fb_rotation, 13'd0} + pilot_half;
  assign pilot_residual = $signed((pilot_wrap & ((pilot_half << 1) - 16'd1)) - pilot_half);

  // the known span is counted in nzc_carrier_known
  logic [NZC_KNOWN_GAP_W+NZC_KNOWN_SPAN_W-1:0] unused_fb_span;
  assign unused_fb_span = {fb.gap, fb.span};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fb_valid_s1 <= 1'b0;
      fb_rotation_s1 <= '0;
      pilot_term_s1 <= '0;
    end else begin
      fb_valid_s1 <= fb_here && (fb.rotate || fb_pilot);
      fb_rotation_s1 <= fb_turn;
      pilot_term_s1 <= fb_pilot ? (32'(pilot_residual) <<< 16) >>> cfg_q.kpil : 32'sd0;
    end
  end

  // the feedback goes straight into the phase, one cycle ahead of the symbol terms, because its pulse
  // leaves nzc_frame behind the output register of this stage
  assign fb_inc_s1 = fb_valid_s1 ? {fb_rotation_s1, 29'd0} + pilot_term_s1 : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_inc_s21 <= '0;
      nu_inc_s21   <= '0;
    end else begin
      corr_inc_s21 <= sym_s20 ? phase_inc_s20 : '0;
      // symbol terms land at odd positions and the block estimate at an even one
      nu_inc_s21   <= sym_s20 ? 33'(di_s20) + 33'(df_s20) : (freq_apply ? 33'(freq_value) : 33'sd0);
    end
  end

  assign nu_sum = 34'(nu_q) + 34'(nu_inc_s21);
  assign nu_sat = nu_sum > 34'sh7fff_ffff || nu_sum < -34'sh8000_0000;
  assign nu_next = nu_sat ? (nu_sum < 0 ? 32'sh8000_0000 : 32'sh7fff_ffff) : nu_sum[31:0];

  // lock detector
  assign score_up = 9'(score_q) + 9'd1;
  assign score_down = 9'(score_q) - 9'd2;
  assign score_next = good_s19 ? (score_up[8] ? 8'd255 : score_up[7:0])
                               : (score_down[8] ? 8'd0 : score_down[7:0]);

  // configuration
  assign cfg_from_rsp = '{
          kp: load_word.cfg_loop.kp,
          ki: load_word.cfg_loop.ki,
          kf: load_word.cfg_loop.kf,
          pll_en: load_word.cfg_loop.pll_en,
          fll_en: load_word.cfg_loop.fll_en,
          blk_en: load_word.cfg_loop.blk_en,
          pilot_en: load_word.cfg_loop.pilot_en,
          kpil: load_word.cfg_loop.kpil,
          kb: load_word.cfg_loop.kb,
          lock_on: load_word.cfg_loop.lock_on,
          lock_off: load_word.cfg_loop.lock_off,
          nu_init: cfg_q.nu_init,
          ref_radius: cfg_q.ref_radius,
          drop_thr: cfg_q.drop_thr,
          blk_min: cfg_q.blk_min
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= '0;
    end else begin
      if (load_cfg0) begin
        cfg_q <= cfg_from_rsp;
      end
      if (load_cfg1) begin
        cfg_q.nu_init <= load_word.cfg_init.nu_init;
        cfg_q.ref_radius <= load_word.cfg_init.ref_radius;
        cfg_q.drop_thr <= load_word.cfg_init.drop_thr;
        cfg_q.blk_min <= load_word.cfg_init.blk_min;
      end
    end
  end

  // loop state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      theta_main_q <= '0;
      theta_corr_q <= '0;
      nu_q <= '0;
      phi_prev_q <= '0;
      prev_valid_q <= 1'b0;
      score_q <= '0;
      lock_q <= 1'b0;
      held_q <= 1'b0;
      gear_q <= '0;
      recover_q <= 1'b0;
    end else if (load_init) begin
      theta_main_q <= '0;
      theta_corr_q <= '0;
      nu_q <= load_word.cfg_init.nu_init;
      phi_prev_q <= '0;
      prev_valid_q <= 1'b0;
      score_q <= '0;
      lock_q <= 1'b0;
      held_q <= 1'b0;
      gear_q <= '0;
      recover_q <= 1'b0;
    end else if (load_state0) begin
      theta_main_q <= load_lost ? '0 : load_word.state_phase.theta;
      theta_corr_q <= '0;
      nu_q <= load_lost ? cfg_q.nu_init : load_word.state_phase.nu;
    end else if (load_state1) begin
      phi_prev_q <= load_lost ? '0 : load_word.state_lock.phi_prev;
      // an angle of the other offset-qpsk frequency detector is no previous angle
      prev_valid_q <= load_lost ? 1'b0
          : load_word.state_lock.prev_valid && load_word.state_lock.detect == load_fd_detect;
      score_q <= load_lost ? '0 : load_word.state_lock.score;
      lock_q <= load_lost ? 1'b0 : load_word.state_lock.lock;
      // nzc_frame searches again after a discontinuity or a lost context
      held_q <= !load_lost && !load_search && load_word.state_lock.held;
      recover_q <= !load_lost && load_word.state_lock.recover;
      // the block estimate starts again from gear 0 where timing lock was lost, except on offset qpsk,
      // whose fourth-power estimate does not depend on the timing
      if (load_lost || (load_word.state_lock.timing && !load_timing_lock
          && !(NZC_HAS_OQPSK && load_modulation == NZC_MOD_OQPSK))) begin
        gear_q <= '0;
      end else begin
        gear_q <= load_word.state_lock.gear;
      end
    end else begin
      if (sample_valid) begin
        theta_main_q <= theta_main_q + nu_q;
      end
      theta_corr_q <= theta_corr_q + corr_inc_s21 + fb_inc_s1;
      nu_q <= nu_next;
      if (sym_valid) begin
        phi_prev_q   <= fd_angle;
        prev_valid_q <= 1'b1;
      end
      // frequency hold of offset qpsk, from the lock and hold before this symbol
      if (capture) begin
        held_q <= held_save;
      end else if (sym_s19) begin
        held_q <= loop_oqpsk && framed_s19 && (held_q || lock_q);
      end
      if (sym_s19 && decide_s19) begin
        score_q <= score_next;
        if (!lock_q && score_next >= cfg_q.lock_on) begin
          lock_q <= 1'b1;
        end else if (lock_q && score_next < cfg_q.lock_off) begin
          lock_q <= 1'b0;
        end
      end
    end
  end

  // hold count at the capture, kept through a job with loss of signal
  assign hold_unlocked = held_q && !lock_q;
  assign hold_end = !los && hold_unlocked && hold_count_q == HOLD_LAST;
  assign held_save = held_q && !hold_end;

  always_comb begin
    if (los) begin
      hold_count_next = hold_count_q;
    end else if (hold_unlocked && !hold_end) begin
      hold_count_next = hold_count_q + 1'b1;
    end else begin
      hold_count_next = '0;
    end
  end

  // the count is saved in state word 2, so only the offset-qpsk path keeps it
  if (NZC_HAS_OQPSK) begin : g_hold_count
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_count_q <= '0;
      end else if (load_init || load_state1) begin
        hold_count_q <= '0;
      end else if (load_state2) begin
        hold_count_q <= held_q && !load_lost ? load_word.state_history.hold_count : '0;
      end else if (capture) begin
        hold_count_q <= hold_count_next;
      end
    end
  end else begin : g_no_hold_count
    assign hold_count_q = '0;
    logic unused_hold_load;
    assign unused_hold_load = load_state2;
  end

  assign hold_count_save = loop_oqpsk ? hold_count_next : '0;

  // offset qpsk: a quarter turn at the end of a window whose rails sat at each other's instants, from
  // the lock and hold before this symbol
  if (NZC_HAS_OQPSK) begin : g_quarter
    localparam int unsigned WINDOW_DELAY = CORDIC_STAGES - 2;

    logic [WINDOW_DELAY-1:0] window_end_pipe_q;
    logic [WINDOW_DELAY-1:0] window_neg_pipe_q;
    logic window_end_s19;
    logic window_neg_s19;
    logic quarter_now;
    logic block_q;
    logic block_now;
    logic back_q;
    logic signed [TURN_ERR_W-1:0] err_sum_q;
    logic signed [TURN_ERR_W-1:0] err_sum_next;

    // window end and sign beside the angle, from stage 8
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        window_end_pipe_q <= '0;
        window_neg_pipe_q <= '0;
        window_end_s19 <= 1'b0;
        window_neg_s19 <= 1'b0;
      end else begin
        window_end_pipe_q <= {window_end_pipe_q[WINDOW_DELAY-2:0], window_end_s8};
        window_neg_pipe_q <= {window_neg_pipe_q[WINDOW_DELAY-2:0], window_neg_s8};
        if (sym_valid) begin
          window_end_s19 <= window_end_pipe_q[WINDOW_DELAY-1];
          window_neg_s19 <= window_neg_pipe_q[WINDOW_DELAY-1];
        end
      end
    end

    // a turn blocks the next one until the score has been back at its top
    assign block_now = block_q && !(sym_s19 && score_q == TURN_SCORE);
    assign quarter_now = sym_s19 && window_end_s19 && window_neg_s19 && lock_q && held_q && !block_now;
    // the turn goes the way that the phase error of the window pushes the loop
    assign err_sum_next = err_sum_q + TURN_ERR_W'(err_s19);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        quarter_s20 <= 1'b0;
        quarter_back_s20 <= 1'b0;
        block_q <= 1'b0;
        back_q <= 1'b0;
        err_sum_q <= '0;
      end else if (load_init || load_state1) begin
        quarter_s20 <= 1'b0;
        quarter_back_s20 <= 1'b0;
        block_q <= 1'b0;
        back_q <= 1'b0;
        err_sum_q <= '0;
      end else if (load_state2) begin
        block_q <= !load_lost && load_word.state_history.turn;
        back_q  <= !load_lost && load_word.state_history.turn_back;
      end else begin
        quarter_s20 <= quarter_now;
        quarter_back_s20 <= quarter_now && err_sum_next < 0;
        block_q <= quarter_now || block_now;
        if (quarter_now) begin
          back_q <= err_sum_next < 0;
        end
        if (sym_s19) begin
          err_sum_q <= window_end_s19 ? '0 : err_sum_next;
        end
      end
    end

    assign turn_save = loop_oqpsk && block_q;
    assign turn_back_save = loop_oqpsk && back_q;
    // a feedback pulse never meets a symbol centre in stage 19, so block_q is the flag after the centres
    // up to position n - 6
    assign turn_block = block_q;
    assign turn_back = back_q;

    // the turn lands with the phase term but stays out of the slip detector's movement
    assign phase_inc_s20 = dp_s20 + (quarter_s20 ? (quarter_back_s20 ? -QUARTER_TURN : QUARTER_TURN) : 32'sd0);
  end else begin : g_no_quarter
    assign quarter_s20      = 1'b0;
    assign quarter_back_s20 = 1'b0;
    assign turn_save        = 1'b0;
    assign turn_back_save   = 1'b0;
    assign turn_block       = 1'b0;
    assign turn_back        = 1'b0;
    assign phase_inc_s20    = dp_s20;
    logic unused_window;
    assign unused_window = window_end_s8 ^ window_neg_s8;
  end

  // equalizer reacquiring somewhere in the job, cleared by the loads in front of the next one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_event_q <= 1'b0;
    end else if (load_init || load_state1) begin
      eq_event_q <= 1'b0;
    end else if (sample_valid && sample_eq_event) begin
      eq_event_q <= 1'b1;
    end
  end

  // after a loss of signal the equalizer's reacquisition turns its output, and a block sum then
  // reads a false frequency with full power, so such jobs keep nu until the loop locks again
  assign block_hold = los || (recover_q && eq_event_q);
  assign freq_apply = freq_valid && !block_hold;

  // gear of the block estimate advances after every job that used it. the settled gears 4 to 7 count
  // estimates without lock or frame position, and after the fourth the estimate starts again from
  // nu_init, because the lags of 4 and 8 symbols read zero on a multiple of 1 / (M L)
  always_comb begin
    gear_settled = gear_q >= GEAR_SETTLED;
    gear_restart = !block_hold && gear_q == GEAR_LAST && freq_used && !lock_q && !framed;
    if (block_hold || gear_restart) begin
      gear_next = '0;
    end else if (gear_settled && (lock_q || framed)) begin
      gear_next = GEAR_SETTLED;
    end else if (freq_used) begin
      gear_next = gear_q + 1'b1;
    end else begin
      gear_next = gear_q;
    end
  end

  assign recover_next = (recover_q || los) && !lock_q;

  assign theta = theta_main_q + theta_corr_q;
  assign nu_save = gear_restart ? cfg_q.nu_init : nu_q;
  assign phi_prev = phi_prev_q;
  assign prev_valid = prev_valid_q;
  assign score = score_q;
  assign lock = lock_q;
  assign held = held_q;
  assign gear = gear_q;
  assign slip_valid_s20 = sym_s20;
  assign slip_dp_s20 = dp_s20;
  assign slip_di_s20 = di_s20;
  assign slip_df_s20 = df_s20;
  assign slip_lock_s20 = lock_s20;
  assign cfg_blk_en = cfg_q.blk_en;
  assign cfg_kb = cfg_q.kb;
  assign cfg_blk_min = cfg_q.blk_min;
  assign cfg_ref_radius = cfg_q.ref_radius;
  assign cfg_drop_thr = cfg_q.drop_thr;

endmodule

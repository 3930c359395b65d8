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
  localparam int unsigned CAPTURE_CYCLE = 23;
  localparam int unsigned COUNT_W = 5;
  localparam int unsigned STATE_WORDS = NZC_HAS_OQPSK ? 3 : 2;
  localparam int unsigned LOAD_WORDS = 2 + STATE_WORDS;
  localparam logic [2:0] GEAR_TOP = 3'd4;
  localparam int unsigned CORDIC_STAGES = 12;

  typedef struct packed {
    logic valid;
    logic tok;
    logic last;
    logic sym;
    logic known;
    nzc_stage_evt_t evt;
  } beat_ctl_t;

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

  // stream
  logic in_sample_en;
  logic in_token_en;
  beat_ctl_t ctl_q[DELAY];
  nzc_cplx_t sample_s1;
  nzc_cplx_t sample_s2;
  nzc_cplx_t sample_s3;
  logic [10:0] theta_s1;
  logic [10:0] theta_now;
  logic [9:0] idx_s2;
  logic signed [15:0] cos_s3;
  logic signed [15:0] sin_s3;
  logic signed [15:0] cos_value;
  logic signed [15:0] sin_value;
  logic signed [31:0] prod_rc_s4;
  logic signed [31:0] prod_is_s4;
  logic signed [31:0] prod_ic_s4;
  logic signed [31:0] prod_rs_s4;
  logic signed [17:0] sum_re_s5;
  logic signed [17:0] sum_im_s5;
  logic signed [17:0] round_re;
  logic signed [17:0] round_im;
  nzc_cplx_t z_s6;
  logic sat_re;
  logic sat_im;
  logic [1:0] sat_rot_s6;
  logic [1:0] sat_err;
  logic sat_timing;
  logic drop_s20;
  logic [3:0] drop_carry;
  logic drop_low;
  nzc_cplx_t out_s6;
  nzc_cplx_t frame_s6;
  logic swap_fb;
  logic half_fb;
  logic swap_target;
  logic sat_swap;
  logic [2:0] fb_turn;
  nzc_token_t token_q;
  logic in_known;
  logic [NZC_KNOWN_GAP_W-1:0] known_gap;
  logic [NZC_KNOWN_SPAN_W-1:0] known_span;
  logic [CORDIC_STAGES-1:0] known_pipe_q;
  logic known_s19;
  logic decide_s19;
  logic known_fb_valid;
  logic known_clear;

  // loops
  logic cordic_valid;
  logic [15:0] cordic_angle;
  logic [1:0] mod_order;
  logic [15:0] mod_offset;
  logic [15:0] detect_angle;
  logic loop_oqpsk;
  logic [15:0] loop_angle;
  logic [1:0] loop_order;
  logic [15:0] loop_offset;
  logic fd_detect;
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
  logic sym_s19;
  logic signed [15:0] err_s19;
  logic signed [15:0] freq_s19;
  logic good_s19;
  logic sym_s20;
  logic signed [31:0] dp_s20;
  logic signed [31:0] di_s20;
  logic signed [31:0] df_s20;
  logic signed [31:0] corr_inc_s21;
  logic signed [32:0] nu_inc_s21;
  logic signed [33:0] nu_sum;
  logic signed [31:0] nu_next;
  logic nu_sat;
  logic fb_valid_s1;
  logic [2:0] fb_rotation_s1;
  logic fb_pilot;
  logic [2:0] fb_rotation;
  logic [15:0] pilot_half;
  logic [15:0] pilot_wrap;
  logic signed [15:0] pilot_residual;
  logic signed [31:0] pilot_term_s1;
  logic [31:0] theta_main_q;
  logic [31:0] theta_corr_q;
  logic signed [31:0] nu_q;
  logic [15:0] phi_prev_q;
  logic prev_valid_q;
  logic [7:0] score_q;
  logic lock_q;
  logic [8:0] score_up;
  logic [8:0] score_down;
  logic [7:0] score_next;
  carrier_cfg_t cfg_q;
  nzc_mod_e mod_q;
  logic [2:0] gear_q;
  logic [2:0] gear_next;
  logic freq_valid;
  logic signed [31:0] freq_value;
  logic freq_used;

  // job control
  logic job_active_q;
  logic [NZC_CARRIER_W-1:0] job_carrier_q;
  logic capture_run_q;
  logic [COUNT_W-1:0] capture_count_q;
  logic capture_fire;
  logic close_run_q;
  logic [COUNT_W-1:0] close_count_q;
  logic [NZC_CARRIER_W-1:0] close_carrier_q;
  logic close_fire;
  logic close_report_q;
  logic close_report_fire;
  logic load_pending_q;
  logic load_started_q;
  logic load_start;
  logic [NZC_CARRIER_W-1:0] load_carrier_q;
  logic load_fresh_q;
  logic load_disc_q;
  logic load_timing_lock_q;
  logic job_timing_lock_q;
  logic job_fresh_q;
  nzc_mod_e load_mod_q;
  logic [2:0] load_issue_q;
  logic [2:0] load_rsp_q;
  logic [2:0] load_wait_q;
  logic [2:0] load_count;
  logic load_req;
  logic save_pending_q;
  logic [NZC_CARRIER_W-1:0] save_carrier_q;
  logic [1:0] save_issue_q;
  logic save_last;
  nzc_carrier_ctx_word_t save_word2_q;
  logic [NZC_CTX_WORD_W-1:0] oqpsk_save_word;
  logic save_done;
  nzc_carrier_ctx_word_t save_word0_q;
  nzc_carrier_ctx_word_t save_word1_q;
  logic save_req;
  logic stall_save_q;
  logic req_fire;
  nzc_carrier_ctx_word_t rsp_word;
  logic rsp_cfg0;
  logic rsp_cfg1;
  logic rsp_state0;
  logic rsp_state1;
  logic load_init;
  carrier_cfg_t cfg_from_rsp;

  assign in_sample_en = eq_carrier_valid && !eq_carrier_sample.tok;
  assign in_token_en  = eq_carrier_valid && eq_carrier_sample.tok;

  // control delay line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < DELAY; i++) begin
        ctl_q[i] <= '0;
      end
    end else begin
      ctl_q[0] <= '{
          valid: eq_carrier_valid,
          tok: eq_carrier_sample.tok,
          last: eq_carrier_sample.last,
          sym: eq_carrier_sample.sym,
          known: in_sample_en && in_known,
          evt: eq_carrier_sample.evt
      };
      for (int i = 1; i < DELAY; i++) begin
        ctl_q[i] <= ctl_q[i-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_token_en) begin
      token_q <= eq_carrier_token;
    end
  end

  logic unused_rsp_sbe;
  assign unused_rsp_sbe = ctx_carrier_rsp.sbe;

  // stage 1: phase of this position
  assign theta_now = 11'((theta_main_q + theta_corr_q) >> 21);

  always_ff @(posedge clk) begin
    if (in_sample_en) begin
      sample_s1 <= eq_carrier_sample.data;
      theta_s1  <= theta_now;
    end
  end

  // stage 2: rounded table index
  always_ff @(posedge clk) begin
    if (ctl_q[0].valid && !ctl_q[0].tok) begin
      sample_s2 <= sample_s1;
      idx_s2 <= theta_s1[10:1] + 10'(theta_s1[0]);
    end
  end

  // stage 3: sine and cosine
  nzc_carrier_sincos u_sincos (
      .idx      (idx_s2),
      .cos_value(cos_value),
      .sin_value(sin_value)
  );

  always_ff @(posedge clk) begin
    if (ctl_q[1].valid && !ctl_q[1].tok) begin
      sample_s3 <= sample_s2;
      cos_s3 <= cos_value;
      sin_s3 <= sin_value;
    end
  end

  // stage 4: products
  always_ff @(posedge clk) begin
    if (ctl_q[2].valid && !ctl_q[2].tok) begin
      prod_rc_s4 <= sample_s3.re * cos_s3;
      prod_is_s4 <= sample_s3.im * sin_s3;
      prod_ic_s4 <= sample_s3.im * cos_s3;
      prod_rs_s4 <= sample_s3.re * sin_s3;
    end
  end

  // stage 5: sums with the rounding half
  always_ff @(posedge clk) begin
    if (ctl_q[3].valid && !ctl_q[3].tok) begin
      sum_re_s5 <= 18'((33'(prod_rc_s4) + 33'(prod_is_s4) + 33'sd16384) >>> 15);
      sum_im_s5 <= 18'((33'(prod_ic_s4) - 33'(prod_rs_s4) + 33'sd16384) >>> 15);
    end
  end

  // stage 6: scale and saturate
  assign round_re = sum_re_s5;
  assign round_im = sum_im_s5;
  assign sat_re   = round_re > 18'sd32767 || round_re < -18'sd32768;
  assign sat_im   = round_im > 18'sd32767 || round_im < -18'sd32768;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_rot_s6 <= '0;
    end else begin
      sat_rot_s6 <= '0;
      if (ctl_q[4].valid && !ctl_q[4].tok) begin
        sat_rot_s6 <= {sat_im, sat_re};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_q[4].valid) begin
      if (ctl_q[4].tok) begin
        z_s6 <= '0;
      end else begin
        z_s6.re <= sat_re ? (round_re < 0 ? -16'sd32768 : 16'sd32767) : round_re[15:0];
        z_s6.im <= sat_im ? (round_im < 0 ? -16'sd32768 : 16'sd32767) : round_im[15:0];
      end
    end
  end

  assign carrier_frame_valid = ctl_q[5].valid;
  assign carrier_frame_sample = '{
          tok: ctl_q[5].tok,
          last: ctl_q[5].last,
          sym: ctl_q[5].sym,
          evt: '{
              eq_div: ctl_q[5].evt.eq_div,
              eq_acq: ctl_q[5].evt.eq_acq,
              carrier_drop: ctl_q[5].evt.carrier_drop || drop_s20
          },
          data: ctl_q[5].tok ? '0 : frame_s6
      };
  assign carrier_frame_token = token_q;

  // offset-qpsk realignment and the timing error returned to nzc_timing
  if (NZC_HAS_OQPSK) begin : g_oqpsk
    logic rsp_state2;

    assign rsp_state2 = ctx_carrier_rsp_valid && load_wait_q != '0 && load_rsp_q == 3'd4;

    nzc_carrier_oqpsk u_oqpsk (
        .clk(clk),
        .rst_n(rst_n),
        .oqpsk(mod_q == NZC_MOD_OQPSK),
        .carrier(job_carrier_q),
        .sample_valid_s6(ctl_q[5].valid && !ctl_q[5].tok),
        .sample_sym_s6(ctl_q[5].sym),
        .z_s6(z_s6),
        .load_valid(load_init || rsp_state2),
        .load_word(load_init || ctx_carrier_rsp.dbe ? '0 : ctx_carrier_rsp.rdata),
        .swap_fb(swap_fb),
        .half_fb(half_fb),
        .lock(lock_q),
        .aligned_s6(out_s6),
        .frame_s6(frame_s6),
        .swap_target(swap_target),
        .swap_sat(sat_swap),
        .save_word(oqpsk_save_word),
        .detect_angle(detect_angle),
        .carrier_timing_fb_valid(carrier_timing_fb_valid),
        .carrier_timing_fb(carrier_timing_fb),
        .err_sat(sat_timing)
    );
  end else begin : g_no_oqpsk
    assign out_s6 = z_s6;
    assign frame_s6 = z_s6;
    assign swap_target = 1'b0;
    assign sat_swap = 1'b0;
    assign oqpsk_save_word = '0;
    // a swap only exists with the offset-qpsk path
    logic [1:0] unused_swap_fb;
    assign unused_swap_fb = {swap_fb, half_fb};
    assign detect_angle = '0;
    assign carrier_timing_fb_valid = 1'b0;
    assign carrier_timing_fb = '0;
    assign sat_timing = 1'b0;
  end

  // decision-directed error to the equalizer, twelve cycles after the sample
  if (NZC_HAS_EQ) begin : g_dd
    nzc_carrier_dd u_dd (
        .clk                 (clk),
        .rst_n               (rst_n),
        .rot_valid_s3        (ctl_q[2].valid && !ctl_q[2].tok),
        .cos_s3              (cos_s3),
        .sin_s3              (sin_s3),
        .sample_valid_s6     (ctl_q[5].valid && !ctl_q[5].tok),
        .sample_sym_s6       (ctl_q[5].sym),
        .sample_known_s6     (ctl_q[5].known),
        .z_s6                (z_s6),
        .modulation          (mod_q),
        .cfg_ref             (cfg_q.ref_radius),
        .lock                (lock_q),
        .carrier             (job_carrier_q),
        .carrier_eq_err_valid(carrier_eq_err_valid),
        .carrier_eq_err      (carrier_eq_err),
        .err_sat             (sat_err)
    );
  end else begin : g_no_dd
    assign carrier_eq_err_valid = 1'b0;
    assign carrier_eq_err = '0;
    assign sat_err = '0;
    // the reference radius only serves the equalizer error
    logic [14:0] unused_ref;
    assign unused_ref = cfg_q.ref_radius;
  end

  // symbol angle, stages 7 to 18
  nzc_carrier_cordic u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ctl_q[5].valid && !ctl_q[5].tok && ctl_q[5].sym),
      .in_sample(out_s6),
      .out_valid(cordic_valid),
      .out_angle(cordic_angle)
  );

  // stage 19: phase and frequency detectors
  always_comb begin
    case (mod_q)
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

  // offset qpsk: the phase error and the block estimate take the detector vector under the binary
  // rule, the lock detector keeps the realigned symbol
  assign loop_oqpsk = mod_q == NZC_MOD_OQPSK;
  assign loop_angle = loop_oqpsk ? detect_angle : cordic_angle;
  assign loop_order = loop_oqpsk ? 2'd1 : mod_order;
  assign loop_offset = loop_oqpsk ? 16'd0 : mod_offset;

  assign rho = loop_angle - loop_offset;
  assign err_wrap = rho + (16'd1 << (5'd15 - 5'(loop_order)));
  assign err_now = $signed(
      (err_wrap & ((16'd1 << (5'd16 - 5'(loop_order))) - 16'd1)) - (16'd1 << (5'd15 - 5'(loop_order)))
  );
  // the frequency detector keeps the realigned symbol until timing is locked, because the detector
  // vector assumes each rail at its centre
  assign fd_detect = loop_oqpsk && job_timing_lock_q;
  assign load_fd_detect = load_mod_q == NZC_MOD_OQPSK && load_timing_lock_q;
  assign fd_angle = fd_detect ? detect_angle : cordic_angle;
  assign fd_order = fd_detect ? 2'd1 : mod_order;
  assign diff_scaled = $signed((fd_angle - phi_prev_q) << fd_order);
  assign freq_now = prev_valid_q ? (diff_scaled >>> fd_order) : 16'sd0;

  assign sym_rho = cordic_angle - mod_offset;
  assign sym_wrap = sym_rho + (16'd1 << (5'd15 - 5'(mod_order)));
  assign sym_err = $signed(
      (sym_wrap & ((16'd1 << (5'd16 - 5'(mod_order))) - 16'd1)) - (16'd1 << (5'd15 - 5'(mod_order)))
  );
  assign good_limit = $signed(16'd1 << (5'd14 - 5'(mod_order)));

  // known symbols beside the angle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known_pipe_q <= '0;
    end else begin
      known_pipe_q <= {known_pipe_q[CORDIC_STAGES-2:0], ctl_q[5].known};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_s19 <= 1'b0;
    end else begin
      sym_s19 <= cordic_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (cordic_valid) begin
      known_s19 <= known_pipe_q[CORDIC_STAGES-1];
      err_s19   <= err_now;
      freq_s19  <= freq_now;
      good_s19  <= (sym_err < 0 ? -sym_err : sym_err) < good_limit;
    end
  end

  // block frequency estimate, lands 37 positions after the block's last symbol
  nzc_carrier_freq u_freq (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (load_start),
      .sym_valid  (cordic_valid),
      .sym_angle  (loop_angle),
      .lock       (lock_q),
      .timing_lock(job_timing_lock_q),
      .mod_order  (loop_order),
      .gear       (gear_q),
      .cfg_blk_en (cfg_q.blk_en && !job_fresh_q),
      .cfg_kb     (cfg_q.kb),
      .cfg_min    (cfg_q.blk_min),
      .freq_valid (freq_valid),
      .freq_value (freq_value),
      .freq_used  (freq_used)
  );

  // short-window lock metric, the drop marks the output fourteen positions after the window
  nzc_carrier_drop u_drop (
      .clk         (clk),
      .rst_n       (rst_n),
      .job_start   (load_start),
      .load_init   (load_init),
      .load_state  (rsp_state1),
      .load_lost   (ctx_carrier_rsp.dbe),
      .load_carry  (rsp_word.state_lock.drop_count),
      .load_low    (rsp_word.state_lock.low),
      .sym_valid   (sym_s19),
      .sym_good    (good_s19 || known_s19),
      .cfg_drop_thr(cfg_q.drop_thr),
      .drop_pulse  (drop_s20),
      .save_carry  (drop_carry),
      .save_low    (drop_low)
  );

  // unique-word and pilot spans announced by nzc_frame
  assign known_fb_valid = frame_carrier_fb_valid && frame_carrier_fb.carrier == job_carrier_q
      && !capture_fire;
  assign known_clear = ctx_carrier_rsp.dbe || load_disc_q;

  nzc_carrier_known u_known (
      .clk(clk),
      .rst_n(rst_n),
      .job_start(load_start),
      .load_init(load_init),
      .load_state(rsp_state1),
      .load_clear(known_clear),
      .load_gap(rsp_word.state_lock.known_gap),
      .load_span(rsp_word.state_lock.known_span),
      .fb_valid(known_fb_valid),
      .fb_gap(frame_carrier_fb.gap),
      .fb_span(frame_carrier_fb.span),
      .sample_valid(in_sample_en),
      .sample_sym(eq_carrier_sample.sym),
      .sample_known(in_known),
      .save_gap(known_gap),
      .save_span(known_span)
  );

  // stage 20: loop filter terms
  // offset qpsk keeps its loops on a known symbol, which the detector vector takes by its I rail
  assign decide_s19 = !known_s19 || loop_oqpsk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_s20 <= 1'b0;
    end else begin
      sym_s20 <= sym_s19;
    end
  end

  always_ff @(posedge clk) begin
    if (sym_s19) begin
      dp_s20 <= cfg_q.pll_en && decide_s19 ? (32'(err_s19) <<< 16) >>> cfg_q.kp : 32'sd0;
      di_s20 <= cfg_q.pll_en && decide_s19 ? (32'(err_s19) <<< 16) >>> cfg_q.ki : 32'sd0;
      df_s20 <= (cfg_q.fll_en && !lock_q) ? (32'(freq_s19) <<< 16) >>> cfg_q.kf : 32'sd0;
    end
  end

  // stage 21: increments, then the accumulators
  // pilot residual, wrapped to half the symmetry angle around the rotation found
  assign fb_pilot = frame_carrier_fb.pilot && cfg_q.pilot_en;
  assign fb_rotation = frame_carrier_fb.rotate ? frame_carrier_fb.rotation : 3'd0;

  // offset qpsk: a quarter turn toggles the rail swap, and theta takes the half turn left over
  assign swap_fb = frame_carrier_fb_valid && frame_carrier_fb.rotate && frame_carrier_fb.rotation[1]
      && frame_carrier_fb.carrier == job_carrier_q && !capture_fire;
  assign fb_turn = mod_q == NZC_MOD_OQPSK && fb_rotation[1] ? {fb_rotation[2] ^ swap_target, 2'b00}
      : fb_rotation;
  assign half_fb = frame_carrier_fb_valid && frame_carrier_fb.rotate && fb_turn[2]
      && frame_carrier_fb.carrier == job_carrier_q && !capture_fire;
  assign pilot_half = 16'd1 << (5'd15 - 5'(mod_order));
  assign pilot_wrap = frame_carrier_fb.phase - {fb_rotation, 13'd0} + pilot_half;
  assign pilot_residual = $signed((pilot_wrap & ((pilot_half << 1) - 16'd1)) - pilot_half);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fb_valid_s1 <= 1'b0;
      fb_rotation_s1 <= '0;
      pilot_term_s1 <= '0;
    end else begin
      fb_valid_s1 <= frame_carrier_fb_valid && (frame_carrier_fb.rotate || fb_pilot)
          && frame_carrier_fb.carrier == job_carrier_q && !capture_fire;
      fb_rotation_s1 <= fb_turn;
      pilot_term_s1 <= fb_pilot ? (32'(pilot_residual) <<< 16) >>> cfg_q.kpil : 32'sd0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_inc_s21 <= '0;
      nu_inc_s21   <= '0;
    end else begin
      corr_inc_s21 <= (sym_s20 ? dp_s20 : '0)
          + (fb_valid_s1 ? {fb_rotation_s1, 29'd0} + pilot_term_s1 : '0);
      // symbol terms land at odd positions and the block estimate at an even one
      nu_inc_s21 <= sym_s20 ? 33'(di_s20) + 33'(df_s20) : (freq_valid ? 33'(freq_value) : 33'sd0);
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

  // context responses
  assign rsp_word = nzc_carrier_ctx_word_t'(ctx_carrier_rsp.rdata);
  assign rsp_cfg0 = ctx_carrier_rsp_valid && load_wait_q != '0 && load_rsp_q == 3'd0;
  assign rsp_cfg1 = ctx_carrier_rsp_valid && load_wait_q != '0 && load_rsp_q == 3'd1;
  assign rsp_state0 = ctx_carrier_rsp_valid && load_wait_q != '0 && load_rsp_q == 3'd2;
  assign rsp_state1 = ctx_carrier_rsp_valid && load_wait_q != '0 && load_rsp_q == 3'd3;
  assign load_init = rsp_cfg1 && load_fresh_q;
  assign cfg_from_rsp = '{
          kp: rsp_word.cfg_loop.kp,
          ki: rsp_word.cfg_loop.ki,
          kf: rsp_word.cfg_loop.kf,
          pll_en: rsp_word.cfg_loop.pll_en,
          fll_en: rsp_word.cfg_loop.fll_en,
          blk_en: rsp_word.cfg_loop.blk_en,
          pilot_en: rsp_word.cfg_loop.pilot_en,
          kpil: rsp_word.cfg_loop.kpil,
          kb: rsp_word.cfg_loop.kb,
          lock_on: rsp_word.cfg_loop.lock_on,
          lock_off: rsp_word.cfg_loop.lock_off,
          nu_init: cfg_q.nu_init,
          ref_radius: cfg_q.ref_radius,
          drop_thr: cfg_q.drop_thr,
          blk_min: cfg_q.blk_min
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= '0;
    end else begin
      if (rsp_cfg0) begin
        cfg_q <= cfg_from_rsp;
      end
      if (rsp_cfg1) begin
        cfg_q.nu_init <= rsp_word.cfg_init.nu_init;
        cfg_q.ref_radius <= rsp_word.cfg_init.ref_radius;
        cfg_q.drop_thr <= rsp_word.cfg_init.drop_thr;
        cfg_q.blk_min <= rsp_word.cfg_init.blk_min;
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
      gear_q <= '0;
    end else if (load_init) begin
      theta_main_q <= '0;
      theta_corr_q <= '0;
      nu_q <= rsp_word.cfg_init.nu_init;
      phi_prev_q <= '0;
      prev_valid_q <= 1'b0;
      score_q <= '0;
      lock_q <= 1'b0;
      gear_q <= '0;
    end else if (rsp_state0) begin
      theta_main_q <= ctx_carrier_rsp.dbe ? '0 : rsp_word.state_phase.theta;
      theta_corr_q <= '0;
      nu_q <= ctx_carrier_rsp.dbe ? cfg_q.nu_init : rsp_word.state_phase.nu;
    end else if (rsp_state1) begin
      phi_prev_q <= ctx_carrier_rsp.dbe ? '0 : rsp_word.state_lock.phi_prev;
      // an angle of the other offset-qpsk frequency detector is no previous angle
      prev_valid_q <= ctx_carrier_rsp.dbe ? 1'b0
          : rsp_word.state_lock.prev_valid && rsp_word.state_lock.detect == load_fd_detect;
      score_q <= ctx_carrier_rsp.dbe ? '0 : rsp_word.state_lock.score;
      lock_q <= ctx_carrier_rsp.dbe ? 1'b0 : rsp_word.state_lock.lock;
      // the block estimate starts again from gear 0 where timing lock was lost
      if (ctx_carrier_rsp.dbe || (rsp_word.state_lock.timing && !load_timing_lock_q)) begin
        gear_q <= '0;
      end else begin
        gear_q <= rsp_word.state_lock.gear > GEAR_TOP ? GEAR_TOP : rsp_word.state_lock.gear;
      end
    end else begin
      if (in_sample_en) begin
        theta_main_q <= theta_main_q + nu_q;
      end
      theta_corr_q <= theta_corr_q + corr_inc_s21;
      nu_q <= nu_next;
      if (cordic_valid) begin
        phi_prev_q   <= fd_angle;
        prev_valid_q <= 1'b1;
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

  // gear of the block estimate advances after every job that used it
  assign gear_next = freq_used && gear_q != GEAR_TOP ? gear_q + 1'b1 : gear_q;

  // capture of the finished job
  assign capture_fire = capture_run_q && capture_count_q == COUNT_W'(CAPTURE_CYCLE - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_run_q   <= 1'b0;
      capture_count_q <= '0;
    end else if (in_sample_en && eq_carrier_sample.last) begin
      capture_run_q   <= 1'b1;
      capture_count_q <= '0;
    end else if (capture_fire) begin
      capture_run_q <= 1'b0;
    end else if (capture_run_q) begin
      capture_count_q <= capture_count_q + 1'b1;
    end
  end

  // close jobs touch no state and report saved after the same delay
  assign close_fire = close_run_q && close_count_q == COUNT_W'(CAPTURE_CYCLE - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_run_q <= 1'b0;
      close_count_q <= '0;
      close_carrier_q <= '0;
      close_report_q <= 1'b0;
    end else begin
      if (in_token_en && eq_carrier_token.job.flags.close) begin
        close_run_q <= 1'b1;
        close_count_q <= '0;
        close_carrier_q <= eq_carrier_token.job.carrier;
      end else if (close_fire) begin
        close_run_q <= 1'b0;
      end else if (close_run_q) begin
        close_count_q <= close_count_q + 1'b1;
      end
      if (close_fire) begin
        close_report_q <= 1'b1;
      end else if (close_report_fire) begin
        close_report_q <= 1'b0;
      end
    end
  end

  // loads: configuration 0 and 1, then state 0 and 1 unless fresh
  assign load_count = load_fresh_q ? 3'd2 : 3'(LOAD_WORDS);
  assign load_start = load_pending_q && !load_started_q && !capture_run_q;
  assign load_req   = load_started_q && load_issue_q < load_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_pending_q <= 1'b0;
      load_started_q <= 1'b0;
      load_carrier_q <= '0;
      load_fresh_q <= 1'b0;
      load_disc_q <= 1'b0;
      load_timing_lock_q <= 1'b0;
      load_mod_q <= NZC_MOD_QPSK;
      load_issue_q <= '0;
    end else if (in_token_en && !eq_carrier_token.job.flags.close) begin
      load_pending_q <= 1'b1;
      load_started_q <= 1'b0;
      load_carrier_q <= eq_carrier_token.job.carrier;
      load_fresh_q <= eq_carrier_token.fresh;
      load_disc_q <= eq_carrier_token.job.flags.disc;
      load_timing_lock_q <= eq_carrier_token.timing_lock;
      load_mod_q <= !NZC_HAS_OQPSK && eq_carrier_token.modulation == NZC_MOD_OQPSK ? NZC_MOD_QPSK
          : eq_carrier_token.modulation;
      load_issue_q <= '0;
    end else if (load_start) begin
      load_started_q <= 1'b1;
    end else if (load_req && !save_req && req_fire) begin
      load_issue_q <= load_issue_q + 1'b1;
      if (load_issue_q + 1'b1 == load_count) begin
        load_pending_q <= 1'b0;
        load_started_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_rsp_q  <= '0;
      load_wait_q <= '0;
    end else begin
      if (load_start) begin
        load_rsp_q <= '0;
      end else if (ctx_carrier_rsp_valid) begin
        load_rsp_q <= load_rsp_q + 1'b1;
      end
      if (load_start) begin
        load_wait_q <= load_count;
      end else if (ctx_carrier_rsp_valid && load_wait_q != '0) begin
        load_wait_q <= load_wait_q - 1'b1;
      end
    end
  end

  // job in the working registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_active_q <= 1'b0;
      job_carrier_q <= '0;
      job_timing_lock_q <= 1'b0;
      job_fresh_q <= 1'b0;
      mod_q <= NZC_MOD_QPSK;
    end else if (load_start) begin
      job_active_q <= 1'b1;
      job_carrier_q <= load_carrier_q;
      job_timing_lock_q <= load_timing_lock_q;
      job_fresh_q <= load_fresh_q;
      mod_q <= load_mod_q;
    end else if (capture_fire) begin
      job_active_q <= 1'b0;
    end
  end

  // saves of the captured state
  assign save_last = save_issue_q == 2'(STATE_WORDS - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      save_pending_q <= 1'b0;
      save_carrier_q <= '0;
      save_issue_q   <= '0;
    end else if (capture_fire && job_active_q) begin
      save_pending_q <= 1'b1;
      save_carrier_q <= job_carrier_q;
      save_issue_q   <= '0;
    end else if (save_req && req_fire) begin
      save_issue_q <= save_issue_q + 1'b1;
      if (save_last) begin
        save_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (capture_fire) begin
      save_word0_q.state_phase <= '{nu: nu_q, theta: theta_main_q + theta_corr_q};
      save_word1_q.state_lock <= '{
          known_span: known_span,
          known_gap: known_gap,
          detect: fd_detect,
          timing: job_timing_lock_q,
          low: drop_low,
          gear: gear_next,
          lock: lock_q,
          score: score_q,
          drop_count: drop_carry,
          prev_valid: prev_valid_q,
          phi_prev: phi_prev_q,
          default: '0
      };
      save_word2_q <= nzc_carrier_ctx_word_t'(oqpsk_save_word);
    end
  end

  // a refused request is held, so a save is never overtaken once presented
  assign save_req = save_pending_q && (stall_save_q || !load_req);
  assign carrier_ctx_req_valid = load_req || save_req;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_save_q <= 1'b0;
    end else begin
      stall_save_q <= save_req && !ctx_carrier_req_ready;
    end
  end
  assign req_fire  = carrier_ctx_req_valid && ctx_carrier_req_ready;
  assign save_done = save_req && req_fire && save_last;

  always_comb begin
    carrier_ctx_req = '0;
    if (!save_req) begin
      carrier_ctx_req.carrier = load_carrier_q;
      carrier_ctx_req.write = 1'b0;
      carrier_ctx_req.region = load_issue_q < 3'd2 ? NZC_CTX_CFG : NZC_CTX_STATE;
      carrier_ctx_req.word = load_issue_q < 3'd2 ? NZC_CTX_WORD_IDX_W'(load_issue_q)
          : NZC_CTX_WORD_IDX_W'(load_issue_q - 3'd2);
    end else begin
      carrier_ctx_req.carrier = save_carrier_q;
      carrier_ctx_req.write = 1'b1;
      carrier_ctx_req.region = NZC_CTX_STATE;
      carrier_ctx_req.word = NZC_CTX_WORD_IDX_W'(save_issue_q);
      case (save_issue_q)
        2'd0: carrier_ctx_req.wdata = NZC_CTX_WORD_W'(save_word0_q);
        2'd1: carrier_ctx_req.wdata = NZC_CTX_WORD_W'(save_word1_q);
        default: carrier_ctx_req.wdata = NZC_CTX_WORD_W'(save_word2_q);
      endcase
    end
  end

  // saved report, the close report waits for a free cycle
  assign close_report_fire = close_report_q && !save_done && !save_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carrier_engine_saved_valid   <= 1'b0;
      carrier_engine_saved_carrier <= '0;
    end else begin
      carrier_engine_saved_valid <= save_done || close_report_fire;
      if (save_done) begin
        carrier_engine_saved_carrier <= save_carrier_q;
      end else if (close_report_fire) begin
        carrier_engine_saved_carrier <= close_carrier_q;
      end
    end
  end

  // saturation count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carrier_regs_sat <= '0;
    end else begin
      carrier_regs_sat <= NZC_SAT_W'(sat_rot_s6[0]) + NZC_SAT_W'(sat_rot_s6[1]) + NZC_SAT_W'(nu_sat)
          + NZC_SAT_W'(sat_err[0]) + NZC_SAT_W'(sat_err[1]) + NZC_SAT_W'(sat_timing)
          + NZC_SAT_W'(sat_swap);
    end
  end

endmodule

module nzc_carrier_oqpsk
  import nzc_pkg::*;
  import nzc_ctx_word_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                oqpsk,
    input  logic           [ NZC_CARRIER_W-1:0] carrier,
    input  logic                                sample_valid_s6,
    input  logic                                sample_sym_s6,
    input  nzc_cplx_t                           z_s6,
    input  logic                                load_valid,
    input  logic           [NZC_CTX_WORD_W-1:0] load_word,
    input  logic                                swap_fb,
    input  logic                                half_fb,
    input  logic                                quarter_s20,
    input  logic                                quarter_back_s20,
    input  logic                                lock,
    input  logic           [              14:0] ref_radius,
    output nzc_cplx_t                           aligned_s6,
    output nzc_cplx_t                           frame_s6,
    output logic                                swap_target,
    output logic                                swap_sat,
    output logic           [NZC_CTX_WORD_W-1:0] save_word,
    output logic           [              15:0] detect_angle,
    output logic           [              15:0] quad_angle,
    output logic                                window_end_s8,
    output logic                                window_neg_s8,
    output logic                                carrier_timing_fb_valid,
    output nzc_timing_fb_t                      carrier_timing_fb,
    output logic                                err_sat
);

  localparam int unsigned POSITION_W = 9;
  localparam logic [POSITION_W-1:0] FIRST_ERROR = 9'd3;
  localparam logic [POSITION_W-1:0] LAST_ERROR = 9'd487;
  localparam int unsigned FB_DELAY = 5;
  localparam int unsigned PROD_W = 2 * NZC_SAMPLE_W + 1;
  localparam int unsigned SWAP_DELAY = 7;
  localparam int unsigned WINDOW_SUM_W = 22;
  localparam int unsigned LEVEL_W = NZC_SAMPLE_W + 3;
  localparam int unsigned TURN_MARGIN = 4;
  localparam logic [4:0] WINDOW_FIRST = 5'd1;
  localparam logic [4:0] WINDOW_LAST = 5'd31;

  // derotated samples of the last four positions
  nzc_cplx_t hist1_q;
  nzc_cplx_t hist2_q;
  nzc_cplx_t hist3_q;
  nzc_sample_t hist4_re_q;
  nzc_cplx_t z_turned;
  nzc_cplx_t hist1_turned;
  nzc_cplx_t hist2_turned;
  nzc_cplx_t hist3_turned;
  logic [POSITION_W-1:0] position_q;
  logic take;
  // reserved bits of the history word are not read
  /* verilator lint_off UNUSEDSIGNAL */
  nzc_carrier_state_history_t load_history;
  /* verilator lint_on UNUSEDSIGNAL */
  nzc_carrier_state_history_t save_history;

  // detector vector, each rail at its own instant
  logic signed [NZC_SAMPLE_W:0] rail_i_re;
  logic signed [NZC_SAMPLE_W:0] rail_i_im;
  logic signed [NZC_SAMPLE_W:0] rail_q_re;
  logic signed [NZC_SAMPLE_W:0] rail_q_im;
  logic signed [NZC_SAMPLE_W:0] quad_i;
  logic signed [NZC_SAMPLE_W:0] quad_q;
  logic use_i;
  logic use_q;
  logic signed [NZC_SAMPLE_W+1:0] detect_re;
  logic signed [NZC_SAMPLE_W+1:0] detect_im;
  nzc_cplx_t detect_s6;
  logic unused_detect_valid;

  // rail swap of the output pairing
  logic swap_q;
  logic swap_target_q;
  logic [SWAP_DELAY-1:0] swap_pending_q;
  logic [SWAP_DELAY-1:0] half_pending_q;
  logic half_land;
  logic [SWAP_DELAY-1:0] quarter_pending_q;
  logic [SWAP_DELAY-1:0] back_pending_q;
  logic quarter_land;
  logic back_land;
  logic quarter_flight;
  logic back_flight;

  // error and metric pipeline
  logic valid_s7;
  logic signed [NZC_SAMPLE_W:0] diff_i_s7;
  logic signed [NZC_SAMPLE_W:0] diff_q_s7;
  nzc_sample_t mid_i_s7;
  nzc_sample_t mid_q_s7;
  logic signed [NZC_TIMING_METRIC_W-1:0] metric_s7;
  logic valid_s8;
  logic signed [PROD_W-1:0] prod_i_s8;
  logic signed [PROD_W-1:0] prod_q_s8;
  logic signed [NZC_TIMING_METRIC_W-1:0] metric_s8;
  logic signed [PROD_W-15:0] round_s8;
  logic sat_s8;
  logic valid_s9;
  nzc_timing_fb_t fb_s9;
  logic [FB_DELAY-1:0] fb_valid_q;
  nzc_timing_fb_t fb_q[FB_DELAY];

  // quarter-turn windows of the lock metric
  logic centre;
  logic window_valid_s7;
  logic window_first_s7;
  logic window_last_s7;
  logic window_term_s7;
  logic window_valid_s8;
  logic window_last_s8;
  logic signed [WINDOW_SUM_W-1:0] window_sum_q;
  logic [LEVEL_W-1:0] level_s7;
  logic [WINDOW_SUM_W-1:0] window_level_q;
  logic signed [WINDOW_SUM_W-1:0] window_margin;

  function automatic logic [NZC_SAMPLE_W:0] magnitude(input nzc_sample_t value);
    return value < 0 ? (NZC_SAMPLE_W + 1)'(-(NZC_SAMPLE_W + 1)'(value)) : (NZC_SAMPLE_W + 1)'(value);
  endfunction

  function automatic nzc_cplx_t flip(input nzc_cplx_t value);
    return '{re: ~value.re, im: ~value.im};
  endfunction

  // half turn and -90 or +90 degrees (back), all by one's complement, so they commute
  function automatic nzc_cplx_t turn(input nzc_cplx_t value, input logic half, input logic quarter,
                                     input logic back);
    nzc_cplx_t halved;
    halved = half ? flip(value) : value;
    if (!quarter) begin
      return halved;
    end
    return back ? '{re: ~halved.im, im: halved.re} : '{re: halved.im, im: ~halved.re};
  endfunction

  // history, loaded with d_510 and d_511 of the carrier's previous job
  assign load_history = nzc_carrier_state_history_t'(load_word);

  // a half or quarter turn landing at the next position turns the kept samples with it
  assign z_turned = turn(z_s6, half_land, quarter_land, back_land);
  assign hist1_turned = turn(hist1_q, half_land, quarter_land, back_land);
  assign hist2_turned = turn(hist2_q, half_land, quarter_land, back_land);
  assign hist3_turned = turn(hist3_q, half_land, quarter_land, back_land);

  always_ff @(posedge clk) begin
    if (load_valid) begin
      hist2_q.re <= load_history.d510_re;
      hist1_q.re <= load_history.d511_re;
      hist1_q.im <= load_history.d511_im;
      hist2_q.im <= '0;
    end else if (sample_valid_s6) begin
      hist1_q <= z_turned;
      hist2_q <= hist1_turned;
      hist3_q <= hist2_turned;
      hist4_re_q <= hist3_turned.re;
    end else if (half_land || quarter_land) begin
      hist1_q <= hist1_turned;
      hist2_q <= hist2_turned;
      hist3_q <= hist3_turned;
      // turns land here only after the job's last sample, and d_508 is not read again, so its real
      // part alone skips the quarter turn
      hist4_re_q <= half_land ? ~hist4_re_q : hist4_re_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_q <= '0;
    end else if (load_valid) begin
      position_q <= '0;
    end else if (sample_valid_s6) begin
      position_q <= position_q + 1'b1;
    end
  end

  assign aligned_s6 = oqpsk ? '{re: hist2_q.re, im: hist1_q.im} : z_s6;
  // a swap found at position n reaches the output of position n + 17, eight cycles after its pulse
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_q <= 1'b0;
      swap_target_q <= 1'b0;
      swap_pending_q <= '0;
      half_pending_q <= '0;
      quarter_pending_q <= '0;
      back_pending_q <= '0;
    end else if (load_valid) begin
      swap_q <= load_history.swap;
      swap_target_q <= load_history.swap;
      swap_pending_q <= '0;
      half_pending_q <= '0;
      quarter_pending_q <= '0;
      back_pending_q <= '0;
    end else begin
      swap_pending_q <= {swap_pending_q[SWAP_DELAY-2:0], oqpsk && swap_fb};
      half_pending_q <= {half_pending_q[SWAP_DELAY-2:0], oqpsk && half_fb};
      // the loop's turn at stage 20 reaches d_(p+18) to d_(p+21) after the same delay
      quarter_pending_q <= {quarter_pending_q[SWAP_DELAY-2:0], oqpsk && quarter_s20};
      back_pending_q <= {back_pending_q[SWAP_DELAY-2:0], oqpsk && quarter_s20 && quarter_back_s20};
      if (oqpsk && swap_fb) begin
        swap_target_q <= !swap_target_q;
      end
      if (swap_pending_q[SWAP_DELAY-1]) begin
        swap_q <= !swap_q;
      end
    end
  end

  assign swap_target = swap_target_q;
  assign half_land = half_pending_q[SWAP_DELAY-1];
  assign quarter_land = quarter_pending_q[SWAP_DELAY-1];
  assign back_land = back_pending_q[SWAP_DELAY-1];

  // swapped pairing, the Q centre turned onto the I rail and the next I centre onto the Q rail
  assign swap_sat = oqpsk && swap_q && sample_valid_s6 && z_s6.re == -16'sd32768;
  assign frame_s6 = oqpsk && swap_q ?
      '{re: hist1_q.im, im: swap_sat ? 16'sd32767 : -z_s6.re}
      : aligned_s6;

  // detector vector of the next symbol output, formed at the Q centre from the I centre before it. a
  // quarter turn lands at a symbol centre, so it turns both samples here in the cycle before
  assign rail_i_re = hist1_turned.re < 0 ? -(NZC_SAMPLE_W + 1)'(hist1_turned.re)
      : (NZC_SAMPLE_W + 1)'(hist1_turned.re);
  assign rail_i_im = hist1_turned.re < 0 ? -(NZC_SAMPLE_W + 1)'(hist1_turned.im)
      : (NZC_SAMPLE_W + 1)'(hist1_turned.im);
  assign rail_q_re = z_turned.im < 0 ? -(NZC_SAMPLE_W + 1)'(z_turned.re) : (NZC_SAMPLE_W + 1)'(z_turned.re);
  assign rail_q_im = z_turned.im < 0 ? -(NZC_SAMPLE_W + 1)'(z_turned.im) : (NZC_SAMPLE_W + 1)'(z_turned.im);

  // in lock, a rail without a symbol (the Q rail of a unique word) is left out
  assign quad_i = hist1_turned.im < 0 ? -(NZC_SAMPLE_W + 1)'(hist1_turned.im)
      : (NZC_SAMPLE_W + 1)'(hist1_turned.im);
  assign quad_q = z_turned.re < 0 ? -(NZC_SAMPLE_W + 1)'(z_turned.re) : (NZC_SAMPLE_W + 1)'(z_turned.re);
  assign use_i = !lock || {rail_i_re, 1'b0} >= {quad_i[NZC_SAMPLE_W], quad_i};
  assign use_q = !lock || {rail_q_im, 1'b0} >= {quad_q[NZC_SAMPLE_W], quad_q};
  assign detect_re = (use_i ? (NZC_SAMPLE_W + 2)'(rail_i_re) : '0) + (use_q ? (NZC_SAMPLE_W + 2)'(rail_q_im) : '0);
  assign detect_im = (use_i ? (NZC_SAMPLE_W + 2)'(rail_i_im) : '0) - (use_q ? (NZC_SAMPLE_W + 2)'(rail_q_re) : '0);

  always_ff @(posedge clk) begin
    if (oqpsk && sample_valid_s6 && !sample_sym_s6) begin
      detect_s6.re <= NZC_SAMPLE_W'(detect_re >>> 2);
      detect_s6.im <= NZC_SAMPLE_W'(detect_im >>> 2);
    end
  end

  // angle of the detector vector, in step with the angle of the realigned symbol
  nzc_carrier_cordic u_detect_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (oqpsk && sample_valid_s6 && sample_sym_s6),
      .in_sample(detect_s6),
      .out_valid(unused_detect_valid),
      .out_angle(detect_angle)
  );

  // fourth-power angle of the block frequency estimate
  logic unused_quad_valid;

  nzc_carrier_quad u_quad (
      .clk            (clk),
      .rst_n          (rst_n),
      .oqpsk          (oqpsk),
      .sample_valid_s6(sample_valid_s6),
      .sample_sym_s6  (sample_sym_s6),
      .z_s6           (z_s6),
      .angle_valid    (unused_quad_valid),
      .angle          (quad_angle)
  );

  // a quarter turn of the job's last symbol centre lands after the capture, so the saved history
  // takes it while it is in flight
  assign quarter_flight = |quarter_pending_q;
  assign back_flight = |back_pending_q;
  assign save_history = '{
          swap: swap_q,
          d511_im: quarter_flight ? (back_flight ? hist1_q.re : ~hist1_q.re) : hist1_q.im,
          d511_re: quarter_flight ? (back_flight ? ~hist1_q.im : hist1_q.im) : hist1_q.re,
          d510_re: quarter_flight ? (back_flight ? ~hist2_q.im : hist2_q.im) : hist2_q.re,
          default: '0
      };
  assign save_word = oqpsk ? NZC_CTX_WORD_W'(save_history) : '0;

  // stage 7: rail differences and the lock metric, the metric at every symbol centre
  assign centre = oqpsk && sample_valid_s6 && sample_sym_s6;
  assign take = centre && position_q >= FIRST_ERROR && position_q <= LAST_ERROR;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s7 <= 1'b0;
      valid_s8 <= 1'b0;
      valid_s9 <= 1'b0;
    end else begin
      valid_s7 <= take;
      valid_s8 <= valid_s7;
      valid_s9 <= valid_s8;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      diff_i_s7 <= (NZC_SAMPLE_W + 1)'(hist4_re_q) - (NZC_SAMPLE_W + 1)'(hist2_q.re);
      diff_q_s7 <= (NZC_SAMPLE_W + 1)'(hist3_q.im) - (NZC_SAMPLE_W + 1)'(hist1_q.im);
      mid_i_s7  <= hist3_q.re;
      mid_q_s7  <= hist2_q.im;
    end
  end

  always_ff @(posedge clk) begin
    if (centre) begin
      metric_s7 <= NZC_TIMING_METRIC_W'(magnitude(
          hist2_q.re
      )) - NZC_TIMING_METRIC_W'(magnitude(
          hist3_q.re
      )) + NZC_TIMING_METRIC_W'(magnitude(
          hist1_q.im
      )) - NZC_TIMING_METRIC_W'(magnitude(
          hist2_q.im
      ));
      level_s7 <= LEVEL_W'(magnitude(
          hist2_q.re
      )) + LEVEL_W'(magnitude(
          hist3_q.re
      )) + LEVEL_W'(magnitude(
          hist1_q.im
      )) + LEVEL_W'(magnitude(
          hist2_q.im
      ));
    end
  end

  // stage 8: metric and level of the window of 16 symbol centres ending at position 32 w + 31, from
  // position 3
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_valid_s7 <= 1'b0;
      window_first_s7 <= 1'b0;
      window_last_s7 <= 1'b0;
      window_term_s7 <= 1'b0;
      window_valid_s8 <= 1'b0;
      window_last_s8 <= 1'b0;
      window_sum_q <= '0;
      window_level_q <= '0;
    end else begin
      window_valid_s7 <= centre;
      if (centre) begin
        window_first_s7 <= position_q[4:0] == WINDOW_FIRST;
        window_last_s7  <= position_q[4:0] == WINDOW_LAST;
        window_term_s7  <= position_q >= FIRST_ERROR;
      end
      window_valid_s8 <= window_valid_s7;
      if (window_valid_s7) begin
        window_last_s8 <= window_last_s7;
        window_sum_q <= (window_first_s7 ? '0 : window_sum_q)
            + (window_term_s7 ? WINDOW_SUM_W'(metric_s7) : '0);
        window_level_q <= (window_first_s7 ? '0 : window_level_q)
            + (window_term_s7 ? WINDOW_SUM_W'(level_s7) : '0);
      end
    end
  end

  assign window_end_s8 = window_valid_s8 && window_last_s8;
  // rails clearly crossed, at a level that a signal at the AGC target reaches and a fading one does not
  assign window_margin = -$signed(window_level_q >> TURN_MARGIN);
  assign window_neg_s8 = window_sum_q < window_margin && window_level_q >= WINDOW_SUM_W'({ref_radius, 4'd0});

  // stage 8: products
  always_ff @(posedge clk) begin
    if (valid_s7) begin
      prod_i_s8 <= diff_i_s7 * mid_i_s7;
      prod_q_s8 <= diff_q_s7 * mid_q_s7;
      metric_s8 <= metric_s7;
    end
  end

  // stage 9: rounded sum, saturated to the error format of nzc_timing
  assign round_s8 = (PROD_W - 14)'(((PROD_W + 2)'(prod_i_s8) + (PROD_W + 2)'(prod_q_s8)
      + (PROD_W + 2)'(1 << 15)) >>> 16);
  assign sat_s8 = round_s8 > (PROD_W - 14)'(32767) || round_s8 < -(PROD_W - 14)'(32768);

  always_ff @(posedge clk) begin
    if (valid_s8) begin
      fb_s9.carrier <= carrier;
      fb_s9.err <= sat_s8 ? (round_s8 < 0 ? -16'sd32768 : 16'sd32767) : round_s8[15:0];
      fb_s9.metric <= metric_s8;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_sat <= 1'b0;
    end else begin
      err_sat <= valid_s8 && sat_s8;
    end
  end

  // delay to the fixed arrival, fourteen cycles after the position entered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fb_valid_q <= '0;
    end else begin
      fb_valid_q <= {fb_valid_q[FB_DELAY-2:0], valid_s9};
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s9) begin
      fb_q[0] <= fb_s9;
    end
    for (int stage = 1; stage < FB_DELAY; stage++) begin
      if (fb_valid_q[stage-1]) begin
        fb_q[stage] <= fb_q[stage-1];
      end
    end
  end

  assign carrier_timing_fb_valid = fb_valid_q[FB_DELAY-1];
  assign carrier_timing_fb = fb_q[FB_DELAY-1];

endmodule

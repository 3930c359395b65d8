module nzc_carrier_freq
  import nzc_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               clear,
    input  logic               sym_valid,
    input  logic        [15:0] sym_angle,
    input  logic               quad,
    input  logic               lock,
    input  logic               held,
    input  logic               timing_lock,
    input  logic        [ 1:0] mod_order,
    input  logic        [ 2:0] gear,
    input  logic               cfg_blk_en,
    input  logic        [ 4:0] cfg_kb,
    input  logic        [ 7:0] cfg_min,
    output logic               freq_valid,
    output logic signed [31:0] freq_value,
    output logic               freq_used
);

  localparam int unsigned HIST_DEPTH = 8;
  localparam int unsigned COUNT_W = 9;
  localparam logic [COUNT_W-1:0] BLOCK_LAST = 9'd239;
  localparam int unsigned SUM_W = 24;
  localparam int unsigned POWER_W = 32;
  localparam logic [2:0] GEAR_LAG_TOP = 3'd3;
  localparam logic [COUNT_W-1:0] QUAD_FIRST = 9'd5;

  logic [15:0] hist_q[HIST_DEPTH];
  logic [COUNT_W-1:0] count_q;
  logic [1:0] lag_shift;
  logic settle_shift;
  logic [COUNT_W-1:0] lag;
  logic [COUNT_W-1:0] first;
  logic [15:0] lag_angle;
  logic [15:0] diff;
  logic [15:5] diff_s1;
  logic [9:0] idx_s2;
  logic signed [15:0] cos_value;
  logic signed [15:0] sin_value;
  logic signed [15:0] cos_s3;
  logic signed [15:0] sin_s3;
  logic signed [SUM_W-1:0] sum_re_q;
  logic signed [SUM_W-1:0] sum_im_q;
  logic use_s1;
  logic use_s2;
  logic use_s3;
  logic last_s1;
  logic last_s2;
  logic last_s3;
  logic last_s4;
  logic lock_s1;
  logic held_s1;
  logic lock_s2;
  logic held_s2;
  logic lock_s3;
  logic held_s3;
  logic lock_s4;
  logic held_s4;
  logic estimate_en;
  nzc_cplx_t estimate_in;
  logic angle_valid;
  logic [15:0] angle;
  logic [5:0] corr_shift;
  logic estimate_s5;
  logic estimate_s6;
  logic signed [POWER_W-1:0] wide_re;
  logic signed [POWER_W-1:0] wide_im;
  logic [POWER_W-1:0] square_re_s5;
  logic [POWER_W-1:0] square_im_s5;
  logic [POWER_W-1:0] power_s6;
  logic power_ok;

  // lags 1, 2, 4, 8 and 8 for gears 0 to 4, gear 4 at half the gain
  assign lag_shift = gear > GEAR_LAG_TOP ? 2'd3 : gear[1:0];
  assign settle_shift = gear > GEAR_LAG_TOP;
  assign lag = COUNT_W'(1) << lag_shift;
  assign lag_angle = hist_q[3'((4'd1<<lag_shift)-4'd1)];

  // a fourth-power angle needs no multiplication by M, and its first window of the job arrives with
  // symbol centre 5
  assign diff = quad ? sym_angle - lag_angle : (sym_angle - lag_angle) << mod_order;
  assign first = quad ? lag + QUAD_FIRST : lag;

  // the table index keeps bits 15:6 and rounds on bit 5
  logic [4:0] unused_diff_low;
  assign unused_diff_low = diff[4:0];

  // symbol count and angle history of the job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (clear) begin
      count_q <= '0;
    end else if (sym_valid && count_q != '1) begin
      count_q <= count_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (sym_valid) begin
      hist_q[0] <= sym_angle;
      for (int i = 1; i < HIST_DEPTH; i++) begin
        hist_q[i] <= hist_q[i-1];
      end
    end
  end

  // stage 1: modulation-removed angle difference over the lag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      use_s1  <= 1'b0;
      last_s1 <= 1'b0;
      lock_s1 <= 1'b0;
      held_s1 <= 1'b0;
    end else begin
      use_s1  <= sym_valid && count_q >= first && count_q <= BLOCK_LAST;
      last_s1 <= sym_valid && count_q == BLOCK_LAST;
      lock_s1 <= lock;
      held_s1 <= held;
    end
  end

  always_ff @(posedge clk) begin
    if (sym_valid) begin
      diff_s1 <= diff[15:5];
    end
  end

  // stage 2: rounded table index
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      use_s2  <= 1'b0;
      last_s2 <= 1'b0;
      lock_s2 <= 1'b0;
      held_s2 <= 1'b0;
    end else begin
      use_s2  <= use_s1;
      last_s2 <= last_s1;
      lock_s2 <= lock_s1;
      held_s2 <= held_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (use_s1) begin
      idx_s2 <= diff_s1[15:6] + 10'(diff_s1[5]);
    end
  end

  // stage 3: unit vector of the difference
  nzc_carrier_sincos u_sincos (
      .idx      (idx_s2),
      .cos_value(cos_value),
      .sin_value(sin_value)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      use_s3  <= 1'b0;
      last_s3 <= 1'b0;
      lock_s3 <= 1'b0;
      held_s3 <= 1'b0;
    end else begin
      use_s3  <= use_s2;
      last_s3 <= last_s2;
      lock_s3 <= lock_s2;
      held_s3 <= held_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (use_s2) begin
      cos_s3 <= cos_value;
      sin_s3 <= sin_value;
    end
  end

  // stage 4: block sums
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_re_q <= '0;
      sum_im_q <= '0;
      last_s4  <= 1'b0;
      lock_s4  <= 1'b0;
      held_s4  <= 1'b0;
    end else begin
      if (clear) begin
        sum_re_q <= '0;
        sum_im_q <= '0;
      end else if (use_s3) begin
        sum_re_q <= sum_re_q + SUM_W'(cos_s3);
        sum_im_q <= sum_im_q + SUM_W'(sin_s3);
      end
      last_s4 <= last_s3;
      lock_s4 <= lock_s3;
      held_s4 <= held_s3;
    end
  end

  // angle of the block sum, only while the loop is neither locked nor held
  assign estimate_in = '{re: sum_re_q[SUM_W-1:8], im: sum_im_q[SUM_W-1:8]};
  assign estimate_en = last_s4 && cfg_blk_en && !lock_s4 && !held_s4 && (estimate_in.re != '0
      || estimate_in.im != '0);

  nzc_carrier_cordic u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (estimate_en),
      .in_sample(estimate_in),
      .out_valid(angle_valid),
      .out_angle(angle)
  );

  // power of the block sum, decided long before the angle is ready
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      estimate_s5 <= 1'b0;
      estimate_s6 <= 1'b0;
    end else begin
      estimate_s5 <= estimate_en;
      estimate_s6 <= estimate_s5;
    end
  end

  assign wide_re = POWER_W'(estimate_in.re);
  assign wide_im = POWER_W'(estimate_in.im);

  always_ff @(posedge clk) begin
    if (estimate_en) begin
      square_re_s5 <= wide_re * wide_re;
      square_im_s5 <= wide_im * wide_im;
    end
    if (estimate_s5) begin
      power_s6 <= square_re_s5 + square_im_s5;
    end
  end

  // without timing lock the sum must be twice as long to count
  assign power_ok = power_s6 >= (timing_lock ? {8'd0, cfg_min, 16'd0} : {6'd0, cfg_min, 18'd0});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_used <= 1'b0;
    end else if (clear) begin
      freq_used <= 1'b0;
    end else if (estimate_s6 && power_ok) begin
      freq_used <= 1'b1;
    end
  end

  // frequency step: angle over lag and modulation order, scaled by the gain shift
  assign corr_shift = 6'(mod_order) + 6'(lag_shift) + 6'(settle_shift) + 6'(cfg_kb);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_valid <= 1'b0;
      freq_value <= '0;
    end else begin
      freq_valid <= angle_valid && freq_used;
      if (angle_valid) begin
        freq_value <= (32'(signed'(angle)) <<< 16) >>> corr_shift;
      end
    end
  end

endmodule

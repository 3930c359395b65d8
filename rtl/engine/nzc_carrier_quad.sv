module nzc_carrier_quad
  import nzc_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             oqpsk,
    input  logic             sample_valid_s6,
    input  logic             sample_sym_s6,
    input  nzc_cplx_t        z_s6,
    output logic             angle_valid,
    output logic      [15:0] angle
);

  localparam int unsigned PROD_W = 2 * NZC_SAMPLE_W;
  localparam int unsigned SQUARE_W = 18;
  localparam int unsigned FOURTH_W = 34;
  localparam int unsigned PAIR_W = FOURTH_W + 1;
  localparam int unsigned WINDOW_W = PAIR_W + 1;
  localparam int unsigned TOP_W = 6;
  localparam int unsigned LEFT = 14;
  localparam int unsigned WIDE_W = WINDOW_W + LEFT;

  logic step;

  // stage 1: products of the sample
  logic signed [PROD_W-1:0] re_re_q;
  logic signed [PROD_W-1:0] im_im_q;
  logic signed [PROD_W-1:0] re_im_q;

  // stage 2: square, rounded
  logic signed [PROD_W:0] square_re_full;
  logic signed [PROD_W:0] square_im_full;
  logic signed [SQUARE_W-1:0] square_re_q;
  logic signed [SQUARE_W-1:0] square_im_q;

  // stage 3: products of the square
  logic signed [2*SQUARE_W-1:0] sq_re_re_q;
  logic signed [2*SQUARE_W-1:0] sq_im_im_q;
  logic signed [2*SQUARE_W-1:0] sq_re_im_q;

  // stage 4: fourth power, and that of the even sample of the pair
  logic signed [FOURTH_W-1:0] fourth_re_q;
  logic signed [FOURTH_W-1:0] fourth_im_q;
  logic signed [FOURTH_W-1:0] even_re_q;
  logic signed [FOURTH_W-1:0] even_im_q;

  // stage 5: pair sum, and the pair before it
  logic signed [PAIR_W-1:0] pair_re_q;
  logic signed [PAIR_W-1:0] pair_im_q;
  logic signed [PAIR_W-1:0] last_re_q;
  logic signed [PAIR_W-1:0] last_im_q;

  // stage 6: window of two pairs
  logic signed [WINDOW_W-1:0] window_re_q;
  logic signed [WINDOW_W-1:0] window_im_q;

  // stage 7: top bit that differs from the sign
  logic [WINDOW_W-2:0] window_bits;
  logic [TOP_W-1:0] window_top;
  logic signed [WINDOW_W-1:0] norm_re_q;
  logic signed [WINDOW_W-1:0] norm_im_q;
  logic [TOP_W-1:0] norm_top_q;

  // stage 8: normalized sum
  logic signed [WIDE_W-1:0] wide_re;
  logic signed [WIDE_W-1:0] wide_im;
  nzc_cplx_t sum_q;

  // every stage moves with the samples, so the CORDIC input lags them by a fixed number of positions
  assign step = oqpsk && sample_valid_s6;

  always_ff @(posedge clk) begin
    if (step) begin
      re_re_q <= z_s6.re * z_s6.re;
      im_im_q <= z_s6.im * z_s6.im;
      re_im_q <= z_s6.re * z_s6.im;
    end
  end

  assign square_re_full = (PROD_W + 1)'(re_re_q) - (PROD_W + 1)'(im_im_q) + (PROD_W + 1)'(1 << 14);
  assign square_im_full = (PROD_W + 1)'(re_im_q) + (PROD_W + 1)'(1 << 13);

  always_ff @(posedge clk) begin
    if (step) begin
      square_re_q <= SQUARE_W'(square_re_full >>> 15);
      square_im_q <= SQUARE_W'(square_im_full >>> 14);
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      sq_re_re_q <= square_re_q * square_re_q;
      sq_im_im_q <= square_im_q * square_im_q;
      sq_re_im_q <= square_re_q * square_im_q;
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      fourth_re_q <= FOURTH_W'(sq_re_re_q - sq_im_im_q);
      fourth_im_q <= FOURTH_W'(sq_re_im_q <<< 1);
    end
  end

  // stage 4 holds the sample four positions back, which has the parity of the sample entering
  always_ff @(posedge clk) begin
    if (step && !sample_sym_s6) begin
      even_re_q <= fourth_re_q;
      even_im_q <= fourth_im_q;
    end
  end

  always_ff @(posedge clk) begin
    if (step && sample_sym_s6) begin
      pair_re_q <= PAIR_W'(fourth_re_q) + PAIR_W'(even_re_q);
      pair_im_q <= PAIR_W'(fourth_im_q) + PAIR_W'(even_im_q);
      last_re_q <= pair_re_q;
      last_im_q <= pair_im_q;
    end
  end

  // an even position enters after each pair
  always_ff @(posedge clk) begin
    if (step && !sample_sym_s6) begin
      window_re_q <= WINDOW_W'(pair_re_q) + WINDOW_W'(last_re_q);
      window_im_q <= WINDOW_W'(pair_im_q) + WINDOW_W'(last_im_q);
    end
  end

  assign window_bits = (window_re_q[WINDOW_W-2:0] ^ {(WINDOW_W - 1) {window_re_q[WINDOW_W-1]}})
      | (window_im_q[WINDOW_W-2:0] ^ {(WINDOW_W - 1) {window_im_q[WINDOW_W-1]}});

  always_comb begin
    window_top = '0;
    for (int i = 0; i < WINDOW_W - 1; i++) begin
      if (window_bits[i]) begin
        window_top = TOP_W'(i);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      norm_re_q  <= window_re_q;
      norm_im_q  <= window_im_q;
      norm_top_q <= window_top;
    end
  end

  // the top bit lands on bit 14, whatever the level of the carrier
  assign wide_re = $signed({norm_re_q, LEFT'(0)}) >>> norm_top_q;
  assign wide_im = $signed({norm_im_q, LEFT'(0)}) >>> norm_top_q;

  // the shifted value fits in 16 bits
  logic unused_wide_top;
  assign unused_wide_top = ^{wide_re[WIDE_W-1:NZC_SAMPLE_W], wide_im[WIDE_W-1:NZC_SAMPLE_W]};

  always_ff @(posedge clk) begin
    if (step) begin
      sum_q.re <= wide_re[NZC_SAMPLE_W-1:0];
      sum_q.im <= wide_im[NZC_SAMPLE_W-1:0];
    end
  end

  // angle of the window ending at pair j, in step with the symbol centre at position 2 j + 9
  nzc_carrier_cordic u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (step && sample_sym_s6),
      .in_sample(sum_q),
      .out_valid(angle_valid),
      .out_angle(angle)
  );

endmodule

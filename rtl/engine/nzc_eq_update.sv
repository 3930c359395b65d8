module nzc_eq_update
  import nzc_pkg::*;
#(
    parameter int unsigned TAP_W = 21
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        slot_valid,
    input  logic                                        slot_hold,
    input  nzc_cplx_t                                   slot_err,
    input  logic      [            4:0]                 slot_shift,
    input  logic                                        slot_counted,
    input  nzc_cplx_t [NZC_EQ_TAPS-1:0]                 slot_window,
    input  logic                                        flush,
    input  logic                                        taps_set,
    input  logic      [NZC_EQ_TAPS-1:0][1:0][TAP_W-1:0] taps_set_value,
    output logic      [NZC_EQ_TAPS-1:0][1:0][TAP_W-1:0] taps,
    output logic                                        taps_clamped,
    output logic                                        power_valid,
    output logic      [           23:0]                 power
);

  localparam int unsigned TAPS = NZC_EQ_TAPS;
  localparam int unsigned PROD_W = 32;
  localparam int unsigned SUM_W = 34;
  localparam int unsigned STEP_W = 23;
  localparam logic signed [TAP_W:0] TAP_MAX = (TAP_W + 1)'((1 << (TAP_W - 1)) - 1);
  localparam logic signed [TAP_W:0] TAP_MIN = -(TAP_W + 1)'(1 << (TAP_W - 1));
  localparam logic signed [SUM_W-1:0] STEP_MAX = SUM_W'((1 << (STEP_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] STEP_MIN = -SUM_W'(1 << (STEP_W - 1));

  // stage 2: products
  logic valid2_q;
  logic hold2_q;
  logic counted2_q;
  logic [4:0] shift2_q;
  nzc_cplx_t err2_q;
  nzc_cplx_t window2_q[TAPS];
  logic signed [PROD_W-1:0] prod_q[TAPS][4];
  logic [30:0] err_square_q[2];

  // stage 3: sums
  logic valid3_q;
  logic hold3_q;
  logic counted3_q;
  logic [4:0] shift3_q;
  logic signed [PROD_W:0] grad_re_q[TAPS];
  logic signed [PROD_W:0] grad_im_q[TAPS];
  logic [31:0] err_power_q;

  // stage 4: rounding half
  logic valid4_q;
  logic hold4_q;
  logic counted4_q;
  logic [4:0] shift4_q;
  logic signed [SUM_W-1:0] half_value;
  logic signed [SUM_W-1:0] round_re_q[TAPS];
  logic signed [SUM_W-1:0] round_im_q[TAPS];

  // stage 5: shift and clamp
  logic valid5_q;
  logic hold5_q;
  logic [4:0] shift5_q;
  logic signed [STEP_W-1:0] step_re_q[TAPS];
  logic signed [STEP_W-1:0] step_im_q[TAPS];

  // stage 6: tap add
  logic valid6_q;
  logic signed [TAP_W+2:0] next_re[TAPS];
  logic signed [TAP_W+2:0] next_im[TAPS];
  logic [TAPS-1:0] clamp_re;
  logic [TAPS-1:0] clamp_im;
  logic [TAPS-1:0][1:0][TAP_W-1:0] taps_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid2_q <= 1'b0;
      valid3_q <= 1'b0;
      valid4_q <= 1'b0;
      valid5_q <= 1'b0;
      valid6_q <= 1'b0;
    end else if (flush) begin
      valid2_q <= 1'b0;
      valid3_q <= 1'b0;
      valid4_q <= 1'b0;
      valid5_q <= 1'b0;
      valid6_q <= 1'b0;
    end else begin
      valid2_q <= slot_valid;
      valid3_q <= valid2_q;
      valid4_q <= valid3_q;
      valid5_q <= valid4_q;
      valid6_q <= valid5_q && !hold5_q;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_valid) begin
      hold2_q <= slot_hold;
      counted2_q <= slot_counted;
      shift2_q <= slot_shift;
      err2_q <= slot_err;
      for (int j = 0; j < TAPS; j++) begin
        window2_q[j] <= slot_window[j];
      end
    end
  end

  // error times the conjugate of the regressor
  always_ff @(posedge clk) begin
    if (valid2_q) begin
      hold3_q <= hold2_q;
      counted3_q <= counted2_q;
      shift3_q <= shift2_q;
      for (int j = 0; j < TAPS; j++) begin
        prod_q[j][0] <= err2_q.re * window2_q[j].re;
        prod_q[j][1] <= err2_q.im * window2_q[j].im;
        prod_q[j][2] <= err2_q.im * window2_q[j].re;
        prod_q[j][3] <= err2_q.re * window2_q[j].im;
      end
      err_square_q[0] <= 31'(err2_q.re * err2_q.re);
      err_square_q[1] <= 31'(err2_q.im * err2_q.im);
    end
  end

  always_ff @(posedge clk) begin
    if (valid3_q) begin
      hold4_q <= hold3_q;
      counted4_q <= counted3_q;
      shift4_q <= shift3_q;
      for (int j = 0; j < TAPS; j++) begin
        grad_re_q[j] <= (PROD_W + 1)'(prod_q[j][0]) + (PROD_W + 1)'(prod_q[j][1]);
        grad_im_q[j] <= (PROD_W + 1)'(prod_q[j][2]) - (PROD_W + 1)'(prod_q[j][3]);
      end
      err_power_q <= 32'(err_square_q[0]) + 32'(err_square_q[1]);
    end
  end

  assign half_value = shift4_q == '0 ? '0 : SUM_W'(1) <<< (shift4_q - 5'd1);

  always_ff @(posedge clk) begin
    if (valid4_q) begin
      hold5_q  <= hold4_q;
      shift5_q <= shift4_q;
      for (int j = 0; j < TAPS; j++) begin
        round_re_q[j] <= SUM_W'(grad_re_q[j]) + half_value;
        round_im_q[j] <= SUM_W'(grad_im_q[j]) + half_value;
      end
    end
  end

  logic [7:0] unused_power_low;
  assign unused_power_low = err_power_q[7:0];
  assign power_valid = valid4_q && counted4_q;
  assign power = err_power_q[31:8];

  // the step is clamped to 23 bits, which saturates the tap and flags the clamp exactly as the full step would
  always_ff @(posedge clk) begin
    if (valid5_q) begin
      for (int j = 0; j < TAPS; j++) begin
        logic signed [SUM_W-1:0] shifted_re;
        logic signed [SUM_W-1:0] shifted_im;
        shifted_re = round_re_q[j] >>> shift5_q;
        shifted_im = round_im_q[j] >>> shift5_q;
        step_re_q[j] <= shifted_re > STEP_MAX ? STEP_MAX[STEP_W-1:0]
            : (shifted_re < STEP_MIN ? STEP_MIN[STEP_W-1:0] : shifted_re[STEP_W-1:0]);
        step_im_q[j] <= shifted_im > STEP_MAX ? STEP_MAX[STEP_W-1:0]
            : (shifted_im < STEP_MIN ? STEP_MIN[STEP_W-1:0] : shifted_im[STEP_W-1:0]);
      end
    end
  end

  always_comb begin
    for (int j = 0; j < TAPS; j++) begin
      next_re[j]  = (TAP_W + 3)'($signed(taps_q[j][0])) + (TAP_W + 3)'(step_re_q[j]);
      next_im[j]  = (TAP_W + 3)'($signed(taps_q[j][1])) + (TAP_W + 3)'(step_im_q[j]);
      clamp_re[j] = next_re[j] > (TAP_W + 3)'(TAP_MAX) || next_re[j] < (TAP_W + 3)'(TAP_MIN);
      clamp_im[j] = next_im[j] > (TAP_W + 3)'(TAP_MAX) || next_im[j] < (TAP_W + 3)'(TAP_MIN);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taps_q <= '0;
    end else if (taps_set) begin
      taps_q <= taps_set_value;
    end else if (valid6_q) begin
      for (int j = 0; j < TAPS; j++) begin
        taps_q[j][0] <= clamp_re[j] ? (next_re[j] < 0 ? TAP_MIN[TAP_W-1:0] : TAP_MAX[TAP_W-1:0])
            : next_re[j][TAP_W-1:0];
        taps_q[j][1] <= clamp_im[j] ? (next_im[j] < 0 ? TAP_MIN[TAP_W-1:0] : TAP_MAX[TAP_W-1:0])
            : next_im[j][TAP_W-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taps_clamped <= 1'b0;
    end else begin
      taps_clamped <= valid6_q && !taps_set && (|clamp_re || |clamp_im);
    end
  end

  assign taps = taps_q;

endmodule

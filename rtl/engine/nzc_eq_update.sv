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
    input  logic      [            3:0]                 leak_shift,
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
  localparam int unsigned DELTA_W = STEP_W + 1;
  localparam int unsigned NEXT_W = TAP_W + 4;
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

  // stage 4: shift and clamp
  logic valid4_q;
  logic hold4_q;
  logic counted4_q;
  logic [4:0] shift4_q;

  // stage 5: leak
  logic valid5_q;
  logic hold5_q;
  logic signed [STEP_W-1:0] step_re_q[TAPS];
  logic signed [STEP_W-1:0] step_im_q[TAPS];
  logic [TAPS-1:0] round_re_q;
  logic [TAPS-1:0] round_im_q;
  logic leak_on;
  logic [TAP_W-1:0] leak_value;
  logic leak_round;
  logic [DELTA_W-1:0] leak_operand;
  logic leak_carry;

  // stage 6: tap add
  logic valid6_q;
  logic signed [DELTA_W-1:0] delta_re_q[TAPS];
  logic signed [DELTA_W-1:0] delta_im_q[TAPS];
  logic [TAPS-1:0] carry_re_q;
  logic [TAPS-1:0] carry_im_q;
  logic signed [NEXT_W-1:0] next_re[TAPS];
  logic signed [NEXT_W-1:0] next_im[TAPS];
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

  logic [7:0] unused_power_low;
  assign unused_power_low = err_power_q[7:0];
  assign power_valid = valid4_q && counted4_q;
  assign power = err_power_q[31:8];

  // the step is clamped to 23 bits, which saturates the tap and flags the clamp exactly as the full step would
  // the rounding half is added as the bit below the shift, the carry into the tap add
  always_ff @(posedge clk) begin
    if (valid4_q) begin
      hold5_q <= hold4_q;
      for (int j = 0; j < TAPS; j++) begin
        logic signed [PROD_W:0] shifted_re;
        logic signed [PROD_W:0] shifted_im;
        shifted_re = grad_re_q[j] >>> shift4_q;
        shifted_im = grad_im_q[j] >>> shift4_q;
        step_re_q[j] <= shifted_re > (PROD_W + 1)'(STEP_MAX) ? STEP_MAX[STEP_W-1:0]
            : (shifted_re < (PROD_W + 1)'(STEP_MIN) ? STEP_MIN[STEP_W-1:0] : shifted_re[STEP_W-1:0]);
        step_im_q[j] <= shifted_im > (PROD_W + 1)'(STEP_MAX) ? STEP_MAX[STEP_W-1:0]
            : (shifted_im < (PROD_W + 1)'(STEP_MIN) ? STEP_MIN[STEP_W-1:0] : shifted_im[STEP_W-1:0]);
        round_re_q[j] <= shift4_q != '0 && grad_re_q[j][6'(shift4_q)-6'd1];
        round_im_q[j] <= shift4_q != '0 && grad_im_q[j][6'(shift4_q)-6'd1];
      end
    end
  end

  // leak of the centre tap's imaginary rail, from the taps two cycles before the tap add
  assign leak_on = leak_shift != '0;
  assign leak_value = $signed(taps_q[NZC_EQ_CENTRE][1]) >>> leak_shift;
  assign leak_round = taps_q[NZC_EQ_CENTRE][1][5'(leak_shift)-5'd1];

  // minus the rounded leak, as its complement plus the inverted rounding bit
  assign leak_operand = leak_on ? ~DELTA_W'($signed(leak_value)) : '0;
  assign leak_carry = leak_on && !leak_round;

  always_ff @(posedge clk) begin
    if (valid5_q) begin
      for (int j = 0; j < TAPS; j++) begin
        delta_re_q[j] <= DELTA_W'(step_re_q[j]);
        delta_im_q[j] <= DELTA_W'(step_im_q[j]);
      end
      delta_im_q[NZC_EQ_CENTRE] <= DELTA_W'(step_im_q[NZC_EQ_CENTRE]) + leak_operand + DELTA_W'(leak_carry);
      carry_re_q <= round_re_q;
      carry_im_q <= round_im_q;
    end
  end

  always_comb begin
    for (int j = 0; j < TAPS; j++) begin
      next_re[j] = NEXT_W'($signed(taps_q[j][0])) + NEXT_W'(delta_re_q[j]) + NEXT_W'(carry_re_q[j]);
      next_im[j] = NEXT_W'($signed(taps_q[j][1])) + NEXT_W'(delta_im_q[j]) + NEXT_W'(carry_im_q[j]);
      clamp_re[j] = next_re[j] > NEXT_W'(TAP_MAX) || next_re[j] < NEXT_W'(TAP_MIN);
      clamp_im[j] = next_im[j] > NEXT_W'(TAP_MAX) || next_im[j] < NEXT_W'(TAP_MIN);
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

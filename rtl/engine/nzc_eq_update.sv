module nzc_eq_update
  import nzc_pkg::*;
#(
    parameter int unsigned TAPS  = NZC_EQ_TAPS,
    parameter int unsigned TAP_W = 21
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 slot_valid,
    input  logic                                 slot_hold,
    input  nzc_cplx_t                            slot_err,
    input  logic      [     4:0]                 slot_shift,
    input  logic      [     3:0]                 leak_shift,
    input  logic                                 slot_counted,
    input  nzc_cplx_t [TAPS-1:0]                 slot_window,
    input  logic                                 flush,
    input  logic                                 taps_set,
    input  logic      [TAPS-1:0][1:0][TAP_W-1:0] taps_set_value,
    output logic      [TAPS-1:0][1:0][TAP_W-1:0] taps,
    output logic                                 taps_clamped,
    output logic                                 power_valid,
    output logic      [    23:0]                 power
);

  localparam int unsigned PROD_W = 32;
  localparam int unsigned SUM_W = 34;
  localparam int unsigned STEP_W = 23;
  localparam int unsigned DELTA_W = STEP_W + 1;
  localparam int unsigned NEXT_W = TAP_W + 4;
  localparam logic signed [TAP_W:0] TAP_MAX = (TAP_W + 1)'((1 << (TAP_W - 1)) - 1);
  localparam logic signed [TAP_W:0] TAP_MIN = -(TAP_W + 1)'(1 << (TAP_W - 1));
  localparam logic signed [SUM_W-1:0] STEP_MAX = SUM_W'((1 << (STEP_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] STEP_MIN = -SUM_W'(1 << (STEP_W - 1));

  // every slot takes two cycles: the imaginary gradient first, then the real one
  typedef struct packed {
    logic imag_part;
    logic real_part;
  } phase_t;

  // stage 2: operands
  phase_t phase2_q;
  logic hold2_q;
  logic counted2_q;
  logic [4:0] shift2_q;
  logic signed [15:0] operand_q[2];
  nzc_cplx_t window2_q[TAPS];
  logic [30:0] err_square_q[2];

  // stage 3: products
  phase_t phase3_q;
  logic hold3_q;
  logic counted3_q;
  logic [4:0] shift3_q;
  logic signed [PROD_W-1:0] prod_q[TAPS][2];
  logic [31:0] err_power_q;

  // stage 4: sums
  phase_t phase4_q;
  logic hold4_q;
  logic counted4_q;
  logic [4:0] shift4_q;
  logic signed [PROD_W:0] grad_q[TAPS];

  // stage 5: shift and clamp
  phase_t phase5_q;
  logic hold5_q;
  logic signed [STEP_W-1:0] step_q[TAPS];
  logic [TAPS-1:0] round_q;

  // stage 6: leak on the imaginary steps
  logic leak_on;
  logic [TAP_W-1:0] leak_value;
  logic leak_round;
  logic [DELTA_W-1:0] leak_operand;
  logic leak_carry;
  logic signed [DELTA_W-1:0] delta_im_q[TAPS];
  logic [TAPS-1:0] carry_im_q;

  // tap add, with the real steps straight from stage 5
  logic tap_add;
  logic signed [NEXT_W-1:0] next_re[TAPS];
  logic signed [NEXT_W-1:0] next_im[TAPS];
  logic [TAPS-1:0] clamp_re;
  logic [TAPS-1:0] clamp_im;
  logic [TAPS-1:0][1:0][TAP_W-1:0] taps_q;

  // the leak acts on the centre tap
  if (TAPS <= NZC_EQ_CENTRE) begin : g_check
    $error("nzc_eq_update: unsupported tap count %0d", TAPS);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase2_q <= '0;
      phase3_q <= '0;
      phase4_q <= '0;
      phase5_q <= '0;
    end else if (flush) begin
      phase2_q <= '0;
      phase3_q <= '0;
      phase4_q <= '0;
      phase5_q <= '0;
    end else begin
      phase2_q <= '{imag_part: slot_valid, real_part: phase2_q.imag_part};
      phase3_q <= phase2_q;
      phase4_q <= phase3_q;
      phase5_q <= phase4_q;
    end
  end

  // the imaginary phase multiplies (e.im, e.re) by (x.re, x.im), the real phase swaps the error rails
  always_ff @(posedge clk) begin
    if (slot_valid) begin
      hold2_q <= slot_hold;
      counted2_q <= slot_counted;
      shift2_q <= slot_shift;
      operand_q[0] <= slot_err.im;
      operand_q[1] <= slot_err.re;
      for (int j = 0; j < TAPS; j++) begin
        window2_q[j] <= slot_window[j];
      end
    end else if (phase2_q.imag_part) begin
      operand_q[0] <= operand_q[1];
      operand_q[1] <= operand_q[0];
    end
  end

  // error times the conjugate of the regressor, one rail of the gradient a cycle
  always_ff @(posedge clk) begin
    if (phase2_q.imag_part || phase2_q.real_part) begin
      hold3_q <= hold2_q;
      counted3_q <= counted2_q;
      shift3_q <= shift2_q;
      for (int j = 0; j < TAPS; j++) begin
        prod_q[j][0] <= operand_q[0] * window2_q[j].re;
        prod_q[j][1] <= operand_q[1] * window2_q[j].im;
      end
    end
    if (phase2_q.imag_part) begin
      err_square_q[0] <= 31'(operand_q[1] * operand_q[1]);
      err_square_q[1] <= 31'(operand_q[0] * operand_q[0]);
    end
  end

  always_ff @(posedge clk) begin
    if (phase3_q.imag_part || phase3_q.real_part) begin
      hold4_q <= hold3_q;
      counted4_q <= counted3_q;
      shift4_q <= shift3_q;
      for (int j = 0; j < TAPS; j++) begin
        grad_q[j] <= phase3_q.imag_part ? (PROD_W + 1)'(prod_q[j][0]) - (PROD_W + 1)'(prod_q[j][1])
            : (PROD_W + 1)'(prod_q[j][0]) + (PROD_W + 1)'(prod_q[j][1]);
      end
    end
    if (phase3_q.imag_part) begin
      err_power_q <= 32'(err_square_q[0]) + 32'(err_square_q[1]);
    end
  end

  logic [7:0] unused_power_low;
  assign unused_power_low = err_power_q[7:0];
  assign power_valid = phase4_q.imag_part && counted4_q;
  assign power = err_power_q[31:8];

  // the step is clamped to 23 bits, which saturates the tap and flags the clamp exactly as the full step would
  // the rounding half is added as the bit below the shift, the carry into the tap add
  always_ff @(posedge clk) begin
    if (phase4_q.imag_part || phase4_q.real_part) begin
      hold5_q <= hold4_q;
      for (int j = 0; j < TAPS; j++) begin
        logic signed [PROD_W:0] shifted;
        shifted = grad_q[j] >>> shift4_q;
        step_q[j] <= shifted > (PROD_W + 1)'(STEP_MAX) ? STEP_MAX[STEP_W-1:0]
            : (shifted < (PROD_W + 1)'(STEP_MIN) ? STEP_MIN[STEP_W-1:0] : shifted[STEP_W-1:0]);
        round_q[j] <= shift4_q != '0 && grad_q[j][6'(shift4_q)-6'd1];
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
    if (phase5_q.imag_part) begin
      for (int j = 0; j < TAPS; j++) begin
        delta_im_q[j] <= DELTA_W'(step_q[j]);
      end
      delta_im_q[NZC_EQ_CENTRE] <= DELTA_W'(step_q[NZC_EQ_CENTRE]) + leak_operand + DELTA_W'(leak_carry);
      carry_im_q <= round_q;
    end
  end

  assign tap_add = phase5_q.real_part && !hold5_q;

  always_comb begin
    for (int j = 0; j < TAPS; j++) begin
      next_re[j] = NEXT_W'($signed(taps_q[j][0])) + NEXT_W'(step_q[j]) + NEXT_W'(round_q[j]);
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
    end else if (tap_add) begin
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
      taps_clamped <= tap_add && !taps_set && (|clamp_re || |clamp_im);
    end
  end

  assign taps = taps_q;

endmodule

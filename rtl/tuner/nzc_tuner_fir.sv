module nzc_tuner_fir
  import nzc_pkg::*;
  import nzc_tuner_coef_pkg::*;
#(
    localparam int unsigned MIX_W  = 18,
    localparam int unsigned DATA_W = 20
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     run,
    input  logic                     flush,
    input  logic                     mixer_fir_valid,
    input  logic                     mixer_fir_odd,
    input  logic                     mixer_fir_gap,
    input  logic                     mixer_fir_ovr,
    input  logic signed [ MIX_W-1:0] mixer_fir_re0,
    input  logic signed [ MIX_W-1:0] mixer_fir_im0,
    input  logic signed [ MIX_W-1:0] mixer_fir_re1,
    input  logic signed [ MIX_W-1:0] mixer_fir_im1,
    output logic                     fir_hb_valid_s7,
    output logic                     fir_hb_gap_s7,
    output logic                     fir_hb_ovr_s7,
    output logic signed [DATA_W-1:0] fir_hb_re_s7,
    output logic signed [DATA_W-1:0] fir_hb_im_s7
);

  localparam int unsigned TAPS = NZC_TUNER_FIR_TAPS;
  localparam int unsigned PAIRS = TAPS / 2;
  localparam int unsigned PRE_W = MIX_W + 1;
  localparam int unsigned ACC_W = 36;
  localparam int unsigned OUT_SHIFT = NZC_TUNER_FIR_FRAC - 2;
  localparam logic signed [ACC_W-1:0] OUT_ROUND = ACC_W'(1) <<< (OUT_SHIFT - 1);
  localparam int unsigned STAGES = 7;
  localparam int unsigned COEF_BITS = NZC_TUNER_FIR_FRAC + 1;

  function automatic int unsigned magnitude(input int value);
    return (value < 0) ? -value : value;
  endfunction

  // digit of the non-adjacent form of a tap, -1, 0 or +1, so a product needs the fewest adds
  function automatic int naf_digit(input int value, input int position);
    int rest;
    int digit;
    rest  = value;
    digit = 0;
    for (int i = 0; i <= position; i++) begin
      if (rest % 2 != 0) begin
        digit = 2 - (((rest % 4) + 4) % 4);
        rest  = rest - digit;
      end else begin
        digit = 0;
      end
      rest = rest / 2;
    end
    return digit;
  endfunction

  logic signed [MIX_W-1:0] line_re_q[TAPS];
  logic signed [MIX_W-1:0] line_im_q[TAPS];
  logic go_q;
  logic go_gap_q;
  logic go_ovr_q;
  logic even_gap_q;
  logic even_ovr_q;

  logic [STAGES-1:1] valid_q;
  logic [STAGES-1:1] gap_q;
  logic [STAGES-1:1] ovr_q;

  logic signed [PRE_W-1:0] pre_re_s1[PAIRS];
  logic signed [PRE_W-1:0] pre_im_s1[PAIRS];
  logic signed [PRE_W-1:0] operand[PAIRS];
  logic signed [ACC_W-1:0] product[PAIRS];
  logic signed [ACC_W-1:0] product_s2[PAIRS];
  logic signed [ACC_W-1:0] sum6_s3[6];
  logic signed [ACC_W-1:0] sum3_s4[3];
  logic signed [ACC_W-1:0] sum2_s5[2];
  logic signed [ACC_W-1:0] sum;
  logic signed [ACC_W-1:0] rounded;
  logic signed [DATA_W-1:0] result_re_s6;

  // delay line, newest sample at index 0
  always_ff @(posedge clk) begin
    if (flush) begin
      for (int t = 0; t < TAPS; t++) begin
        line_re_q[t] <= '0;
        line_im_q[t] <= '0;
      end
    end else if (run && mixer_fir_valid) begin
      line_re_q[0] <= mixer_fir_re1;
      line_im_q[0] <= mixer_fir_im1;
      line_re_q[1] <= mixer_fir_re0;
      line_im_q[1] <= mixer_fir_im0;
      for (int t = 2; t < TAPS; t++) begin
        line_re_q[t] <= line_re_q[t-2];
        line_im_q[t] <= line_im_q[t-2];
      end
    end
  end

  // an odd beat completes one output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      go_q <= 1'b0;
      go_gap_q <= 1'b0;
      go_ovr_q <= 1'b0;
      even_gap_q <= 1'b0;
      even_ovr_q <= 1'b0;
    end else if (flush) begin
      go_q <= 1'b0;
      go_gap_q <= 1'b0;
      go_ovr_q <= 1'b0;
      even_gap_q <= 1'b0;
      even_ovr_q <= 1'b0;
    end else if (run) begin
      go_q <= mixer_fir_valid && mixer_fir_odd;
      if (mixer_fir_valid && !mixer_fir_odd) begin
        even_gap_q <= mixer_fir_gap;
        even_ovr_q <= mixer_fir_ovr;
      end
      if (mixer_fir_valid && mixer_fir_odd) begin
        go_gap_q <= even_gap_q || mixer_fir_gap;
        go_ovr_q <= even_ovr_q || mixer_fir_ovr;
      end
    end
  end

  // control pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      gap_q   <= '0;
      ovr_q   <= '0;
    end else if (flush) begin
      valid_q <= '0;
      gap_q   <= '0;
      ovr_q   <= '0;
    end else if (run) begin
      valid_q <= {valid_q[STAGES-2:1], go_q};
      gap_q   <= {gap_q[STAGES-2:1], go_gap_q};
      ovr_q   <= {ovr_q[STAGES-2:1], go_ovr_q};
    end
  end

  // symmetric pre-add
  always_ff @(posedge clk) begin
    if (run && go_q) begin
      for (int t = 0; t < PAIRS; t++) begin
        pre_re_s1[t] <= PRE_W'(line_re_q[t]) + PRE_W'(line_re_q[TAPS-1-t]);
        pre_im_s1[t] <= PRE_W'(line_im_q[t]) + PRE_W'(line_im_q[TAPS-1-t]);
      end
    end
  end

  // one product set for both rails: I in the cycle after the pre-add, Q in the cycle after that
  always_comb begin
    for (int t = 0; t < PAIRS; t++) begin
      operand[t] = valid_q[1] ? pre_re_s1[t] : pre_im_s1[t];
    end
  end

  // shift-and-add products, each only as wide as its tap needs
  for (genvar t = 0; t < PAIRS; t++) begin : g_tap
    localparam int COEF = int'(NZC_TUNER_FIR[t]);
    localparam int unsigned TERM_W = PRE_W + $clog2(magnitude(COEF) + 1);

    logic signed [TERM_W-1:0] term;

    always_comb begin
      term = '0;
      for (int b = 0; b < COEF_BITS; b++) begin
        if (naf_digit(COEF, b) > 0) begin
          term = term + (TERM_W'(operand[t]) <<< b);
        end else if (naf_digit(COEF, b) < 0) begin
          term = term - (TERM_W'(operand[t]) <<< b);
        end
      end
    end

    assign product[t] = ACC_W'(term);
  end

  always_ff @(posedge clk) begin
    if (run && (valid_q[1] || valid_q[2])) begin
      for (int t = 0; t < PAIRS; t++) product_s2[t] <= product[t];
    end
  end

  // adder tree, Q one cycle behind I
  always_ff @(posedge clk) begin
    if (run && (valid_q[2] || valid_q[3])) begin
      for (int t = 0; t < 6; t++) sum6_s3[t] <= product_s2[2*t] + product_s2[2*t+1];
    end
  end

  always_ff @(posedge clk) begin
    if (run && (valid_q[3] || valid_q[4])) begin
      for (int t = 0; t < 3; t++) sum3_s4[t] <= sum6_s3[2*t] + sum6_s3[2*t+1];
    end
  end

  // the rounding constant rides on the odd third so the last add is the rounded sum
  always_ff @(posedge clk) begin
    if (run && (valid_q[4] || valid_q[5])) begin
      sum2_s5[0] <= sum3_s4[0] + sum3_s4[1];
      sum2_s5[1] <= sum3_s4[2] + OUT_ROUND;
    end
  end

  // range never exceeds 20 bits
  assign sum = sum2_s5[0] + sum2_s5[1];
  assign rounded = sum >>> OUT_SHIFT;

  always_ff @(posedge clk) begin
    if (run && valid_q[5]) begin
      result_re_s6 <= DATA_W'(rounded);
    end
  end

  always_ff @(posedge clk) begin
    if (run && valid_q[6]) begin
      fir_hb_re_s7 <= result_re_s6;
      fir_hb_im_s7 <= DATA_W'(rounded);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fir_hb_valid_s7 <= 1'b0;
      fir_hb_gap_s7   <= 1'b0;
      fir_hb_ovr_s7   <= 1'b0;
    end else if (flush) begin
      fir_hb_valid_s7 <= 1'b0;
      fir_hb_gap_s7   <= 1'b0;
      fir_hb_ovr_s7   <= 1'b0;
    end else if (run) begin
      fir_hb_valid_s7 <= valid_q[6];
      fir_hb_gap_s7   <= gap_q[6];
      fir_hb_ovr_s7   <= ovr_q[6];
    end
  end

endmodule

module nzc_eq_filter
  import nzc_pkg::*;
#(
    parameter int unsigned TAPS = NZC_EQ_TAPS,
    parameter int unsigned TAP_W = 21,
    parameter int unsigned LINE = 33,
    parameter int unsigned OFFSET_W = 5
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        in_valid,
    input  nzc_cplx_t                                   in_sample,
    input  logic                                        load_valid,
    input  nzc_cplx_t   [    TAPS-2:0]                  load_line,
    input  logic signed [    TAPS-1:0][ 1:0][TAP_W-1:0] taps,
    input  logic        [OFFSET_W-1:0]                  window_offset,
    output nzc_cplx_t   [    TAPS-1:0]                  window,
    output nzc_cplx_t   [    TAPS-2:0]                  line_head,
    output logic                                        out_valid,
    output nzc_cplx_t                                   out_sample,
    output logic        [         1:0]                  out_sat,
    output logic        [    TAPS-1:0][31:0]            tap_energy,
    output logic        [        34:0]                  energy
);

  localparam int unsigned STAGES = 9;
  localparam int unsigned LEVEL2 = (TAPS + 1) / 2;
  localparam int unsigned LEVEL3 = (LEVEL2 + 1) / 2;
  localparam int unsigned LEVEL4 = (LEVEL3 + 1) / 2;
  localparam int unsigned PROD_W = 32;
  localparam int unsigned ACC_W = 36;
  localparam int unsigned TOP_W = TAP_W - 4;
  localparam logic signed [TAP_W-1:0] TAP_ROUND = TAP_W'(16);

  logic [STAGES-1:0] valid_q;
  nzc_cplx_t line_q[LINE];
  nzc_cplx_t [TAPS-1:0] tap16_q;
  logic signed [PROD_W-1:0] prod_q[TAPS][4];
  logic signed [PROD_W:0] sum1_re_q[TAPS];
  logic signed [PROD_W:0] sum1_im_q[TAPS];
  logic signed [PROD_W+1:0] sum2_re_q[LEVEL2];
  logic signed [PROD_W+1:0] sum2_im_q[LEVEL2];
  logic signed [PROD_W+2:0] sum3_re_q[LEVEL3];
  logic signed [PROD_W+2:0] sum3_im_q[LEVEL3];
  logic signed [ACC_W-1:0] sum4_re_q[LEVEL4];
  logic signed [ACC_W-1:0] sum4_im_q[LEVEL4];
  logic signed [ACC_W-1:0] acc_re_q;
  logic signed [ACC_W-1:0] acc_im_q;
  logic signed [ACC_W-1:0] round_re_q;
  logic signed [ACC_W-1:0] round_im_q;
  logic signed [ACC_W-1:0] shift_re;
  logic signed [ACC_W-1:0] shift_im;
  logic sat_re;
  logic sat_im;
  nzc_cplx_t y_q;
  logic [1:0] sat_q;
  logic [30:0] square_q[2*TAPS];
  logic [31:0] energy1_q[TAPS];
  logic [32:0] energy2_q[LEVEL2];
  logic [33:0] energy3_q[LEVEL3];
  logic [34:0] energy4_q[LEVEL4];
  logic [34:0] energy5_q;

  // four adder levels keep the latency, and the 35-bit energy holds 15 taps at full scale
  if (TAPS < 2 || TAPS > 15 || TAPS > LINE) begin : g_check
    $error("nzc_eq_filter: unsupported tap count %0d", TAPS);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid};
    end
  end

  // delay line and regressor history
  always_ff @(posedge clk) begin
    if (in_valid) begin
      line_q[0] <= in_sample;
      for (int i = 1; i < LINE; i++) begin
        line_q[i] <= line_q[i-1];
      end
    end else if (load_valid) begin
      for (int i = 0; i < TAPS - 1; i++) begin
        line_q[i] <= load_line[i];
      end
    end
  end

  for (genvar j = 0; j < TAPS; j++) begin : g_window
    assign window[j] = line_q[32'(window_offset)+j];
  end

  for (genvar j = 0; j < TAPS - 1; j++) begin : g_head
    assign line_head[j] = line_q[j];
  end

  // rounded taps, one cycle behind the update registers
  always_ff @(posedge clk) begin
    for (int j = 0; j < TAPS; j++) begin
      logic signed [TAP_W-5:0] rounded_re;
      logic signed [TAP_W-5:0] rounded_im;
      rounded_re = TOP_W'(((TAP_W + 1)'($signed(taps[j][0])) + (TAP_W + 1)'(TAP_ROUND)) >>> 5);
      rounded_im = TOP_W'(((TAP_W + 1)'($signed(taps[j][1])) + (TAP_W + 1)'(TAP_ROUND)) >>> 5);
      tap16_q[j].re <= rounded_re > TOP_W'(32767) ? 16'sd32767 : rounded_re[15:0];
      tap16_q[j].im <= rounded_im > TOP_W'(32767) ? 16'sd32767 : rounded_im[15:0];
    end
  end

  // products
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      for (int j = 0; j < TAPS; j++) begin
        prod_q[j][0] <= tap16_q[j].re * line_q[j].re;
        prod_q[j][1] <= tap16_q[j].im * line_q[j].im;
        prod_q[j][2] <= tap16_q[j].re * line_q[j].im;
        prod_q[j][3] <= tap16_q[j].im * line_q[j].re;
      end
    end
  end

  // adder tree
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      for (int j = 0; j < TAPS; j++) begin
        sum1_re_q[j] <= (PROD_W + 1)'(prod_q[j][0]) - (PROD_W + 1)'(prod_q[j][1]);
        sum1_im_q[j] <= (PROD_W + 1)'(prod_q[j][2]) + (PROD_W + 1)'(prod_q[j][3]);
      end
    end
  end

  // pairs at every level, an odd last term passes
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      for (int i = 0; i < LEVEL2; i++) begin
        if (2 * i + 1 < TAPS) begin
          sum2_re_q[i] <= (PROD_W + 2)'(sum1_re_q[2*i]) + (PROD_W + 2)'(sum1_re_q[2*i+1]);
          sum2_im_q[i] <= (PROD_W + 2)'(sum1_im_q[2*i]) + (PROD_W + 2)'(sum1_im_q[2*i+1]);
        end else begin
          sum2_re_q[i] <= (PROD_W + 2)'(sum1_re_q[2*i]);
          sum2_im_q[i] <= (PROD_W + 2)'(sum1_im_q[2*i]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      for (int i = 0; i < LEVEL3; i++) begin
        if (2 * i + 1 < LEVEL2) begin
          sum3_re_q[i] <= (PROD_W + 3)'(sum2_re_q[2*i]) + (PROD_W + 3)'(sum2_re_q[2*i+1]);
          sum3_im_q[i] <= (PROD_W + 3)'(sum2_im_q[2*i]) + (PROD_W + 3)'(sum2_im_q[2*i+1]);
        end else begin
          sum3_re_q[i] <= (PROD_W + 3)'(sum2_re_q[2*i]);
          sum3_im_q[i] <= (PROD_W + 3)'(sum2_im_q[2*i]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      for (int i = 0; i < LEVEL4; i++) begin
        if (2 * i + 1 < LEVEL3) begin
          sum4_re_q[i] <= ACC_W'(sum3_re_q[2*i]) + ACC_W'(sum3_re_q[2*i+1]);
          sum4_im_q[i] <= ACC_W'(sum3_im_q[2*i]) + ACC_W'(sum3_im_q[2*i+1]);
        end else begin
          sum4_re_q[i] <= ACC_W'(sum3_re_q[2*i]);
          sum4_im_q[i] <= ACC_W'(sum3_im_q[2*i]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      if (LEVEL4 > 1) begin
        acc_re_q <= sum4_re_q[0] + sum4_re_q[LEVEL4-1];
        acc_im_q <= sum4_im_q[0] + sum4_im_q[LEVEL4-1];
      end else begin
        acc_re_q <= sum4_re_q[0];
        acc_im_q <= sum4_im_q[0];
      end
    end
  end

  // rounding, then shift and saturate
  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      round_re_q <= acc_re_q + ACC_W'(4096);
      round_im_q <= acc_im_q + ACC_W'(4096);
    end
  end

  assign shift_re = round_re_q >>> 13;
  assign shift_im = round_im_q >>> 13;
  assign sat_re   = shift_re > ACC_W'(32767) || shift_re < -ACC_W'(32768);
  assign sat_im   = shift_im > ACC_W'(32767) || shift_im < -ACC_W'(32768);

  always_ff @(posedge clk) begin
    if (valid_q[7]) begin
      y_q.re <= sat_re ? (shift_re < 0 ? -16'sd32768 : 16'sd32767) : shift_re[15:0];
      y_q.im <= sat_im ? (shift_im < 0 ? -16'sd32768 : 16'sd32767) : shift_im[15:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_q <= '0;
    end else begin
      sat_q <= valid_q[7] ? {sat_im, sat_re} : 2'b00;
    end
  end

  assign out_valid  = valid_q[8];
  assign out_sample = y_q;
  assign out_sat    = sat_q;

  // tap energy of the rounded taps, six cycles behind them
  always_ff @(posedge clk) begin
    for (int j = 0; j < TAPS; j++) begin
      square_q[2*j]   <= 31'($signed(tap16_q[j].re) * $signed(tap16_q[j].re));
      square_q[2*j+1] <= 31'($signed(tap16_q[j].im) * $signed(tap16_q[j].im));
    end
    for (int j = 0; j < TAPS; j++) begin
      energy1_q[j] <= 32'(square_q[2*j]) + 32'(square_q[2*j+1]);
    end
    for (int i = 0; i < LEVEL2; i++) begin
      if (2 * i + 1 < TAPS) begin
        energy2_q[i] <= 33'(energy1_q[2*i]) + 33'(energy1_q[2*i+1]);
      end else begin
        energy2_q[i] <= 33'(energy1_q[2*i]);
      end
    end
    for (int i = 0; i < LEVEL3; i++) begin
      if (2 * i + 1 < LEVEL2) begin
        energy3_q[i] <= 34'(energy2_q[2*i]) + 34'(energy2_q[2*i+1]);
      end else begin
        energy3_q[i] <= 34'(energy2_q[2*i]);
      end
    end
    for (int i = 0; i < LEVEL4; i++) begin
      if (2 * i + 1 < LEVEL3) begin
        energy4_q[i] <= 35'(energy3_q[2*i]) + 35'(energy3_q[2*i+1]);
      end else begin
        energy4_q[i] <= 35'(energy3_q[2*i]);
      end
    end
    if (LEVEL4 > 1) begin
      energy5_q <= energy4_q[0] + energy4_q[LEVEL4-1];
    end else begin
      energy5_q <= energy4_q[0];
    end
  end

  for (genvar j = 0; j < TAPS; j++) begin : g_tap_energy
    assign tap_energy[j] = energy1_q[j];
  end

  assign energy = energy5_q;

endmodule

module nzc_tuner_los_fir
  import nzc_pkg::*;
(
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              run,
    input  logic                                              flush,
    input  logic      [NZC_LOS_COEFS-1:0][NZC_LOS_COEF_W-1:0] regs_los_coef,
    input  logic                                              out_fir_valid,
    input  nzc_cplx_t                                         out_fir_sample,
    output logic                                              fir_los_valid_s5,
    output nzc_cplx_t                                         fir_los_sample_s5,
    output logic      [              1:0]                     fir_sat_count_q
);

  localparam int unsigned TAPS = 2 * NZC_LOS_COEFS - 1;
  localparam int unsigned CENTRE = NZC_LOS_COEFS - 1;
  localparam int unsigned LANES = 2;
  localparam int unsigned PHASES = NZC_LOS_COEFS / LANES;
  localparam int unsigned PHASE_W = $clog2(PHASES);
  localparam int unsigned PRE_W = NZC_SAMPLE_W + 1;
  localparam int unsigned PRODUCT_W = PRE_W + NZC_LOS_COEF_W;
  localparam int unsigned PAIR_W = PRODUCT_W + 1;
  localparam int unsigned ACC_W = PRODUCT_W + $clog2(NZC_LOS_COEFS);
  localparam int unsigned FRAC = 14;
  localparam logic signed [ACC_W-1:0] ROUND = ACC_W'(1) <<< (FRAC - 1);
  localparam logic signed [ACC_W-1:0] SAMPLE_MAX = ACC_W'((1 << (NZC_SAMPLE_W - 1)) - 1);
  localparam logic signed [ACC_W-1:0] SAMPLE_MIN = -ACC_W'(1 << (NZC_SAMPLE_W - 1));

  logic take;
  logic second_q;
  logic start_q;
  logic busy_q;
  logic [PHASE_W-1:0] phase_q;
  logic product_valid_q;
  logic product_first_q;
  logic product_last_q;
  logic pair_valid_q;
  logic pair_first_q;
  logic pair_last_q;
  logic acc_done_q;

  logic signed [NZC_SAMPLE_W-1:0] line_re_q[TAPS];
  logic signed [NZC_SAMPLE_W-1:0] line_im_q[TAPS];
  logic signed [PRE_W-1:0] pre_re_q[NZC_LOS_COEFS];
  logic signed [PRE_W-1:0] pre_im_q[NZC_LOS_COEFS];
  logic [NZC_LOS_COEFS-1:0][NZC_LOS_COEF_W-1:0] los_coef_q;
  logic signed [NZC_LOS_COEF_W-1:0] coef[LANES];
  logic signed [PRE_W-1:0] operand_re[LANES];
  logic signed [PRE_W-1:0] operand_im[LANES];
  logic signed [PRODUCT_W-1:0] product_re_q[LANES];
  logic signed [PRODUCT_W-1:0] product_im_q[LANES];
  logic signed [PAIR_W-1:0] pair_re_q;
  logic signed [PAIR_W-1:0] pair_im_q;
  logic signed [ACC_W-1:0] acc_re_q;
  logic signed [ACC_W-1:0] acc_im_q;
  logic signed [ACC_W-1:0] rounded_re;
  logic signed [ACC_W-1:0] rounded_im;
  logic sat_re;
  logic sat_im;

  assign take = run && !flush && out_fir_valid;

  // control: every second presented sample starts one filter output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_q <= 1'b0;
      start_q <= 1'b0;
      busy_q <= 1'b0;
      phase_q <= '0;
      product_valid_q <= 1'b0;
      product_first_q <= 1'b0;
      product_last_q <= 1'b0;
      pair_valid_q <= 1'b0;
      pair_first_q <= 1'b0;
      pair_last_q <= 1'b0;
      acc_done_q <= 1'b0;
    end else if (flush) begin
      second_q <= 1'b0;
      start_q <= 1'b0;
      busy_q <= 1'b0;
      phase_q <= '0;
      product_valid_q <= 1'b0;
      product_first_q <= 1'b0;
      product_last_q <= 1'b0;
      pair_valid_q <= 1'b0;
      pair_first_q <= 1'b0;
      pair_last_q <= 1'b0;
      acc_done_q <= 1'b0;
    end else if (run) begin
      if (take) second_q <= !second_q;
      start_q <= take && second_q;
      if (start_q) begin
        busy_q  <= 1'b1;
        phase_q <= '0;
      end else if (busy_q) begin
        busy_q  <= phase_q != PHASE_W'(PHASES - 1);
        phase_q <= phase_q + 1'b1;
      end
      product_valid_q <= busy_q;
      product_first_q <= busy_q && phase_q == '0;
      product_last_q <= busy_q && phase_q == PHASE_W'(PHASES - 1);
      pair_valid_q <= product_valid_q;
      pair_first_q <= product_first_q;
      pair_last_q <= product_last_q;
      acc_done_q <= pair_valid_q && pair_last_q;
    end
  end

  // delay line of presented samples, newest at index 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < TAPS; t++) begin
        line_re_q[t] <= '0;
        line_im_q[t] <= '0;
      end
    end else if (flush) begin
      for (int t = 0; t < TAPS; t++) begin
        line_re_q[t] <= '0;
        line_im_q[t] <= '0;
      end
    end else if (take) begin
      line_re_q[0] <= out_fir_sample.re;
      line_im_q[0] <= out_fir_sample.im;
      for (int t = 1; t < TAPS; t++) begin
        line_re_q[t] <= line_re_q[t-1];
        line_im_q[t] <= line_im_q[t-1];
      end
    end
  end

  // symmetric pre-add of the whole line at once, so the line may shift during the products
  always_ff @(posedge clk) begin
    if (run && start_q) begin
      for (int t = 0; t < CENTRE; t++) begin
        pre_re_q[t] <= PRE_W'(line_re_q[t]) + PRE_W'(line_re_q[TAPS-1-t]);
        pre_im_q[t] <= PRE_W'(line_im_q[t]) + PRE_W'(line_im_q[TAPS-1-t]);
      end
      pre_re_q[CENTRE] <= PRE_W'(line_re_q[CENTRE]);
      pre_im_q[CENTRE] <= PRE_W'(line_im_q[CENTRE]);
    end
  end

  // the coefficients are registered before the products, because a product does not fit behind the
  // port budget of half a period. they change only with a flush, and the first product of the epoch
  // comes many cycles later, so the copy is never a cycle behind when it is read
  always_ff @(posedge clk) begin
    if (run) begin
      los_coef_q <= regs_los_coef;
    end
  end

  // two coefficients a phase and rail
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      coef[lane] = '0;
      operand_re[lane] = '0;
      operand_im[lane] = '0;
      for (int p = 0; p < PHASES; p++) begin
        if (phase_q == PHASE_W'(p)) begin
          coef[lane] = $signed(los_coef_q[LANES*p+lane]);
          operand_re[lane] = pre_re_q[LANES*p+lane];
          operand_im[lane] = pre_im_q[LANES*p+lane];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (run && busy_q) begin
      for (int lane = 0; lane < LANES; lane++) begin
        product_re_q[lane] <= PRODUCT_W'(operand_re[lane]) * PRODUCT_W'(coef[lane]);
        product_im_q[lane] <= PRODUCT_W'(operand_im[lane]) * PRODUCT_W'(coef[lane]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (run && product_valid_q) begin
      pair_re_q <= PAIR_W'(product_re_q[0]) + PAIR_W'(product_re_q[1]);
      pair_im_q <= PAIR_W'(product_im_q[0]) + PAIR_W'(product_im_q[1]);
    end
  end

  // reset, although every sum starts from zero, because the gates of the first-pair select read the
  // old sum, and an unknown start value would never clear in the netlist
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_re_q <= '0;
      acc_im_q <= '0;
    end else if (run && pair_valid_q) begin
      acc_re_q <= (pair_first_q ? '0 : acc_re_q) + ACC_W'(pair_re_q);
      acc_im_q <= (pair_first_q ? '0 : acc_im_q) + ACC_W'(pair_im_q);
    end
  end

  // round and saturate
  assign rounded_re = (acc_re_q + ROUND) >>> FRAC;
  assign rounded_im = (acc_im_q + ROUND) >>> FRAC;
  assign sat_re = rounded_re > SAMPLE_MAX || rounded_re < SAMPLE_MIN;
  assign sat_im = rounded_im > SAMPLE_MAX || rounded_im < SAMPLE_MIN;

  // result, registered in nzc_tuner_los
  assign fir_los_valid_s5 = acc_done_q;
  assign fir_los_sample_s5.re = (rounded_re > SAMPLE_MAX) ? NZC_SAMPLE_W'(SAMPLE_MAX) :
                                (rounded_re < SAMPLE_MIN) ? NZC_SAMPLE_W'(SAMPLE_MIN) :
                                NZC_SAMPLE_W'(rounded_re);
  assign fir_los_sample_s5.im = (rounded_im > SAMPLE_MAX) ? NZC_SAMPLE_W'(SAMPLE_MAX) :
                                (rounded_im < SAMPLE_MIN) ? NZC_SAMPLE_W'(SAMPLE_MIN) :
                                NZC_SAMPLE_W'(rounded_im);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fir_sat_count_q <= '0;
    end else if (flush) begin
      fir_sat_count_q <= '0;
    end else if (run) begin
      fir_sat_count_q <= acc_done_q ? 2'(sat_re) + 2'(sat_im) : 2'd0;
    end
  end

endmodule

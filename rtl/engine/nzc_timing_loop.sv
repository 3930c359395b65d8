module nzc_timing_loop
  import nzc_pkg::*;
#(
    parameter bit NZC_HAS_OQPSK = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // interpolator outputs
    input logic      timing_loop_valid,
    input logic      timing_loop_centre,
    input nzc_cplx_t timing_loop_sample,

    // loop state of the next job, taken at the copy
    input logic                         timing_loop_copy,
    input nzc_cplx_t                    timing_loop_next_centre,
    input logic signed [          31:0] timing_loop_next_integ,
    input logic signed [          31:0] timing_loop_next_v,
    input logic        [NZC_STEP_W-1:0] timing_loop_next_step,

    // settings of the running job
    input logic        [NZC_STEP_W-1:0] timing_loop_step,
    input logic        [          15:0] timing_loop_kp,
    input logic        [          15:0] timing_loop_ki,
    input logic        [           5:0] timing_loop_kp_shift,
    input logic        [           5:0] timing_loop_ki_shift,
    input logic                         timing_loop_enable,
    input logic signed [          31:0] timing_loop_limit,
    input logic                         timing_loop_oqpsk,

    // timing error of derotated offset-qpsk samples
    input logic                           carrier_timing_err_valid,
    input logic signed [NZC_SAMPLE_W-1:0] carrier_timing_err,

    // loop outputs
    output logic        [NZC_STEP_W-1:0] loop_timing_step,
    output logic signed [          31:0] loop_timing_integ,
    output logic signed [          31:0] loop_timing_v,
    output nzc_cplx_t                    loop_timing_centre,
    output logic                         loop_timing_hit
);

  localparam int unsigned STEP_W = NZC_STEP_W;
  localparam int unsigned LOOP_W = 32;
  localparam int unsigned ERR_W = NZC_SAMPLE_W;
  localparam int unsigned GARDNER_DELAY = 2;

  typedef logic signed [LOOP_W-1:0] loop_t;
  typedef logic signed [LOOP_W:0] loop_sum_t;
  typedef logic signed [ERR_W-1:0] err_t;

  // gardner detector
  nzc_cplx_t mid_q;
  logic g1_valid_q;
  logic signed [NZC_SAMPLE_W:0] g1_diff_q[2];
  nzc_cplx_t g1_mid_q;
  logic g2_valid_q;
  logic signed [2*NZC_SAMPLE_W+1:0] g2_prod_q[2];
  logic g3_valid_q;
  logic signed [2*NZC_SAMPLE_W+2:0] g3_err_q;
  logic g4_valid_q;
  err_t g4_err_q;
  logic g4_hit;
  err_t g4_err;

  // pi loop
  logic p0_valid;
  err_t p0_err;
  logic p1_valid_q;
  loop_t p1_prop_q;
  loop_t p1_integ_q;
  logic p2_valid_q;
  loop_t p2_prop_q;
  loop_t p2_integ_q;
  logic p3_valid_q;
  loop_t p3_prop_q;
  loop_sum_t p3_sum_q;
  logic p4_valid_q;
  loop_t p4_prop_q;
  logic p5_valid_q;
  loop_sum_t p5_sum_q;
  logic p6_valid_q;
  logic p7_valid_q;
  logic [STEP_W-1:0] p7_step_q;
  logic [GARDNER_DELAY-1:0] step_valid_q;
  logic [STEP_W-1:0] step_delay_q[GARDNER_DELAY];
  loop_t integ_q;
  loop_t v_q;

  nzc_cplx_t centre_q;
  logic [STEP_W-1:0] step_q;

  function automatic loop_t clamp_loop(input loop_sum_t value, input loop_t limit);
    if (value > loop_sum_t'(limit)) begin
      return limit;
    end else if (value < -loop_sum_t'(limit)) begin
      return -limit;
    end
    return loop_t'(value);
  endfunction

  // gardner error at every centre
  always_ff @(posedge clk) begin
    if (timing_loop_valid) begin
      mid_q <= timing_loop_sample;
    end
    if (timing_loop_copy) begin
      centre_q <= timing_loop_next_centre;
    end else if (timing_loop_valid && timing_loop_centre) begin
      centre_q <= timing_loop_sample;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g1_valid_q <= 1'b0;
      g2_valid_q <= 1'b0;
      g3_valid_q <= 1'b0;
      g4_valid_q <= 1'b0;
    end else begin
      g1_valid_q <= timing_loop_valid && timing_loop_centre;
      g2_valid_q <= g1_valid_q;
      g3_valid_q <= g2_valid_q;
      g4_valid_q <= g3_valid_q;
    end
  end

  always_comb begin
    g4_hit = 1'b1;
    if (g3_err_q > 32767) begin
      g4_err = err_t'(32767);
    end else if (g3_err_q < -32768) begin
      g4_err = err_t'(-32768);
    end else begin
      g4_hit = 1'b0;
      g4_err = err_t'(g3_err_q);
    end
  end

  always_ff @(posedge clk) begin
    g1_diff_q[0] <= (NZC_SAMPLE_W + 1)'(centre_q.re) - (NZC_SAMPLE_W + 1)'(timing_loop_sample.re);
    g1_diff_q[1] <= (NZC_SAMPLE_W + 1)'(centre_q.im) - (NZC_SAMPLE_W + 1)'(timing_loop_sample.im);
    g1_mid_q <= mid_q;
    g2_prod_q[0] <= g1_diff_q[0] * g1_mid_q.re;
    g2_prod_q[1] <= g1_diff_q[1] * g1_mid_q.im;
    g3_err_q <= ((2 * NZC_SAMPLE_W + 3)'(g2_prod_q[0]) + (2 * NZC_SAMPLE_W + 3)'(g2_prod_q[1]) +
                 (2 * NZC_SAMPLE_W + 3)'(1 << 15)) >>> 16;
    g4_err_q <= g4_err;
  end

  // error source: own detector, or nzc_carrier on offset-qpsk
  if (NZC_HAS_OQPSK) begin : g_oqpsk
    logic ext_valid_q;
    err_t ext_err_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ext_valid_q <= 1'b0;
      end else begin
        ext_valid_q <= carrier_timing_err_valid && timing_loop_oqpsk;
      end
    end

    always_ff @(posedge clk) begin
      ext_err_q <= carrier_timing_err;
    end

    assign p0_valid = timing_loop_oqpsk ? ext_valid_q : g4_valid_q;
    assign p0_err   = timing_loop_oqpsk ? ext_err_q : g4_err_q;
  end else begin : g_no_oqpsk
    logic unused;

    assign unused   = carrier_timing_err_valid ^ (^carrier_timing_err) ^ timing_loop_oqpsk;
    assign p0_valid = g4_valid_q;
    assign p0_err   = g4_err_q;
  end

  // pi loop, one error per symbol
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
      p3_valid_q <= 1'b0;
      p4_valid_q <= 1'b0;
      p5_valid_q <= 1'b0;
      p6_valid_q <= 1'b0;
      p7_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= p0_valid && timing_loop_enable;
      p2_valid_q <= p1_valid_q;
      p3_valid_q <= p2_valid_q;
      p4_valid_q <= p3_valid_q;
      p5_valid_q <= p4_valid_q;
      p6_valid_q <= p5_valid_q;
      p7_valid_q <= p6_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    p1_prop_q  <= p0_err * $signed({1'b0, timing_loop_kp});
    p1_integ_q <= p0_err * $signed({1'b0, timing_loop_ki});
    p2_prop_q  <= p1_prop_q >>> timing_loop_kp_shift;
    p2_integ_q <= p1_integ_q >>> timing_loop_ki_shift;
    p3_prop_q  <= p2_prop_q;
    p3_sum_q   <= loop_sum_t'(integ_q) + loop_sum_t'(p2_integ_q);
    p4_prop_q  <= p3_prop_q;
    p5_sum_q   <= loop_sum_t'(integ_q) + loop_sum_t'(p4_prop_q);
    p7_step_q  <= timing_loop_step + STEP_W'(v_q);
  end

  always_ff @(posedge clk) begin
    if (timing_loop_copy) begin
      integ_q <= timing_loop_next_integ;
      v_q <= timing_loop_next_v;
    end else begin
      if (p3_valid_q) begin
        integ_q <= clamp_loop(p3_sum_q, timing_loop_limit);
      end
      if (p5_valid_q) begin
        v_q <= clamp_loop(p5_sum_q, timing_loop_limit);
      end
    end
  end

  // step, first used 24 outputs after its centre
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid_q <= '0;
    end else begin
      step_valid_q <= {step_valid_q[GARDNER_DELAY-2:0], p7_valid_q};
    end
  end

  always_ff @(posedge clk) begin
    step_delay_q[0] <= p7_step_q;
    for (int stage = 1; stage < GARDNER_DELAY; stage++) begin
      step_delay_q[stage] <= step_delay_q[stage-1];
    end
    if (timing_loop_copy) begin
      step_q <= timing_loop_next_step;
    end else if (step_valid_q[GARDNER_DELAY-1]) begin
      step_q <= step_delay_q[GARDNER_DELAY-1];
    end
  end

  assign loop_timing_step = step_q;
  assign loop_timing_integ = integ_q;
  assign loop_timing_v = v_q;
  assign loop_timing_centre = centre_q;
  assign loop_timing_hit = g3_valid_q && g4_hit;

endmodule

module nzc_timing_interp
  import nzc_pkg::*;
#(
    parameter int unsigned TAG_W = 2
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  timing_interp_valid,
    input  logic      [TAG_W-1:0] timing_interp_tag,
    input  nzc_cplx_t [      3:0] timing_interp_window,
    input  logic      [     15:0] timing_interp_mu,
    output logic                  interp_timing_valid,
    output logic      [TAG_W-1:0] interp_timing_tag,
    output nzc_cplx_t             interp_timing_sample,
    output logic      [      1:0] interp_timing_sat
);

  localparam int unsigned STAGES = 9;
  localparam int unsigned RAILS = 2;
  localparam int unsigned MU_W = 16;
  localparam int unsigned DIFF_W = NZC_SAMPLE_W + 2;
  localparam int unsigned COEF_W = NZC_SAMPLE_W + 4;
  localparam int unsigned SUM_W = NZC_SAMPLE_W + 6;
  localparam int unsigned PROD_W = SUM_W + MU_W + 1;

  typedef logic signed [NZC_SAMPLE_W-1:0] sample_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [PROD_W-1:0] prod_t;

  logic [STAGES-1:0] valid_q;
  logic [TAG_W-1:0] tag_q[STAGES];
  logic [MU_W-1:0] mu_q[6];
  sample_t y0_q[7][RAILS];

  sample_t window[4][RAILS];
  diff_t rise_q[RAILS];
  diff_t ends_q[RAILS];
  diff_t step_q[RAILS];
  diff_t outer_q[RAILS];
  coef_t b1_q[RAILS];
  coef_t b2_q[RAILS];
  coef_t b3_q[RAILS];
  coef_t b1_hold_q[3][RAILS];
  coef_t b2_hold_q[RAILS];
  prod_t p3_q[RAILS];
  sum_t s2_q[RAILS];
  prod_t p2_q[RAILS];
  sum_t s1_q[RAILS];
  prod_t p1_q[RAILS];
  sum_t z_sum_q[RAILS];
  sample_t z_clamped[RAILS];
  logic [1:0] z_hit;

  always_comb begin
    for (int tap = 0; tap < 4; tap++) begin
      window[tap][0] = timing_interp_window[tap].re;
      window[tap][1] = timing_interp_window[tap].im;
    end
  end

  // differences of the window (ym1, y0, y1, y2)
  always_ff @(posedge clk) begin
    for (int rail = 0; rail < RAILS; rail++) begin
      rise_q[rail]  <= diff_t'(window[2][rail]) - diff_t'(window[0][rail]);
      ends_q[rail]  <= diff_t'(window[3][rail]) - diff_t'(window[0][rail]);
      step_q[rail]  <= diff_t'(window[1][rail]) - diff_t'(window[2][rail]);
      outer_q[rail] <= 2 * diff_t'(window[0][rail]) - diff_t'(window[3][rail]);
      y0_q[0][rail] <= window[1][rail];
    end
    mu_q[0] <= timing_interp_mu;
  end

  // farrow coefficients b1, b2, b3
  always_ff @(posedge clk) begin
    for (int rail = 0; rail < RAILS; rail++) begin
      b1_q[rail] <= coef_t'(rise_q[rail]);
      b3_q[rail] <= coef_t'(ends_q[rail]) + 3 * coef_t'(step_q[rail]);
      b2_q[rail] <= coef_t'(outer_q[rail]) - 4 * coef_t'(step_q[rail]) - coef_t'(y0_q[0][rail]);
    end
  end

  // horner steps, each a product then a rounded add
  always_ff @(posedge clk) begin
    for (int rail = 0; rail < RAILS; rail++) begin
      p3_q[rail] <= prod_t'(b3_q[rail]) * prod_t'({1'b0, mu_q[1]});
      b2_hold_q[rail] <= b2_q[rail];
      b1_hold_q[0][rail] <= b1_q[rail];
      s2_q[rail] <= sum_t'((prod_t'(b2_hold_q[rail]) <<< 16) + p3_q[rail] + prod_t'(1 << 15) >>> 16);
      b1_hold_q[1][rail] <= b1_hold_q[0][rail];
      b1_hold_q[2][rail] <= b1_hold_q[1][rail];
      p2_q[rail] <= prod_t'(s2_q[rail]) * prod_t'({1'b0, mu_q[3]});
      s1_q[rail] <= sum_t'((prod_t'(b1_hold_q[2][rail]) <<< 16) + p2_q[rail] +
                           prod_t'(1 << 15) >>> 16);
      p1_q[rail] <= prod_t'(s1_q[rail]) * prod_t'({1'b0, mu_q[5]});
      z_sum_q[rail] <= sum_t'(y0_q[6][rail]) + sum_t'(p1_q[rail] + prod_t'(3 << 15) >>> 17);
    end
    for (int stage = 1; stage < 6; stage++) begin
      mu_q[stage] <= mu_q[stage-1];
    end
    for (int stage = 1; stage < 7; stage++) begin
      y0_q[stage] <= y0_q[stage-1];
    end
  end

  // saturation
  always_comb begin
    for (int rail = 0; rail < RAILS; rail++) begin
      z_hit[rail] = 1'b0;
      z_clamped[rail] = sample_t'(z_sum_q[rail]);
      if (z_sum_q[rail] > sum_t'(32767)) begin
        z_hit[rail] = 1'b1;
        z_clamped[rail] = sample_t'(32767);
      end else if (z_sum_q[rail] < -sum_t'(32768)) begin
        z_hit[rail] = 1'b1;
        z_clamped[rail] = sample_t'(-32768);
      end
    end
  end

  always_ff @(posedge clk) begin
    interp_timing_sample.re <= z_clamped[0];
    interp_timing_sample.im <= z_clamped[1];
    interp_timing_sat <= z_hit;
  end

  // valid and tag alongside
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], timing_interp_valid};
    end
  end

  always_ff @(posedge clk) begin
    tag_q[0] <= timing_interp_tag;
    for (int stage = 1; stage < STAGES; stage++) begin
      tag_q[stage] <= tag_q[stage-1];
    end
  end

  assign interp_timing_valid = valid_q[STAGES-1];
  assign interp_timing_tag   = tag_q[STAGES-1];

endmodule

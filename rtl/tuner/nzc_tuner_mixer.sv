module nzc_tuner_mixer
  import nzc_pkg::*;
#(
    localparam int unsigned MIX_W = 18
) (
    input  logic                           clk,
    input  logic                           run,
    input  nzc_cplx_t                      beat_mixer_sample,
    input  logic signed [NZC_SAMPLE_W-1:0] sincos_mixer_cos,
    input  logic signed [NZC_SAMPLE_W-1:0] sincos_mixer_sin,
    output logic signed [       MIX_W-1:0] mixer_fir_re_s3,
    output logic signed [       MIX_W-1:0] mixer_fir_im_s3
);

  localparam int unsigned PRODUCT_W = 2 * NZC_SAMPLE_W;
  localparam int unsigned SUM_W = PRODUCT_W + 1;
  localparam int unsigned MIX_SHIFT = 14;
  localparam logic signed [PRODUCT_W-1:0] MIX_ROUND = PRODUCT_W'(1) <<< (MIX_SHIFT - 1);

  nzc_cplx_t sample_s1;
  logic signed [NZC_SAMPLE_W-1:0] cos_s1;
  logic signed [NZC_SAMPLE_W-1:0] sin_s1;
  logic signed [PRODUCT_W-1:0] re_cos_s2;
  logic signed [PRODUCT_W-1:0] im_sin_s2;
  logic signed [PRODUCT_W-1:0] im_cos_s2;
  logic signed [PRODUCT_W-1:0] re_sin_s2;
  logic signed [SUM_W-1:0] re_sum;
  logic signed [SUM_W-1:0] im_sum;

  // the inputs are registered before the products, because a product does not fit behind the port
  // budget of half a period
  always_ff @(posedge clk) begin
    if (run) begin
      sample_s1 <= beat_mixer_sample;
      cos_s1    <= sincos_mixer_cos;
      sin_s1    <= sincos_mixer_sin;
    end
  end

  // products, rounding constant folded in
  always_ff @(posedge clk) begin
    if (run) begin
      re_cos_s2 <= sample_s1.re * cos_s1 + MIX_ROUND;
      im_sin_s2 <= sample_s1.im * sin_s1;
      im_cos_s2 <= sample_s1.im * cos_s1 + MIX_ROUND;
      re_sin_s2 <= sample_s1.re * sin_s1;
    end
  end

  // multiply by exp(-j phase)
  assign re_sum = SUM_W'(re_cos_s2) + SUM_W'(im_sin_s2);
  assign im_sum = SUM_W'(im_cos_s2) - SUM_W'(re_sin_s2);

  always_ff @(posedge clk) begin
    if (run) begin
      mixer_fir_re_s3 <= MIX_W'(re_sum >>> MIX_SHIFT);
      mixer_fir_im_s3 <= MIX_W'(im_sum >>> MIX_SHIFT);
    end
  end

endmodule

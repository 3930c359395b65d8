module nzc_tuner_gain
  import nzc_pkg::*;
#(
    localparam int unsigned DATA_W = 20
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     run,
    input  logic                     flush,
    input  logic        [       3:0] regs_gain_shift,
    input  logic                     hb_gain_valid,
    input  logic signed [DATA_W-1:0] hb_gain_re,
    input  logic signed [DATA_W-1:0] hb_gain_im,
    output logic                     gain_out_valid_s2,
    output nzc_cplx_t                gain_out_sample_s2,
    output logic        [       1:0] gain_sat_count_s2
);

  localparam int unsigned SHIFTED_W = DATA_W + 16;
  localparam int unsigned DROP = 3;
  localparam logic signed [SHIFTED_W-1:0] ROUND = SHIFTED_W'(1) <<< (DROP - 1);
  localparam logic signed [SHIFTED_W-1:0] SAMPLE_MAX = SHIFTED_W'((1 << (NZC_SAMPLE_W - 1)) - 1);
  localparam logic signed [SHIFTED_W-1:0] SAMPLE_MIN = -SHIFTED_W'(1 << (NZC_SAMPLE_W - 1));

  logic valid_s1;
  logic signed [SHIFTED_W-1:0] shifted_re_s1;
  logic signed [SHIFTED_W-1:0] shifted_im_s1;
  logic signed [SHIFTED_W-1:0] rounded_re;
  logic signed [SHIFTED_W-1:0] rounded_im;
  logic sat_re;
  logic sat_im;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      gain_out_valid_s2 <= 1'b0;
      gain_sat_count_s2 <= '0;
    end else if (flush) begin
      valid_s1 <= 1'b0;
      gain_out_valid_s2 <= 1'b0;
      gain_sat_count_s2 <= '0;
    end else if (run) begin
      valid_s1 <= hb_gain_valid;
      gain_out_valid_s2 <= valid_s1;
      gain_sat_count_s2 <= valid_s1 ? 2'(sat_re) + 2'(sat_im) : 2'd0;
    end
  end

  // gain shift
  // reset, because the netlist merges the valid select of the saturation count into the compare, and an
  // unknown start value would leak out of a run from X
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shifted_re_s1 <= '0;
      shifted_im_s1 <= '0;
    end else if (run && hb_gain_valid) begin
      shifted_re_s1 <= SHIFTED_W'(hb_gain_re) <<< regs_gain_shift;
      shifted_im_s1 <= SHIFTED_W'(hb_gain_im) <<< regs_gain_shift;
    end
  end

  // round and saturate
  assign rounded_re = (shifted_re_s1 + ROUND) >>> DROP;
  assign rounded_im = (shifted_im_s1 + ROUND) >>> DROP;
  assign sat_re = (rounded_re > SAMPLE_MAX) || (rounded_re < SAMPLE_MIN);
  assign sat_im = (rounded_im > SAMPLE_MAX) || (rounded_im < SAMPLE_MIN);

  always_ff @(posedge clk) begin
    if (run && valid_s1) begin
      gain_out_sample_s2.re <= (rounded_re > SAMPLE_MAX) ? NZC_SAMPLE_W'(SAMPLE_MAX) :
                               (rounded_re < SAMPLE_MIN) ? NZC_SAMPLE_W'(SAMPLE_MIN) :
                               NZC_SAMPLE_W'(rounded_re);
      gain_out_sample_s2.im <= (rounded_im > SAMPLE_MAX) ? NZC_SAMPLE_W'(SAMPLE_MAX) :
                               (rounded_im < SAMPLE_MIN) ? NZC_SAMPLE_W'(SAMPLE_MIN) :
                               NZC_SAMPLE_W'(rounded_im);
    end
  end

endmodule

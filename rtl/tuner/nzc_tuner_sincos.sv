module nzc_tuner_sincos
  import nzc_tuner_coef_pkg::*;
#(
    localparam int unsigned PHASE_W = 32,
    localparam int unsigned AMP_W   = 16
) (
    input  logic                        clk,
    input  logic                        run,
    input  logic        [PHASE_W-8-1:0] nco_sincos_phase,
    output logic signed [    AMP_W-1:0] sincos_mixer_cos_s2,
    output logic signed [    AMP_W-1:0] sincos_mixer_sin_s2
);

  localparam int unsigned INDEX_W = 8;
  localparam int unsigned TOP_W = PHASE_W - 8;
  localparam int unsigned OFFSET_W = 16;
  localparam int unsigned ANGLE_W = 16;
  localparam int unsigned PRODUCT_W = AMP_W + ANGLE_W;
  localparam int unsigned TAYLOR_SHIFT = 21;
  localparam logic signed [PRODUCT_W-1:0] TAYLOR_ROUND = PRODUCT_W'(1) <<< (TAYLOR_SHIFT - 1);
  localparam int unsigned SCALE_W = 17;
  localparam int unsigned SCALE_SPLIT_HIGH = 14;
  localparam int unsigned SCALE_SPLIT_LOW = 6;
  localparam logic [SCALE_W-1:0] SCALE = SCALE_W'(NZC_TUNER_TAYLOR_SCALE);
  localparam logic [SCALE_W-1:0] SCALE_BELOW_HIGH = (SCALE_W'(1) << SCALE_SPLIT_HIGH) - SCALE_W'(1);
  localparam logic [SCALE_W-1:0] SCALE_BELOW_MID = (SCALE_W'(1) << SCALE_SPLIT_LOW) - SCALE_W'(1);
  localparam logic [SCALE_W-1:0] SCALE_HIGH = SCALE & ~SCALE_BELOW_HIGH;
  localparam logic [SCALE_W-1:0] SCALE_MID = SCALE & SCALE_BELOW_HIGH & ~SCALE_BELOW_MID;
  localparam logic [SCALE_W-1:0] SCALE_LOW = SCALE & SCALE_BELOW_MID;
  localparam int unsigned ANGLE_FULL_W = OFFSET_W + SCALE_W + 1;

  logic [INDEX_W-1:0] sin_index;
  logic [INDEX_W-1:0] cos_index;
  logic signed [OFFSET_W-1:0] offset;
  logic signed [ANGLE_FULL_W-1:0] angle_high;
  logic signed [ANGLE_FULL_W-1:0] angle_mid;
  logic signed [ANGLE_FULL_W-1:0] angle_low;
  logic signed [ANGLE_FULL_W-1:0] angle_full;
  logic signed [ANGLE_W-1:0] angle;
  logic signed [AMP_W-1:0] sin_table;
  logic signed [AMP_W-1:0] cos_table;

  logic signed [AMP_W-1:0] sin_coarse_s1;
  logic signed [AMP_W-1:0] cos_coarse_s1;
  logic signed [ANGLE_FULL_W-1:0] angle_high_s1;
  logic signed [ANGLE_FULL_W-1:0] angle_mid_s1;
  logic signed [ANGLE_FULL_W-1:0] angle_low_s1;
  logic signed [AMP_W-1:0] sin_coarse_s2;
  logic signed [AMP_W-1:0] cos_coarse_s2;
  logic signed [PRODUCT_W-1:0] sin_step_s2;
  logic signed [PRODUCT_W-1:0] cos_step_s2;

  function automatic logic signed [AMP_W-1:0] wave(input logic [INDEX_W-1:0] index);
    logic [5:0] offset_in_quadrant;
    offset_in_quadrant = index[5:0];
    case (index[7:6])
      2'd0: wave = NZC_TUNER_SINE[{1'b0, offset_in_quadrant}];
      2'd1: wave = NZC_TUNER_SINE[7'd64-{1'b0, offset_in_quadrant}];
      2'd2: wave = -NZC_TUNER_SINE[{1'b0, offset_in_quadrant}];
      default: wave = -NZC_TUNER_SINE[7'd64-{1'b0, offset_in_quadrant}];
    endcase
  endfunction

  // nearest table point and signed offset
  assign sin_index = nco_sincos_phase[TOP_W-1:OFFSET_W] + INDEX_W'(nco_sincos_phase[OFFSET_W-1]);
  assign cos_index = sin_index + 8'd64;
  assign offset = nco_sincos_phase[OFFSET_W-1:0];
  assign angle_high = offset * $signed({1'b0, SCALE_HIGH});
  assign angle_mid = offset * $signed({1'b0, SCALE_MID});
  assign angle_low = offset * $signed({1'b0, SCALE_LOW});
  assign sin_table = wave(sin_index);
  assign cos_table = wave(cos_index);

  // table lookup
  always_ff @(posedge clk) begin
    if (run) begin
      sin_coarse_s1 <= sin_table;
      cos_coarse_s1 <= cos_table;
      angle_high_s1 <= angle_high;
      angle_mid_s1  <= angle_mid;
      angle_low_s1  <= angle_low;
    end
  end

  // the angle's partial products are added behind the input register, because the whole constant
  // product does not fit behind the port budget of half a period
  assign angle_full = angle_high_s1 + angle_mid_s1 + angle_low_s1;
  assign angle = ANGLE_W'(angle_full >>> 16);

  // taylor products, rounding constant folded in
  always_ff @(posedge clk) begin
    if (run) begin
      sin_coarse_s2 <= sin_coarse_s1;
      cos_coarse_s2 <= cos_coarse_s1;
      sin_step_s2   <= cos_coarse_s1 * angle + TAYLOR_ROUND;
      cos_step_s2   <= sin_coarse_s1 * angle + TAYLOR_ROUND;
    end
  end

  // correction, registered in the mixer
  assign sincos_mixer_sin_s2 = sin_coarse_s2 + AMP_W'(sin_step_s2 >>> TAYLOR_SHIFT);
  assign sincos_mixer_cos_s2 = cos_coarse_s2 - AMP_W'(cos_step_s2 >>> TAYLOR_SHIFT);

endmodule

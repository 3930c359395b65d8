module nzc_timing_magnitude
  import nzc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // interpolator outputs
    input logic      timing_magnitude_valid,
    input logic      timing_magnitude_centre,
    input nzc_cplx_t timing_magnitude_sample,

    // magnitude estimate, four cycles later
    output logic                    magnitude_timing_valid,
    output logic                    magnitude_timing_centre,
    output logic [NZC_SAMPLE_W-1:0] magnitude_timing_value
);

  // 7/8 of 32768 plus 1/2 of 32768 still fits
  localparam int unsigned MAG_W = NZC_SAMPLE_W;
  localparam int unsigned STAGES = 3;
  localparam int unsigned WIDE_W = MAG_W + 2;

  typedef logic [MAG_W-1:0] magnitude_t;

  logic [STAGES-1:0] valid_q;
  logic [STAGES-1:0] centre_q;
  magnitude_t rail_re_q;
  magnitude_t rail_im_q;
  magnitude_t high_q;
  magnitude_t low_q;
  magnitude_t part_high_q;
  magnitude_t part_scaled_q;
  magnitude_t part_half_q;
  logic part_wide_q;

  // the negation wraps -32768 to 0x8000, which is its magnitude read as unsigned
  function automatic magnitude_t rail_magnitude(input nzc_sample_t value);
    return value[NZC_SAMPLE_W-1] ? MAG_W'(-value) : MAG_W'(value);
  endfunction

  // sample tags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      magnitude_timing_valid <= 1'b0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], timing_magnitude_valid};
      magnitude_timing_valid <= valid_q[STAGES-1];
    end
  end

  always_ff @(posedge clk) begin
    if (timing_magnitude_valid) begin
      centre_q[0] <= timing_magnitude_centre;
    end
    for (int stage = 1; stage < STAGES; stage++) begin
      if (valid_q[stage-1]) begin
        centre_q[stage] <= centre_q[stage-1];
      end
    end
    if (valid_q[STAGES-1]) begin
      magnitude_timing_centre <= centre_q[STAGES-1];
    end
  end

  // stage 1: rail magnitudes
  always_ff @(posedge clk) begin
    if (timing_magnitude_valid) begin
      rail_re_q <= rail_magnitude(timing_magnitude_sample.re);
      rail_im_q <= rail_magnitude(timing_magnitude_sample.im);
    end
  end

  // stage 2: larger and smaller rail
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      high_q <= rail_re_q > rail_im_q ? rail_re_q : rail_im_q;
      low_q  <= rail_re_q > rail_im_q ? rail_im_q : rail_re_q;
    end
  end

  // stage 3: 7/8 of the larger, 1/2 of the smaller
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      part_high_q   <= high_q;
      part_scaled_q <= high_q - (high_q >> 3);
      part_half_q   <= low_q >> 1;
      part_wide_q   <= {low_q, 2'b00} > WIDE_W'(high_q);
    end
  end

  // stage 4: second segment where the smaller rail exceeds a quarter of the larger
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      magnitude_timing_value <= part_wide_q ? part_scaled_q + part_half_q : part_high_q;
    end
  end

endmodule

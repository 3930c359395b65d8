module nzc_ingest_dc
  import nzc_pkg::*;
#(
    parameter int unsigned SUM_W = NZC_SAMPLE_W + 3
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           group_update_s3,
    input  logic signed [       SUM_W-1:0] group_sum_s3,
    input  logic        [             3:0] dc_shift,
    output logic signed [NZC_SAMPLE_W-1:0] dc_estimate
);

  // the estimate is in units of 2^-16, the group sum of eight samples in units of 1
  localparam int unsigned FRAC_W = 16;
  localparam int unsigned ESTIMATE_W = NZC_SAMPLE_W + FRAC_W;
  localparam int unsigned DIFF_W = ESTIMATE_W + 1;
  localparam int unsigned SUM_SHIFT = FRAC_W - 3;

  logic signed [ESTIMATE_W-1:0] estimate_q;
  logic signed [DIFF_W-1:0] diff_d;
  logic signed [DIFF_W-1:0] diff_q;
  logic signed [DIFF_W-1:0] step_q;
  // the sum never leaves the estimate range, so its top bit is a copy of the sign
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [DIFF_W-1:0] estimate_next;
  /* verilator lint_on UNUSEDSIGNAL */
  logic diff_update_q;
  logic step_update_q;
  logic signed [NZC_SAMPLE_W-1:0] dc_estimate_q;

  // difference to the group mean
  assign diff_d = DIFF_W'(group_sum_s3) * DIFF_W'(2 ** SUM_SHIFT) - DIFF_W'(estimate_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diff_update_q <= 1'b0;
      step_update_q <= 1'b0;
    end else begin
      diff_update_q <= group_update_s3;
      step_update_q <= diff_update_q;
    end
  end

  always_ff @(posedge clk) begin
    if (group_update_s3) begin
      diff_q <= diff_d;
    end
  end

  // loop gain
  always_ff @(posedge clk) begin
    if (diff_update_q) begin
      step_q <= diff_q >>> dc_shift;
    end
  end

  assign estimate_next = DIFF_W'(estimate_q) + step_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      estimate_q <= '0;
    end else if (step_update_q) begin
      estimate_q <= estimate_next[ESTIMATE_W-1:0];
    end
  end

  // round half up
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_estimate_q <= '0;
    end else begin
      dc_estimate_q <= NZC_SAMPLE_W'((estimate_q + ESTIMATE_W'(2 ** (FRAC_W - 1))) >>> FRAC_W);
    end
  end

  assign dc_estimate = dc_estimate_q;

endmodule

module nzc_ingest_power
  import nzc_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             beat_valid,
    input  nzc_cplx_t [NZC_BEAT_SAMPLES-1:0] beat_smp,
    input  logic      [                 4:0] window_log2,
    output logic      [     NZC_COUNT_W-1:0] power
);

  localparam int unsigned SQUARE_W = 2 * NZC_SAMPLE_W - 1;
  localparam int unsigned PAIR_W = SQUARE_W + 1;
  localparam int unsigned BEAT_W = PAIR_W + 1;
  localparam int unsigned HALF_W = 32;
  localparam int unsigned SUM_W = 2 * HALF_W;
  localparam int unsigned WINDOW_W = 32;

  // squares
  logic valid_p1;
  logic [SQUARE_W-1:0] square_p1[2 * NZC_BEAT_SAMPLES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p1 <= 1'b0;
    end else begin
      valid_p1 <= beat_valid;
    end
  end

  for (genvar index = 0; index < NZC_BEAT_SAMPLES; index++) begin : g_square
    // a square is at most 2^30, so the sign bit is always clear
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [2*NZC_SAMPLE_W-1:0] re_square;
    logic signed [2*NZC_SAMPLE_W-1:0] im_square;
    /* verilator lint_on UNUSEDSIGNAL */

    assign re_square = beat_smp[index].re * beat_smp[index].re;
    assign im_square = beat_smp[index].im * beat_smp[index].im;

    always_ff @(posedge clk) begin
      if (beat_valid) begin
        square_p1[2*index]   <= re_square[SQUARE_W-1:0];
        square_p1[2*index+1] <= im_square[SQUARE_W-1:0];
      end
    end
  end

  // per-sample sums
  logic valid_p2;
  logic [PAIR_W-1:0] pair_p2[NZC_BEAT_SAMPLES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p2 <= 1'b0;
    end else begin
      valid_p2 <= valid_p1;
    end
  end

  for (genvar index = 0; index < NZC_BEAT_SAMPLES; index++) begin : g_pair
    always_ff @(posedge clk) begin
      if (valid_p1) begin
        pair_p2[index] <= PAIR_W'(square_p1[2*index]) + PAIR_W'(square_p1[2*index+1]);
      end
    end
  end

  // beat sum and window position
  logic valid_p3;
  logic first_p3;
  logic last_p3;
  logic [4:0] window_log2_p3;
  logic [BEAT_W-1:0] beat_p3;
  logic [WINDOW_W-1:0] window_count_q;
  logic [WINDOW_W-1:0] window_mask;
  logic window_last;

  assign window_mask = WINDOW_W'((64'd1 << window_log2) - 64'd1);
  assign window_last = (window_count_q & window_mask) == window_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p3 <= 1'b0;
      first_p3 <= 1'b0;
      last_p3 <= 1'b0;
      window_log2_p3 <= '0;
      window_count_q <= '0;
    end else begin
      valid_p3 <= valid_p2;
      if (valid_p2) begin
        first_p3 <= window_count_q == '0;
        last_p3 <= window_last;
        window_log2_p3 <= window_log2;
        window_count_q <= window_last ? '0 : window_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_p2) begin
      beat_p3 <= BEAT_W'(pair_p2[0]) + BEAT_W'(pair_p2[1]);
    end
  end

  // window sum, low half
  logic [HALF_W-1:0] sum_low_q;
  logic [HALF_W:0] sum_low_next;
  logic carry_p4;
  logic beat_high_p4;
  logic valid_p4;
  logic first_p4;
  logic last_p4;
  logic [4:0] window_log2_p4;

  assign sum_low_next = (first_p3 ? '0 : {1'b0, sum_low_q}) + (HALF_W + 1)'(beat_p3[HALF_W-1:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_low_q <= '0;
      carry_p4 <= 1'b0;
      beat_high_p4 <= 1'b0;
      valid_p4 <= 1'b0;
      first_p4 <= 1'b0;
      last_p4 <= 1'b0;
      window_log2_p4 <= '0;
    end else begin
      valid_p4 <= valid_p3;
      if (valid_p3) begin
        sum_low_q <= sum_low_next[HALF_W-1:0];
        carry_p4 <= sum_low_next[HALF_W];
        beat_high_p4 <= beat_p3[BEAT_W-1];
        first_p4 <= first_p3;
        last_p4 <= last_p3;
        window_log2_p4 <= window_log2_p3;
      end
    end
  end

  // window sum, high half, one cycle behind the low half
  logic [HALF_W-1:0] sum_high_q;
  logic [HALF_W-1:0] sum_high_next;
  logic total_valid_p5;
  logic [SUM_W-1:0] total_p5;
  logic [4:0] window_log2_p5;

  assign sum_high_next = (first_p4 ? '0 : sum_high_q) + HALF_W'(carry_p4) + HALF_W'(beat_high_p4);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_high_q <= '0;
      total_valid_p5 <= 1'b0;
      window_log2_p5 <= '0;
    end else begin
      total_valid_p5 <= valid_p4 && last_p4;
      if (valid_p4) begin
        sum_high_q <= sum_high_next;
      end
      if (valid_p4 && last_p4) begin
        window_log2_p5 <= window_log2_p4;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_p4 && last_p4) begin
      total_p5 <= {sum_high_next, sum_low_q};
    end
  end

  // mean, shifted by window_log2 + 1 in two steps
  logic [5:0] shift_p5;
  logic [SUM_W-1:0] coarse_p6;
  logic [2:0] fine_shift_p6;
  logic total_valid_p6;
  logic [NZC_COUNT_W-1:0] power_q;
  // the mean is at most 2^31, so the high bits are always zero
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SUM_W-1:0] fine;
  /* verilator lint_on UNUSEDSIGNAL */

  assign shift_p5 = 6'(window_log2_p5) + 6'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_valid_p6 <= 1'b0;
      fine_shift_p6  <= '0;
    end else begin
      total_valid_p6 <= total_valid_p5;
      if (total_valid_p5) begin
        fine_shift_p6 <= shift_p5[2:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (total_valid_p5) begin
      coarse_p6 <= total_p5 >> {shift_p5[5:3], 3'b000};
    end
  end

  assign fine = coarse_p6 >> fine_shift_p6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_q <= '0;
    end else if (total_valid_p6) begin
      power_q <= fine[NZC_COUNT_W-1:0];
    end
  end

  assign power = power_q;

endmodule

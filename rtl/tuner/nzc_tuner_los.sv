module nzc_tuner_los
  import nzc_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            run,
    input  logic                            flush,
    input  logic      [                3:0] regs_los_window_log2,
    input  logic      [NZC_LOS_LEVEL_W-1:0] regs_los_assert,
    input  logic      [NZC_LOS_LEVEL_W-1:0] regs_los_release,
    input  logic                            fir_los_valid,
    input  nzc_cplx_t                       fir_los_sample,
    output logic                            los_out_level_q,
    output logic      [NZC_LOS_LEVEL_W-1:0] los_out_power_q
);

  localparam int unsigned WINDOW_MAX_LOG2 = 8;
  localparam int unsigned COUNT_W = WINDOW_MAX_LOG2 + 1;
  localparam int unsigned SQUARE_W = 2 * NZC_SAMPLE_W;
  localparam int unsigned ENERGY_W = SQUARE_W;
  localparam int unsigned SUM_W = ENERGY_W + WINDOW_MAX_LOG2;
  localparam int unsigned POWER_SHIFT = 15;
  localparam logic [SUM_W-1:0] LEVEL_MAX = SUM_W'((1 << NZC_LOS_LEVEL_W) - 1);

  logic [3:0] window_log2;
  logic [COUNT_W-1:0] window_length;
  logic [COUNT_W-1:0] count_q;
  logic [SUM_W-1:0] acc_q;
  logic [SUM_W-1:0] acc_next;
  logic window_close;
  logic [SUM_W-1:0] level_full;

  logic valid_s1;
  logic valid_s2;
  logic valid_s3;
  logic close_s4;
  logic close_s5;
  nzc_cplx_t sample_s1;
  logic [SQUARE_W-1:0] square_re_s2;
  logic [SQUARE_W-1:0] square_im_s2;
  logic [ENERGY_W-1:0] energy_s3;
  logic [SUM_W-1:0] sum_s4;
  logic [NZC_LOS_LEVEL_W-1:0] level_s5;

  assign window_log2 = (regs_los_window_log2 > 4'(WINDOW_MAX_LOG2)) ? 4'(WINDOW_MAX_LOG2) :
                       regs_los_window_log2;
  assign window_length = COUNT_W'(1) << window_log2;

  // the sample is registered before the squares, because a square does not fit behind the port
  // budget of half a period
  always_ff @(posedge clk) begin
    if (run && fir_los_valid) begin
      sample_s1 <= fir_los_sample;
    end
  end

  // squares
  // the data registers are reset, because the window sum and the hysteresis take them only under a
  // valid, and the netlist merges that select into the logic, so an unknown start value would leak out
  // of a run from X
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_re_s2 <= '0;
      square_im_s2 <= '0;
    end else if (run && valid_s1) begin
      square_re_s2 <= SQUARE_W'(sample_s1.re * sample_s1.re);
      square_im_s2 <= SQUARE_W'(sample_s1.im * sample_s1.im);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      energy_s3 <= '0;
    end else if (run && valid_s2) begin
      energy_s3 <= square_re_s2 + square_im_s2;
    end
  end

  // window sum
  assign window_close = (count_q + 1'b1) >= window_length;
  assign acc_next = acc_q + SUM_W'(energy_s3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_s4 <= '0;
    end else if (run && valid_s3 && window_close) begin
      sum_s4 <= acc_next;
    end
  end

  assign level_full = sum_s4 >> (POWER_SHIFT + 32'(window_log2));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_s5 <= '0;
    end else if (run && close_s4) begin
      level_s5 <= (level_full > LEVEL_MAX) ? NZC_LOS_LEVEL_W'(LEVEL_MAX) :
          NZC_LOS_LEVEL_W'(level_full);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      close_s4 <= 1'b0;
      close_s5 <= 1'b0;
      count_q <= '0;
      acc_q <= '0;
      los_out_level_q <= 1'b0;
      los_out_power_q <= '0;
    end else if (flush) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      close_s4 <= 1'b0;
      close_s5 <= 1'b0;
      count_q <= '0;
      acc_q <= '0;
      los_out_level_q <= 1'b0;
      los_out_power_q <= '0;
    end else if (run) begin
      valid_s1 <= fir_los_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      close_s4 <= valid_s3 && window_close;
      close_s5 <= close_s4;
      if (valid_s3) begin
        count_q <= window_close ? '0 : count_q + 1'b1;
        acc_q   <= window_close ? '0 : acc_next;
      end
      // hysteresis
      if (close_s5) begin
        los_out_power_q <= level_s5;
        if (!los_out_level_q && (level_s5 < regs_los_assert)) begin
          los_out_level_q <= 1'b1;
        end else if (los_out_level_q && (level_s5 >= regs_los_release)) begin
          los_out_level_q <= 1'b0;
        end
      end
    end
  end

endmodule

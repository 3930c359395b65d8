module nzc_mf_agc
  import nzc_pkg::*;
#(
    parameter int unsigned IDX_W = 12
) (
    input logic clk,
    input logic rst_n,

    // control
    input logic mf_agc_flush,
    input logic mf_agc_run,
    input logic mf_agc_copy,

    // settings of the next job, taken at the copy
    input logic                    mf_agc_enable,
    input logic                    mf_agc_hold,
    input logic                    mf_agc_coarse,
    input logic [             3:0] mf_agc_step_shift,
    input logic [            31:0] mf_agc_target,
    input logic [            31:0] mf_agc_tolerance,
    input logic [NZC_SAMPLE_W-1:0] mf_agc_gain,

    // filtered pairs
    input logic                    mf_agc_valid,
    input logic signed [IDX_W-1:0] mf_agc_index,
    input nzc_cplx_t   [      1:0] mf_agc_sample,
    input logic        [      3:0] mf_agc_sat,

    // gained pairs to the lead fifo
    output logic                           agc_mf_valid,
    output logic                           agc_mf_lane0,
    output logic signed [       IDX_W-1:0] agc_mf_index,
    output nzc_cplx_t   [             1:0] agc_mf_sample,
    output logic        [   NZC_SAT_W-1:0] agc_mf_sat,
    output logic        [NZC_SAMPLE_W-1:0] agc_mf_gain
);

  localparam int unsigned AGC_SAMPLES = 512;
  localparam int unsigned AGC_LATENCY = 32;
  localparam int unsigned GAIN_W = 16;
  localparam int unsigned POWER_W = 32;
  localparam int unsigned BLOCK_W = POWER_W + 6;

  typedef logic signed [NZC_SAMPLE_W-1:0] sample_t;
  typedef logic signed [IDX_W-1:0] idx_t;

  // settings
  logic agc_enable_q;
  logic agc_hold_q;
  logic agc_coarse_q;
  logic [3:0] agc_step_shift_q;
  logic [POWER_W:0] agc_hi_q;
  logic [POWER_W-1:0] agc_lo_q;
  logic [POWER_W-1:0] agc_quarter_q;
  logic [POWER_W+1:0] agc_four_q;

  // gain stage
  logic [GAIN_W-1:0] gain_apply_q;
  logic [GAIN_W-1:0] gain_q;
  logic switch_pending_q;
  idx_t switch_at_q;
  logic [GAIN_W-1:0] lane_gain[2];
  logic m9_valid_q;
  idx_t m9_index_q;
  logic signed [NZC_SAMPLE_W+GAIN_W:0] m9_prod_q[2][2];
  logic [3:0] m9_msat_q;
  logic write_en;
  logic write_lane0;
  nzc_cplx_t [1:0] write_sample;
  logic [3:0] write_zsat;

  // power measurement
  logic [1:0] q1_valid_q;
  idx_t q1_index_q;
  logic [2*NZC_SAMPLE_W-1:0] q1_square_q[2][2];
  logic [1:0] q2_valid_q;
  logic [1:0] q2_end_q;
  idx_t q2_index_q;
  logic [POWER_W-1:0] q2_power0_q;
  logic [POWER_W-1:0] q2_power1_q;
  logic [POWER_W:0] q2_pair_q;
  logic [BLOCK_W-1:0] block_acc_q;
  logic q3_done_q;
  logic [POWER_W-1:0] q3_mean_q;
  idx_t q3_end_q;
  logic q4_done_q;
  logic q4_up_q;
  logic q4_down_q;
  logic q4_double_q;
  logic q4_halve_q;
  logic [GAIN_W-1:0] q4_step_q;
  idx_t q4_end_q;

  always_ff @(posedge clk) begin
    if (mf_agc_copy) begin
      agc_enable_q <= mf_agc_enable;
      agc_hold_q <= mf_agc_hold;
      agc_coarse_q <= mf_agc_coarse;
      agc_step_shift_q <= mf_agc_step_shift;
      agc_hi_q <= {1'b0, mf_agc_target} + {1'b0, mf_agc_tolerance};
      agc_lo_q <= mf_agc_target - mf_agc_tolerance;
      agc_quarter_q <= mf_agc_target >> 2;
      agc_four_q <= {mf_agc_target, 2'b00};
    end
  end

  // gain, switched at the sample index the agc scheduled
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      lane_gain[lane] = gain_apply_q;
      if (switch_pending_q && (mf_agc_index + idx_t'(lane)) >= switch_at_q) begin
        lane_gain[lane] = gain_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m9_valid_q <= 1'b0;
    end else if (mf_agc_flush) begin
      m9_valid_q <= 1'b0;
    end else if (mf_agc_run) begin
      m9_valid_q <= mf_agc_valid && (mf_agc_index + idx_t'(1)) >= idx_t'(0);
    end
  end

  always_ff @(posedge clk) begin
    if (mf_agc_run) begin
      m9_index_q <= mf_agc_index;
      m9_msat_q  <= mf_agc_sat;
      for (int lane = 0; lane < 2; lane++) begin
        m9_prod_q[lane][0] <= mf_agc_sample[lane].re * $signed({1'b0, lane_gain[lane]});
        m9_prod_q[lane][1] <= mf_agc_sample[lane].im * $signed({1'b0, lane_gain[lane]});
      end
    end
  end

  // round by 10 and saturate
  function automatic sample_t gain_round(input logic signed [NZC_SAMPLE_W+GAIN_W:0] product,
                                         output logic hit);
    logic signed [NZC_SAMPLE_W+GAIN_W:0] rounded;
    rounded = (product + (NZC_SAMPLE_W + GAIN_W + 1)'(512)) >>> 10;
    hit = 1'b1;
    if (rounded > 32767) begin
      return sample_t'(32767);
    end else if (rounded < -32768) begin
      return sample_t'(-32768);
    end
    hit = 1'b0;
    return sample_t'(rounded);
  endfunction

  always_comb begin
    write_en = mf_agc_run && m9_valid_q;
    write_lane0 = m9_index_q >= idx_t'(0);
    for (int lane = 0; lane < 2; lane++) begin
      write_sample[lane].re = gain_round(m9_prod_q[lane][0], write_zsat[2*lane]);
      write_sample[lane].im = gain_round(m9_prod_q[lane][1], write_zsat[2*lane+1]);
    end
  end

  // saturations of the written samples
  assign agc_mf_sat = write_en ? NZC_SAT_W'($countones(
      {write_zsat[3:2], m9_msat_q[3:2]}
  )) + NZC_SAT_W'($countones(
      {write_zsat[1:0], m9_msat_q[1:0]} & {4{write_lane0}}
  )) : '0;

  // power of the first 512 samples, blocks of 64
  function automatic logic [2*NZC_SAMPLE_W-1:0] square(input sample_t value);
    logic signed [2*NZC_SAMPLE_W-1:0] wide;
    wide = 32'(value);
    return wide * wide;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q1_valid_q <= '0;
      q2_valid_q <= '0;
      q2_end_q   <= '0;
      q3_done_q  <= 1'b0;
      q4_done_q  <= 1'b0;
    end else begin
      q1_valid_q[0] <= write_en && write_lane0 && m9_index_q < idx_t'(AGC_SAMPLES);
      q1_valid_q[1] <= write_en && (m9_index_q + idx_t'(1)) < idx_t'(AGC_SAMPLES);
      q2_valid_q <= q1_valid_q;
      q2_end_q[0] <= q1_valid_q[0] && q1_index_q[5:0] == 6'd63;
      q2_end_q[1] <= q1_valid_q[1] && q1_index_q[5:0] == 6'd62;
      q3_done_q <= |q2_end_q;
      q4_done_q <= q3_done_q;
    end
  end

  always_ff @(posedge clk) begin
    q1_index_q <= m9_index_q;
    for (int lane = 0; lane < 2; lane++) begin
      q1_square_q[lane][0] <= square(write_sample[lane].re);
      q1_square_q[lane][1] <= square(write_sample[lane].im);
    end
    q2_index_q <= q1_index_q;
    q2_power0_q <= q1_valid_q[0] ? q1_square_q[0][0] + q1_square_q[0][1] : '0;
    q2_power1_q <= q1_valid_q[1] ? q1_square_q[1][0] + q1_square_q[1][1] : '0;
    q2_pair_q <= (q1_valid_q[0] ? {1'b0, q1_square_q[0][0]} + {1'b0, q1_square_q[0][1]} : '0) +
        (q1_valid_q[1] ? {1'b0, q1_square_q[1][0]} + {1'b0, q1_square_q[1][1]} : '0);
  end

  always_ff @(posedge clk) begin
    if (mf_agc_copy) begin
      block_acc_q <= '0;
    end else if (q2_end_q[0]) begin
      q3_mean_q <= POWER_W'((block_acc_q + BLOCK_W'(q2_power0_q)) >> 6);
      q3_end_q <= q2_index_q;
      block_acc_q <= BLOCK_W'(q2_power1_q);
    end else if (q2_end_q[1]) begin
      q3_mean_q <= POWER_W'((block_acc_q + BLOCK_W'(q2_pair_q)) >> 6);
      q3_end_q <= q2_index_q + idx_t'(1);
      block_acc_q <= '0;
    end else if (|q2_valid_q) begin
      block_acc_q <= block_acc_q + BLOCK_W'(q2_pair_q);
    end
  end

  always_ff @(posedge clk) begin
    if (q3_done_q) begin
      q4_up_q <= q3_mean_q < agc_lo_q;
      q4_down_q <= {1'b0, q3_mean_q} > agc_hi_q;
      q4_double_q <= agc_coarse_q && q3_mean_q < agc_quarter_q;
      q4_halve_q <= agc_coarse_q && {2'b00, q3_mean_q} > agc_four_q;
      q4_step_q <= (gain_q >> agc_step_shift_q) == '0 ? GAIN_W'(1) : gain_q >> agc_step_shift_q;
      q4_end_q <= q3_end_q;
    end
  end

  // gain update and switch point
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_q <= '0;
      gain_apply_q <= '0;
      switch_pending_q <= 1'b0;
      switch_at_q <= '0;
    end else if (mf_agc_copy) begin
      gain_q <= mf_agc_gain;
      gain_apply_q <= mf_agc_gain;
      switch_pending_q <= 1'b0;
    end else begin
      if (mf_agc_run && mf_agc_valid && switch_pending_q && (mf_agc_index + idx_t'(1)) >= switch_at_q) begin
        gain_apply_q <= gain_q;
        switch_pending_q <= 1'b0;
      end
      // a job with loss of signal keeps the gain it loaded
      if (q4_done_q && agc_enable_q && !agc_hold_q) begin
        // a job that starts from the initial gain doubles or halves it while 6 dB off the target
        if (q4_halve_q) begin
          gain_q <= gain_q > GAIN_W'(1) ? gain_q >> 1 : GAIN_W'(1);
        end else if (q4_double_q) begin
          gain_q <= gain_q[GAIN_W-1] ? '1 : gain_q == '0 ? GAIN_W'(1) : {gain_q[GAIN_W-2:0], 1'b0};
        end else if (q4_down_q) begin
          gain_q <= gain_q > q4_step_q ? gain_q - q4_step_q : GAIN_W'(1);
        end else if (q4_up_q) begin
          gain_q <= {1'b0, gain_q} + {1'b0, q4_step_q} > 17'hffff ? '1 : gain_q + q4_step_q;
        end
        switch_pending_q <= 1'b1;
        switch_at_q <= q4_end_q + idx_t'(AGC_LATENCY + 1);
      end
    end
  end

  assign agc_mf_valid  = write_en;
  assign agc_mf_lane0  = write_lane0;
  assign agc_mf_index  = m9_index_q;
  assign agc_mf_sample = write_sample;
  assign agc_mf_gain   = gain_q;

endmodule

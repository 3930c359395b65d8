module nzc_carrier_slip
  import nzc_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               job_start,
    input  logic               oqpsk,
    input  logic               load_valid,
    input  logic        [ 7:0] load_carry,
    input  logic               load_locked,
    input  logic               load_pending,
    input  logic               sym_valid,
    input  logic signed [31:0] sym_dp,
    input  logic signed [31:0] sym_di,
    input  logic signed [31:0] sym_df,
    input  logic               sym_lock,
    input  logic               sym_turn,
    input  logic               sample_valid_s6,
    input  logic               sample_sym_s6,
    output logic               slip_pulse,
    output logic        [ 7:0] save_carry,
    output logic               save_locked,
    output logic               save_pending,
    output logic               freq_sat
);

  localparam logic [6:0] WINDOW_LAST = 7'd127;
  localparam logic signed [9:0] MOVE_THR = 10'sd36;
  localparam logic signed [9:0] PAIR_THR = 10'sd40;

  logic [7:0] sym_index_q;
  logic window_first;
  logic signed [31:0] freq_base;
  logic signed [33:0] freq_sum;
  logic signed [31:0] freq_next;
  logic signed [31:0] freq_q;
  logic valid_s1;
  logic first_s1;
  logic last_s1;
  logic upper_s1;
  logic signed [31:0] dp_s1;
  logic signed [31:0] freq_s1;
  logic [31:0] move_q;
  logic valid_s2;
  logic first_s2;
  logic end_s2;
  logic upper_s2;
  logic turn_s1;
  logic turn_s2;
  logic found_s2;
  logic job_end_s2;
  logic locked_now_q;
  logic signed [7:0] move_turn;
  logic signed [7:0] high_q;
  logic signed [7:0] low_q;
  logic signed [7:0] high_base;
  logic signed [7:0] low_base;
  logic signed [7:0] high_now;
  logic signed [7:0] low_now;
  logic signed [9:0] swing;
  logic signed [8:0] pair_high_sum;
  logic signed [8:0] pair_low_sum;
  logic signed [8:0] pair_high;
  logic signed [8:0] pair_low;
  logic signed [9:0] pair_swing;
  logic slip_now;
  logic signed [7:0] carry_q;
  logic locked_q;
  logic pending_q;
  logic pulse_q;
  logic first_out_q;

  // frequency term since the window start
  assign window_first = sym_index_q[6:0] == '0;
  assign freq_base = window_first ? 32'sd0 : freq_q;
  assign freq_sum = 34'(freq_base) + 34'(sym_di) + 34'(sym_df);
  assign freq_sat = sym_valid && oqpsk && (freq_sum > 34'sh7fff_ffff || freq_sum < -34'sh8000_0000);
  assign freq_next = freq_sum > 34'sh7fff_ffff ? 32'sh7fff_ffff
      : (freq_sum < -34'sh8000_0000 ? 32'sh8000_0000 : freq_sum[31:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_index_q <= '0;
      valid_s1 <= 1'b0;
      turn_s1 <= 1'b0;
    end else begin
      if (job_start) begin
        sym_index_q <= '0;
      end else if (sym_valid) begin
        sym_index_q <= sym_index_q + 1'b1;
      end
      valid_s1 <= sym_valid && oqpsk;
      turn_s1  <= sym_valid && oqpsk && sym_turn;
    end
  end

  always_ff @(posedge clk) begin
    if (sym_valid && oqpsk) begin
      freq_q <= freq_next;
      freq_s1 <= freq_next;
      dp_s1 <= sym_dp;
      first_s1 <= window_first;
      last_s1 <= sym_index_q[6:0] == WINDOW_LAST;
      upper_s1 <= sym_index_q[7];
    end
  end

  // phase movement, wrapping like the phase itself
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_q   <= '0;
      valid_s2 <= 1'b0;
      first_s2 <= 1'b0;
      end_s2   <= 1'b0;
      upper_s2 <= 1'b0;
      turn_s2  <= 1'b0;
    end else begin
      if (valid_s1) begin
        move_q <= (first_s1 ? 32'd0 : move_q) + 32'(dp_s1) + (32'(freq_s1) << 1);
      end
      valid_s2 <= valid_s1;
      first_s2 <= first_s1;
      end_s2   <= valid_s1 && last_s1;
      upper_s2 <= upper_s1;
      turn_s2  <= turn_s1;
    end
  end

  // extremes of the movement, the window start counting as zero
  assign move_turn = move_q[31:24];
  assign high_base = first_s2 ? 8'sd0 : high_q;
  assign low_base  = first_s2 ? 8'sd0 : low_q;
  assign high_now  = move_turn > high_base ? move_turn : high_base;
  assign low_now   = move_turn < low_base ? move_turn : low_base;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_q <= '0;
      low_q  <= '0;
    end else if (valid_s2) begin
      high_q <= high_now;
      low_q  <= low_now;
    end
  end

  // window decision: the excursion of the window, and of the pair with the window before, which
  // enters by its end value
  assign swing = 10'(high_now) - 10'(low_now);
  assign pair_high_sum = 9'(carry_q) + 9'(high_now);
  assign pair_low_sum = 9'(carry_q) + 9'(low_now);
  assign pair_high = pair_high_sum > 0 ? pair_high_sum : 9'sd0;
  assign pair_low = pair_low_sum < 0 ? pair_low_sum : 9'sd0;
  assign pair_swing = 10'(pair_high) - 10'(pair_low);
  assign slip_now = (locked_now_q && swing >= MOVE_THR) || (locked_q && pair_swing >= PAIR_THR);

  // the loop's own quarter turn is reported as a slip too
  assign found_s2 = (end_s2 && slip_now) || turn_s2;
  assign job_end_s2 = end_s2 && upper_s2;

  // a slip found after the job's last position marks the first symbol of the carrier's next job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_now_q <= 1'b0;
      carry_q <= '0;
      locked_q <= 1'b0;
      pending_q <= 1'b0;
      pulse_q <= 1'b0;
      first_out_q <= 1'b0;
    end else begin
      pulse_q <= 1'b0;
      if (load_valid) begin
        carry_q   <= load_carry;
        locked_q  <= load_locked;
        pending_q <= load_pending;
      end else if (end_s2 || turn_s2) begin
        if (end_s2) begin
          carry_q  <= slip_now ? '0 : move_turn;
          locked_q <= locked_now_q;
        end
        if (found_s2 && job_end_s2) begin
          pending_q <= 1'b1;
        end
        pulse_q <= found_s2 && !job_end_s2;
      end else if (first_out_q && sample_valid_s6 && sample_sym_s6) begin
        pending_q <= 1'b0;
      end
      if (sym_valid && oqpsk && window_first) begin
        locked_now_q <= sym_lock;
      end
      if (job_start) begin
        first_out_q <= 1'b1;
      end else if (sample_valid_s6 && sample_sym_s6) begin
        first_out_q <= 1'b0;
      end
    end
  end

  assign slip_pulse   = pulse_q || (first_out_q && pending_q && sample_valid_s6 && sample_sym_s6);
  assign save_carry   = oqpsk ? carry_q : '0;
  assign save_locked  = oqpsk && locked_q;
  assign save_pending = oqpsk && pending_q;

endmodule

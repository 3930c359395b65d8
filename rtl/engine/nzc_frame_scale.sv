module nzc_frame_scale
  import nzc_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  logic            start,
    input  logic     [15:0] est_amplitude,
    input  logic     [31:0] est_power,
    input  nzc_mod_e        modulation,
    input  logic     [ 3:0] llr_frac,
    output logic            done,
    output logic     [15:0] scale,
    output logic     [ 5:0] shift,
    output logic     [15:0] snr,
    output logic     [15:0] noise_var,
    output logic            noise_var_sat
);

  localparam int unsigned STEPS = 14;
  localparam logic [15:0] GAIN_BPSK = 16'd32768;
  localparam logic [15:0] GAIN_QPSK = 16'd23170;
  localparam logic [15:0] GAIN8PSK = 16'd16384;
  localparam logic [11:0] DB_PER_LOG = 12'd3083;

  logic busy_q;
  logic [3:0] step_q;
  logic [15:0] amp_q;
  logic [31:0] amp2_q;
  logic [31:0] noise_q;
  logic [4:0] noise_exp_q;
  logic [15:0] mant_q;
  logic [15:0] seed_q;
  logic [16:0] t_q;
  logic [16:0] y1_q;
  logic [17:0] g_q;
  logic [33:0] q_q;
  logic [5:0] q_exp_q;
  logic signed [12:0] log_amp_q;
  logic signed [12:0] log_noise_q;
  logic signed [25:0] snr_prod_q;
  logic [5:0] recip_idx;
  logic [15:0] recip_seed;
  logic [5:0] log_idx;
  logic [5:0] log_frac;
  logic [31:0] log_arg;
  logic [4:0] log_exp;
  logic [15:0] gain;

  function automatic logic [5:0] msb_index(input logic [33:0] value);
    logic [5:0] index;
    index = '0;
    for (int i = 0; i < 34; i++) begin
      if (value[i]) index = 6'(i);
    end
    return index;
  endfunction

  function automatic logic [5:0] below_lead(input logic [31:0] value, input logic [4:0] exponent);
    return 6'({value, 6'd0} >> exponent);
  endfunction

  nzc_frame_tables u_tables (
      .recip_idx (recip_idx),
      .recip_seed(recip_seed),
      .log_idx   (log_idx),
      .log_frac  (log_frac)
  );

  assign recip_idx = mant_q[14:9];
  assign log_arg = step_q == 4'd3 ? amp2_q : noise_q;
  assign log_exp = msb_index(34'(log_arg)) [4:0];
  assign log_idx = below_lead(log_arg, log_exp);
  assign gain = modulation == NZC_MOD_BPSK ? GAIN_BPSK : (modulation == NZC_MOD_8PSK ? GAIN8PSK : GAIN_QPSK);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      step_q <= '0;
      done   <= 1'b0;
    end else begin
      done <= 1'b0;
      if (start) begin
        busy_q <= 1'b1;
        step_q <= '0;
      end else if (busy_q) begin
        step_q <= step_q + 1'b1;
        if (step_q == 4'(STEPS - 1)) begin
          busy_q <= 1'b0;
          done   <= 1'b1;
        end
      end
    end
  end

  // one operation a step
  always_ff @(posedge clk) begin
    if (start) begin
      amp_q <= est_amplitude == '0 ? 16'd1 : est_amplitude;
    end else if (busy_q) begin
      case (step_q)
        4'd0: amp2_q <= amp_q * amp_q;
        4'd1: noise_q <= est_power > amp2_q + 32'd1 ? est_power - amp2_q : 32'd2;
        4'd2: begin
          noise_exp_q <= msb_index(34'(noise_q)) [4:0];
        end
        4'd3: begin
          mant_q <= noise_exp_q >= 5'd15 ? 16'(noise_q >> (noise_exp_q - 5'd15))
                                          : 16'(noise_q << (5'd15 - noise_exp_q));
          log_amp_q <= 13'({log_exp, 6'd0}) + 13'(log_frac);
        end
        4'd4: begin
          seed_q <= recip_seed;
          log_noise_q <= 13'({log_exp, 6'd0}) + 13'(log_frac);
        end
        4'd5: t_q <= 17'((32'(mant_q) * 32'(seed_q)) >> 15);
        4'd6: y1_q <= 17'((33'(seed_q) * (33'd65536 - 33'(t_q))) >> 15);
        4'd7: g_q <= 18'((34'(y1_q) * 34'(gain)) >> 13);
        4'd8: q_q <= 34'(amp_q) * 34'(g_q);
        4'd9: q_exp_q <= msb_index(q_q);
        4'd10: begin
          scale <= q_exp_q > 6'd15 ? 16'(q_q >> (q_exp_q - 6'd15)) : q_q[15:0];
          snr_prod_q <= 26'(log_amp_q - log_noise_q) * $signed({14'd0, DB_PER_LOG});
        end
        4'd11: begin
          logic signed [8:0] frac_shift;
          frac_shift = 9'sd15 + 9'(noise_exp_q) - 9'(llr_frac) - (q_exp_q > 6'd15 ? 9'(q_exp_q - 6'd15) : 9'sd0);
          shift <= frac_shift < 0 ? 6'd0 : 6'(frac_shift);
          snr   <= 16'((snr_prod_q + 26'sd128) >>> 8);
        end
        4'd12: begin
          noise_var_sat <= |noise_q[31:27];
          noise_var <= |noise_q[31:27] ? 16'hffff : noise_q[26:11];
        end
        default: begin
        end
      endcase
    end
  end

endmodule

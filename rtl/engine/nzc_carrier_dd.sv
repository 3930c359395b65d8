module nzc_carrier_dd
  import nzc_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            rot_valid_s3,
    input  logic signed [             15:0] cos_s3,
    input  logic signed [             15:0] sin_s3,
    input  logic                            sample_valid_s6,
    input  logic                            sample_sym_s6,
    input  logic                            sample_known_s6,
    input  nzc_cplx_t                       z_s6,
    input  nzc_mod_e                        modulation,
    input  logic        [             14:0] cfg_ref,
    input  logic                            lock,
    input  logic        [NZC_CARRIER_W-1:0] carrier,
    output logic                            carrier_eq_err_valid,
    output nzc_eq_err_t                     carrier_eq_err,
    output logic        [              1:0] err_sat
);

  localparam logic [14:0] TAN_EIGHTH = 15'd27146;
  localparam logic [14:0] COS_QUARTER = 15'd23170;

  // rotation of the sample, carried to the decision
  logic [1:0] rot_valid_q;
  logic signed [15:0] cos_s4;
  logic signed [15:0] sin_s4;
  logic signed [15:0] cos_s5;
  logic signed [15:0] sin_s5;
  logic signed [15:0] cos_s6;
  logic signed [15:0] sin_s6;

  // decision and error
  logic take_s6;
  logic oqpsk;
  logic [16:0] abs_re_s6;
  logic [16:0] abs_im_s6;
  logic [14:0] ref_diag_q;
  logic valid_s7;
  logic oqpsk_s7;
  logic odd_s7;
  logic known_s7;
  logic known_s8;
  logic known_s9;
  logic known_s10;
  logic known_s11;
  nzc_cplx_t z_s7;
  logic signed [15:0] cos_s7;
  logic signed [15:0] sin_s7;
  logic [16:0] abs_re_s7;
  logic [16:0] abs_im_s7;
  logic [31:0] tan_re_s7;
  logic [31:0] tan_im_s7;
  logic axis_re;
  logic axis_im;
  logic signed [15:0] dec_re;
  logic signed [15:0] dec_im;
  logic signed [16:0] err_re;
  logic signed [16:0] err_im;
  logic valid_s8;
  logic signed [16:0] err_re_s8;
  logic signed [16:0] err_im_s8;
  logic signed [15:0] cos_s8;
  logic signed [15:0] sin_s8;
  logic valid_s9;
  logic signed [32:0] prod_rc_s9;
  logic signed [32:0] prod_is_s9;
  logic signed [32:0] prod_ic_s9;
  logic signed [32:0] prod_rs_s9;
  logic valid_s10;
  logic signed [18:0] sum_re_s10;
  logic signed [18:0] sum_im_s10;
  logic valid_s11;
  logic sat_re;
  logic sat_im;
  nzc_cplx_t err_s11;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_valid_q <= '0;
    end else begin
      rot_valid_q <= {rot_valid_q[0], rot_valid_s3};
    end
  end

  always_ff @(posedge clk) begin
    if (rot_valid_s3) begin
      cos_s4 <= cos_s3;
      sin_s4 <= sin_s3;
    end
    if (rot_valid_q[0]) begin
      cos_s5 <= cos_s4;
      sin_s5 <= sin_s4;
    end
    if (rot_valid_q[1]) begin
      cos_s6 <= cos_s5;
      sin_s6 <= sin_s5;
    end
  end

  // which samples carry an error
  assign oqpsk = modulation == NZC_MOD_OQPSK;
  assign take_s6 = sample_valid_s6 && (sample_sym_s6 || oqpsk);
  assign abs_re_s6 = z_s6.re < 0 ? 17'(-18'(z_s6.re)) : 17'(z_s6.re);
  assign abs_im_s6 = z_s6.im < 0 ? 17'(-18'(z_s6.im)) : 17'(z_s6.im);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_diag_q <= '0;
    end else begin
      ref_diag_q <= 15'((30'(cfg_ref) * 30'(COS_QUARTER) + 30'd16384) >> 15);
    end
  end

  // stage 7: sector products
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s7 <= 1'b0;
    end else begin
      valid_s7 <= take_s6;
    end
  end

  always_ff @(posedge clk) begin
    if (take_s6) begin
      oqpsk_s7 <= oqpsk;
      odd_s7 <= sample_sym_s6;
      known_s7 <= sample_known_s6;
      z_s7 <= z_s6;
      cos_s7 <= cos_s6;
      sin_s7 <= sin_s6;
      abs_re_s7 <= abs_re_s6;
      abs_im_s7 <= abs_im_s6;
      tan_re_s7 <= 32'(abs_re_s6) * 32'(TAN_EIGHTH);
      tan_im_s7 <= 32'(abs_im_s6) * 32'(TAN_EIGHTH);
    end
  end

  // stage 8: decision and distance
  assign axis_re = {abs_im_s7, 16'd0} < {1'b0, tan_re_s7};
  assign axis_im = {abs_re_s7, 16'd0} < {1'b0, tan_im_s7};

  always_comb begin
    if (modulation == NZC_MOD_BPSK || (modulation == NZC_MOD_8PSK && axis_re)) begin
      dec_re = z_s7.re < 0 ? -16'(cfg_ref) : 16'(cfg_ref);
      dec_im = '0;
    end else if (modulation == NZC_MOD_8PSK && axis_im) begin
      dec_re = '0;
      dec_im = z_s7.im < 0 ? -16'(cfg_ref) : 16'(cfg_ref);
    end else begin
      dec_re = z_s7.re < 0 ? -16'(ref_diag_q) : 16'(ref_diag_q);
      dec_im = z_s7.im < 0 ? -16'(ref_diag_q) : 16'(ref_diag_q);
    end
  end

  assign err_re = oqpsk_s7 && !odd_s7 ? '0 : 17'(dec_re) - 17'(z_s7.re);
  assign err_im = oqpsk_s7 && odd_s7 ? '0 : 17'(dec_im) - 17'(z_s7.im);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s8  <= 1'b0;
      valid_s9  <= 1'b0;
      valid_s10 <= 1'b0;
      valid_s11 <= 1'b0;
    end else begin
      valid_s8  <= valid_s7;
      valid_s9  <= valid_s8;
      valid_s10 <= valid_s9;
      valid_s11 <= valid_s10;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s7) begin
      known_s8 <= known_s7;
      err_re_s8 <= err_re;
      err_im_s8 <= err_im;
      cos_s8 <= cos_s7;
      sin_s8 <= sin_s7;
    end
  end

  // stage 9 and 10: turn back by the applied phase
  always_ff @(posedge clk) begin
    if (valid_s8) begin
      known_s9   <= known_s8;
      prod_rc_s9 <= err_re_s8 * cos_s8;
      prod_is_s9 <= err_im_s8 * sin_s8;
      prod_ic_s9 <= err_im_s8 * cos_s8;
      prod_rs_s9 <= err_re_s8 * sin_s8;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s9) begin
      known_s10  <= known_s9;
      sum_re_s10 <= 19'((34'(prod_rc_s9) - 34'(prod_is_s9) + 34'sd16384) >>> 15);
      sum_im_s10 <= 19'((34'(prod_ic_s9) + 34'(prod_rs_s9) + 34'sd16384) >>> 15);
    end
  end

  // stage 11: saturate
  assign sat_re = sum_re_s10 > 19'sd32767 || sum_re_s10 < -19'sd32768;
  assign sat_im = sum_im_s10 > 19'sd32767 || sum_im_s10 < -19'sd32768;

  always_ff @(posedge clk) begin
    if (valid_s10) begin
      known_s11  <= known_s10;
      err_s11.re <= sat_re ? (sum_re_s10 < 0 ? -16'sd32768 : 16'sd32767) : sum_re_s10[15:0];
      err_s11.im <= sat_im ? (sum_im_s10 < 0 ? -16'sd32768 : 16'sd32767) : sum_im_s10[15:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_sat <= '0;
    end else begin
      err_sat <= valid_s10 ? {sat_im, sat_re} : 2'b00;
    end
  end

  // stage 12: output with the lock flag as it stands
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carrier_eq_err_valid <= 1'b0;
    end else begin
      carrier_eq_err_valid <= valid_s11;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s11) begin
      carrier_eq_err <= '{carrier: carrier, dd: lock, known: known_s11, err: err_s11};
    end
  end

endmodule

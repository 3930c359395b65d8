module nzc_carrier_rotate
  import nzc_pkg::*;
#(
    parameter int unsigned DELAY = 6
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  in_valid,
    input  nzc_stage_t            in_sample,
    input  logic                  in_known,
    input  logic                  in_framed,
    input  logic           [31:0] theta,
    output logic                  valid_s6,
    output logic                  tok_s6,
    output logic                  last_s6,
    output logic                  sym_s6,
    output logic                  known_s6,
    output logic                  framed_s6,
    output nzc_stage_evt_t        evt_s6,
    output logic                  rot_valid_s3,
    output logic signed    [15:0] cos_s3,
    output logic signed    [15:0] sin_s3,
    output nzc_cplx_t             z_s6,
    output logic           [ 1:0] sat_s6
);

  typedef struct packed {
    logic valid;
    logic tok;
    logic last;
    logic sym;
    logic known;
    logic framed;
    nzc_stage_evt_t evt;
  } beat_ctl_t;

  logic in_sample_en;
  beat_ctl_t ctl_q[DELAY];
  nzc_cplx_t sample_s1;
  nzc_cplx_t sample_s2;
  nzc_cplx_t sample_s3;
  logic [10:0] theta_s1;
  logic [10:0] theta_now;
  logic [9:0] idx_s2;
  logic signed [15:0] cos_value;
  logic signed [15:0] sin_value;
  logic signed [31:0] prod_rc_s4;
  logic signed [31:0] prod_is_s4;
  logic signed [31:0] prod_ic_s4;
  logic signed [31:0] prod_rs_s4;
  logic signed [17:0] sum_re_s5;
  logic signed [17:0] sum_im_s5;
  logic signed [17:0] round_re;
  logic signed [17:0] round_im;
  logic sat_re;
  logic sat_im;

  assign in_sample_en = in_valid && !in_sample.tok;

  // control delay line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < DELAY; i++) begin
        ctl_q[i] <= '0;
      end
    end else begin
      ctl_q[0] <= '{
          valid: in_valid,
          tok: in_sample.tok,
          last: in_sample.last,
          sym: in_sample.sym,
          known: in_sample_en && in_known,
          framed: in_sample_en && in_framed,
          evt: in_sample.evt
      };
      for (int i = 1; i < DELAY; i++) begin
        ctl_q[i] <= ctl_q[i-1];
      end
    end
  end

  // stage 1: phase of this position
  assign theta_now = 11'(theta >> 21);

  always_ff @(posedge clk) begin
    if (in_sample_en) begin
      sample_s1 <= in_sample.data;
      theta_s1  <= theta_now;
    end
  end

  // stage 2: rounded table index
  always_ff @(posedge clk) begin
    if (ctl_q[0].valid && !ctl_q[0].tok) begin
      sample_s2 <= sample_s1;
      idx_s2 <= theta_s1[10:1] + 10'(theta_s1[0]);
    end
  end

  // stage 3: sine and cosine
  nzc_carrier_sincos u_sincos (
      .idx      (idx_s2),
      .cos_value(cos_value),
      .sin_value(sin_value)
  );

  always_ff @(posedge clk) begin
    if (ctl_q[1].valid && !ctl_q[1].tok) begin
      sample_s3 <= sample_s2;
      cos_s3 <= cos_value;
      sin_s3 <= sin_value;
    end
  end

  // stage 4: products
  always_ff @(posedge clk) begin
    if (ctl_q[2].valid && !ctl_q[2].tok) begin
      prod_rc_s4 <= sample_s3.re * cos_s3;
      prod_is_s4 <= sample_s3.im * sin_s3;
      prod_ic_s4 <= sample_s3.im * cos_s3;
      prod_rs_s4 <= sample_s3.re * sin_s3;
    end
  end

  // stage 5: sums with the rounding half
  always_ff @(posedge clk) begin
    if (ctl_q[3].valid && !ctl_q[3].tok) begin
      sum_re_s5 <= 18'((33'(prod_rc_s4) + 33'(prod_is_s4) + 33'sd16384) >>> 15);
      sum_im_s5 <= 18'((33'(prod_ic_s4) - 33'(prod_rs_s4) + 33'sd16384) >>> 15);
    end
  end

  // stage 6: scale and saturate
  assign round_re = sum_re_s5;
  assign round_im = sum_im_s5;
  assign sat_re   = round_re > 18'sd32767 || round_re < -18'sd32768;
  assign sat_im   = round_im > 18'sd32767 || round_im < -18'sd32768;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_s6 <= '0;
    end else begin
      sat_s6 <= '0;
      if (ctl_q[4].valid && !ctl_q[4].tok) begin
        sat_s6 <= {sat_im, sat_re};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_q[4].valid) begin
      if (ctl_q[4].tok) begin
        z_s6 <= '0;
      end else begin
        z_s6.re <= sat_re ? (round_re < 0 ? -16'sd32768 : 16'sd32767) : round_re[15:0];
        z_s6.im <= sat_im ? (round_im < 0 ? -16'sd32768 : 16'sd32767) : round_im[15:0];
      end
    end
  end

  assign valid_s6 = ctl_q[DELAY-1].valid;
  assign tok_s6 = ctl_q[DELAY-1].tok;
  assign last_s6 = ctl_q[DELAY-1].last;
  assign sym_s6 = ctl_q[DELAY-1].sym;
  assign known_s6 = ctl_q[DELAY-1].known;
  assign framed_s6 = ctl_q[DELAY-1].framed;
  assign evt_s6 = ctl_q[DELAY-1].evt;
  assign rot_valid_s3 = ctl_q[2].valid && !ctl_q[2].tok;

endmodule

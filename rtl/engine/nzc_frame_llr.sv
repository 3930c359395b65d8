module nzc_frame_llr
  import nzc_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                in_valid,
    input  nzc_cplx_t           in_sample,
    input  logic                in_rotate,
    input  logic         [ 2:0] in_rotation,
    input  logic                in_payload,
    input  logic                in_known,
    input  logic                in_frame_start,
    input  nzc_mod_e            job_modulation,
    input  logic         [15:0] job_scale,
    input  logic         [ 5:0] job_shift,
    output logic                power_valid,
    output logic         [23:0] power_value,
    output logic                radial_valid,
    output logic         [16:0] radial_value,
    output logic                llr_valid,
    output nzc_out_llr_t        llr_entry,
    output logic                llr_next,
    output logic         [ 1:0] rot_sat,
    output logic         [ 1:0] llr_sat,
    output logic                hard_mismatch
);

  localparam int unsigned STAGES = 12;
  localparam logic signed [15:0] INV_SQRT2 = 16'sd23170;

  typedef logic signed [17:0] metric_t;

  typedef struct packed {
    logic valid;
    logic payload;
    logic known;
    logic frame_start;
  } side_t;

  side_t side_q[STAGES];
  logic odd_r1;
  logic signed [16:0] w_re_r1;
  logic signed [16:0] w_im_r1;
  logic signed [17:0] a_r1;
  logic signed [17:0] b_r1;
  logic odd_r2;
  logic signed [16:0] w_re_r2;
  logic signed [16:0] w_im_r2;
  logic signed [33:0] pa_r2;
  logic signed [33:0] pb_r2;
  logic signed [16:0] hr_re;
  logic signed [16:0] hr_im;
  logic signed [16:0] pick_re;
  logic signed [16:0] pick_im;
  nzc_cplx_t z_r3;
  logic [1:0] rot_sat_r3;
  logic signed [16:0] s1_l1;
  logic signed [16:0] s3_l1;
  logic [31:0] re2_l1;
  logic [31:0] im2_l1;
  nzc_cplx_t z_l1;
  logic signed [32:0] p1_l2;
  logic signed [32:0] p3_l2;
  logic [23:0] power_l2;
  nzc_cplx_t z_l2;
  metric_t c1_l3;
  metric_t c3_l3;
  nzc_cplx_t z_l3;
  metric_t max_a_l4[3];
  metric_t max_b_l4[3];
  logic [16:0] radial_l4;
  metric_t d_l5[3];
  logic signed [34:0] t_l6[3];
  logic signed [47:0] v_l7[3];
  logic [5:0] shift_l7;
  logic signed [47:0] shifted[3];
  logic [NZC_LLR_W-1:0] llr_l8[3];
  logic [2:0] clamp_l8;
  logic [2:0] hard_l8;
  logic [2:0] hard_l7;
  logic [2:0] hard_l6;
  logic [1:0] count;

  function automatic metric_t max2(input metric_t a, input metric_t b);
    return a > b ? a : b;
  endfunction

  function automatic metric_t max4(input metric_t a, input metric_t b, input metric_t c,
                                   input metric_t d);
    return max2(max2(a, b), max2(c, d));
  endfunction

  function automatic logic signed [15:0] sat16(input logic signed [17:0] value, output logic sat);
    sat = value > 18'sd32767 || value < -18'sd32768;
    if (value > 18'sd32767) return 16'sd32767;
    if (value < -18'sd32768) return -16'sd32768;
    return value[15:0];
  endfunction

  assign count = job_modulation == NZC_MOD_BPSK ? 2'd1 : (job_modulation == NZC_MOD_8PSK ? 2'd3 : 2'd2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < STAGES; i++) begin
        side_q[i] <= '0;
      end
    end else begin
      side_q[0] <= '{
          valid: in_valid,
          payload: in_payload,
          known: in_known,
          frame_start: in_frame_start
      };
      for (int i = 1; i < STAGES; i++) begin
        side_q[i] <= side_q[i-1];
      end
    end
  end

  // r1: quadrant turn, then the sums for an odd rotation
  always_ff @(posedge clk) begin
    if (in_valid) begin
      logic signed [16:0] re;
      logic signed [16:0] im;
      logic signed [16:0] tmp;
      re = 17'(in_sample.re);
      im = 17'(in_sample.im);
      if (in_rotate) begin
        for (int k = 0; k < 3; k++) begin
          if (k < int'(in_rotation[2:1])) begin
            tmp = re;
            re  = im;
            im  = -tmp;
          end
        end
      end
      odd_r1  <= in_rotate && in_rotation[0];
      w_re_r1 <= re;
      w_im_r1 <= im;
      a_r1    <= 18'(re) + 18'(im);
      b_r1    <= 18'(im) - 18'(re);
    end
  end

  // r2: products by 1 / sqrt 2
  always_ff @(posedge clk) begin
    if (side_q[0].valid) begin
      odd_r2  <= odd_r1;
      w_re_r2 <= w_re_r1;
      w_im_r2 <= w_im_r1;
      pa_r2   <= 34'(a_r1) * 34'(INV_SQRT2);
      pb_r2   <= 34'(b_r1) * 34'(INV_SQRT2);
    end
  end

  // r3: rounded and saturated
  assign hr_re   = 17'((pa_r2 + 34'sd16384) >>> 15);
  assign hr_im   = 17'((pb_r2 + 34'sd16384) >>> 15);
  assign pick_re = odd_r2 ? hr_re : w_re_r2;
  assign pick_im = odd_r2 ? hr_im : w_im_r2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_sat_r3 <= '0;
    end else begin
      rot_sat_r3 <= '0;
      if (side_q[1].valid) begin
        rot_sat_r3[0] <= pick_re > 17'sd32767 || pick_re < -17'sd32768;
        rot_sat_r3[1] <= pick_im > 17'sd32767 || pick_im < -17'sd32768;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (side_q[1].valid) begin
      logic unused_sat;
      z_r3.re <= sat16(18'(pick_re), unused_sat);
      z_r3.im <= sat16(18'(pick_im), unused_sat);
    end
  end

  assign rot_sat = rot_sat_r3;

  // l1: diagonal sums and squares
  always_ff @(posedge clk) begin
    if (side_q[2].valid) begin
      z_l1   <= z_r3;
      s1_l1  <= 17'(z_r3.re) + 17'(z_r3.im);
      s3_l1  <= 17'(z_r3.im) - 17'(z_r3.re);
      re2_l1 <= 32'(z_r3.re * z_r3.re);
      im2_l1 <= 32'(z_r3.im * z_r3.im);
    end
  end

  // l2: diagonal products and power
  always_ff @(posedge clk) begin
    if (side_q[3].valid) begin
      z_l2 <= z_l1;
      p1_l2 <= 33'(s1_l1) * 33'(INV_SQRT2);
      p3_l2 <= 33'(s3_l1) * 33'(INV_SQRT2);
      power_l2 <= 24'((33'(re2_l1) + 33'(im2_l1)) >> 8);
    end
  end

  assign power_valid = side_q[4].valid;
  assign power_value = power_l2;

  // l3: diagonal projections
  always_ff @(posedge clk) begin
    if (side_q[4].valid) begin
      z_l3  <= z_l2;
      c1_l3 <= 18'((p1_l2 + 33'sd16384) >>> 15);
      c3_l3 <= 18'((p3_l2 + 33'sd16384) >>> 15);
    end
  end

  // l4: maxima of the bit partitions
  always_ff @(posedge clk) begin
    if (side_q[5].valid) begin
      metric_t c[8];
      metric_t radial;
      c[0] = 18'(z_l3.re);
      c[2] = 18'(z_l3.im);
      c[4] = -18'(z_l3.re);
      c[6] = -18'(z_l3.im);
      c[1] = c1_l3;
      c[3] = c3_l3;
      c[5] = -c1_l3;
      c[7] = -c3_l3;
      case (job_modulation)
        NZC_MOD_8PSK: begin
          max_a_l4[0] <= max4(c[0], c[1], c[2], c[3]);
          max_b_l4[0] <= max4(c[4], c[5], c[6], c[7]);
          max_a_l4[1] <= max4(c[0], c[1], c[6], c[7]);
          max_b_l4[1] <= max4(c[2], c[3], c[4], c[5]);
          max_a_l4[2] <= max4(c[0], c[3], c[4], c[7]);
          max_b_l4[2] <= max4(c[1], c[2], c[5], c[6]);
          radial = max2(max4(c[0], c[1], c[2], c[3]), max4(c[4], c[5], c[6], c[7]));
        end
        NZC_MOD_BPSK: begin
          max_a_l4[0] <= c[0];
          max_b_l4[0] <= '0;
          max_a_l4[1] <= '0;
          max_b_l4[1] <= '0;
          max_a_l4[2] <= '0;
          max_b_l4[2] <= '0;
          radial = max2(c[0], c[4]);
        end
        default: begin
          max_a_l4[0] <= c[0];
          max_b_l4[0] <= '0;
          max_a_l4[1] <= c[2];
          max_b_l4[1] <= '0;
          max_a_l4[2] <= '0;
          max_b_l4[2] <= '0;
          radial = max4(c[1], c[3], c[5], c[7]);
        end
      endcase
      // unique-word and pilot symbols are bpsk on the real axis for every modulation
      radial_l4 <= 17'(side_q[5].known ? max2(c[0], c[4]) : radial);
    end
  end

  // l5: bit metrics
  always_ff @(posedge clk) begin
    if (side_q[6].valid) begin
      for (int b = 0; b < 3; b++) begin
        d_l5[b] <= max_a_l4[b] - max_b_l4[b];
      end
      radial_value <= radial_l4;
    end
  end

  assign radial_valid = side_q[7].valid;

  // l6: scale
  always_ff @(posedge clk) begin
    if (side_q[7].valid) begin
      for (int b = 0; b < 3; b++) begin
        t_l6[b] <= 35'(d_l5[b]) * 35'({1'b0, job_scale});
        hard_l6[b] <= d_l5[b] < 0;
      end
    end
  end

  // l7: rounding half
  always_ff @(posedge clk) begin
    if (side_q[8].valid) begin
      shift_l7 <= job_shift;
      hard_l7  <= hard_l6;
      for (int b = 0; b < 3; b++) begin
        v_l7[b] <= 48'(t_l6[b]) + (job_shift == '0 ? 48'sd0 : 48'sd1 <<< (job_shift - 1'b1));
      end
    end
  end

  // l8: shift, clamp, at least one unit
  always_comb begin
    for (int b = 0; b < 3; b++) begin
      shifted[b] = v_l7[b] >>> shift_l7;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clamp_l8 <= '0;
    end else begin
      clamp_l8 <= '0;
      if (side_q[9].valid && side_q[9].payload) begin
        for (int b = 0; b < 3; b++) begin
          clamp_l8[b] <= b < int'(count) && (shifted[b] > 48'sd31 || shifted[b] < -48'sd31);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (side_q[9].valid) begin
      hard_l8 <= hard_l7;
      for (int b = 0; b < 3; b++) begin
        if (b >= int'(count)) begin
          llr_l8[b] <= '0;
        end else if (shifted[b] > 48'sd31) begin
          llr_l8[b] <= 6'sd31;
        end else if (shifted[b] < -48'sd31) begin
          llr_l8[b] <= -6'sd31;
        end else if (shifted[b] == 48'sd0) begin
          llr_l8[b] <= hard_l7[b] ? -6'sd1 : 6'sd1;
        end else begin
          llr_l8[b] <= shifted[b][NZC_LLR_W-1:0];
        end
      end
    end
  end

  assign llr_sat = 2'(clamp_l8[0]) + 2'(clamp_l8[1]) + 2'(clamp_l8[2]);

  // l9: entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_valid <= 1'b0;
    end else begin
      llr_valid <= side_q[10].valid && side_q[10].payload;
    end
  end

  always_ff @(posedge clk) begin
    if (side_q[10].valid && side_q[10].payload) begin
      llr_entry <= '0;
      llr_entry.frame_start <= side_q[10].frame_start;
      llr_entry.count <= count;
      for (int b = 0; b < 3; b++) begin
        llr_entry.llr[b] <= llr_l8[b];
      end
      hard_mismatch <= 1'b0;
      for (int b = 0; b < 3; b++) begin
        if (b < int'(count) && (llr_l8[b][NZC_LLR_W-1] != hard_l8[b])) begin
          hard_mismatch <= 1'b1;
        end
      end
    end
  end

  assign llr_next = side_q[10].valid && side_q[10].payload;

endmodule

module nzc_frame_corr
  import nzc_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              job_token,
    input  logic              close_step,
    input  logic              sym_valid,
    input  nzc_cplx_t         sym_sample,
    input  logic      [127:0] cfg_uw,
    input  logic      [ 63:0] cfg_pilot,
    input  logic      [  7:0] cfg_uw_len,
    input  logic      [  6:0] cfg_pilot_len,
    input  logic      [  7:0] cfg_search_thr,
    input  logic      [  7:0] cfg_check_thr,
    input  logic      [  7:0] cfg_pilot_thr,
    input  logic              cfg_all_rotations,
    input  logic              hist_load_valid,
    input  logic      [  1:0] hist_load_word,
    input  logic      [ 63:0] hist_load_data,
    input  logic              hist_zero,
    input  logic              count_clear,
    input  logic              count_load_valid,
    input  logic      [  7:0] count_load_data,
    input  logic      [  1:0] sync_state,
    input  logic      [  1:0] sync_seg,
    input  logic      [  6:0] sync_pos,
    input  logic              sync_late,
    input  logic              step_valid,
    input  nzc_cplx_t         step_sample,
    input  logic              uw_part_load_valid,
    input  logic      [ 22:0] uw_part_load_re,
    input  logic      [ 22:0] uw_part_load_im,
    input  logic              uw_part_clear,
    output logic      [ 22:0] uw_part_re,
    output logic      [ 22:0] uw_part_im,
    input  logic              pilot_phase_valid,
    // the rotation reads only the top four bits of an angle
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [ 15:0] pilot_phase,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      [127:0] hist_i,
    output logic      [127:0] hist_q,
    output logic      [  7:0] hist_count,
    output logic              corr_valid_s7,
    output logic              corr_full_s7,
    output logic              corr_search_s7,
    output logic              corr_check_s7,
    output logic      [  2:0] corr_uw_rot_s7,
    output logic      [  2:0] corr_sign_rot_s7,
    output logic              corr_pilot_s7,
    output logic      [  2:0] corr_pilot_rot_s7
);

  localparam int unsigned UW_BITS = 128;
  localparam int unsigned PILOT_BITS = 64;
  localparam int unsigned GROUPS = 8;
  localparam int unsigned PILOT_GROUPS = 4;
  localparam logic [1:0] SEGMENT_UW = 2'd0;
  localparam int unsigned WINDOW = 8;
  localparam int unsigned WINDOW_W = 16 + $clog2(WINDOW) + 1;

  typedef logic signed [9:0] corr_t;
  typedef logic [8:0] peak_t;
  typedef logic signed [WINDOW_W-1:0] window_t;

  logic [127:0] hist_i_q;
  logic [127:0] hist_q_q;
  logic [7:0] count_q;
  logic [127:0] uw_mask;
  logic [63:0] pilot_mask;
  logic full_s2;
  logic [5:0] valid_s;
  logic [127:0] diff_i_s2;
  logic [127:0] diff_q_s2;
  logic [63:0] pdiff_i_s2;
  logic [63:0] pdiff_q_s2;
  logic [GROUPS-1:0][4:0] part_i_s3;
  logic [GROUPS-1:0][4:0] part_q_s3;
  logic [PILOT_GROUPS-1:0][4:0] ppart_i_s3;
  logic [PILOT_GROUPS-1:0][4:0] ppart_q_s3;
  logic [7:0] ones_i_s4;
  logic [7:0] ones_q_s4;
  logic [6:0] pones_i_s4;
  logic [6:0] pones_q_s4;
  corr_t c_i_s5;
  corr_t c_q_s5;
  corr_t p_i_s5;
  corr_t p_q_s5;
  peak_t uw_peak_s6;
  peak_t pilot_peak_s6;
  logic [2:0] uw_sign_rot_s6;
  logic [2:0] uw_sign_rot_s7;
  logic full_s3;
  logic full_s4;
  logic full_s5;
  logic full_s6;
  logic uw_phase_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [15:0] uw_phase;
  logic [15:0] search_phase;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [2:0] uw_soft_rot;
  logic [2:0] search_soft_rot;
  logic [2:0] pilot_soft_rot;
  window_t [WINDOW-1:1] window_re_q;
  window_t [WINDOW-1:1] window_im_q;
  window_t search_re_q;
  window_t search_im_q;
  logic search_valid_q;
  logic search_phase_valid;

  function automatic logic [4:0] popcount16(input logic [15:0] bits);
    logic [4:0] total;
    total = '0;
    for (int i = 0; i < 16; i++) begin
      total = total + 5'(bits[i]);
    end
    return total;
  endfunction

  function automatic peak_t magnitude(input corr_t value);
    return value[9] ? peak_t'(-value) : peak_t'(value);
  endfunction

  // stronger rail and its sign as a multiple of 90 degrees, the lower rotation on a tie
  function automatic logic [2:0] sign_rotation(input corr_t x, input corr_t y);
    if (!x[9] && magnitude(x) >= magnitude(y)) begin
      return 3'd0;
    end
    if (!y[9] && magnitude(y) >= magnitude(x)) begin
      return 3'd2;
    end
    if (magnitude(x) >= magnitude(y)) begin
      return 3'd4;
    end
    return 3'd6;
  endfunction

  function automatic window_t window_term(input logic [15:0] value, input logic negate);
    return negate ? -window_t'($signed(value)) : window_t'($signed(value));
  endfunction

  // nearest allowed rotation to the angle of a known-block sum
  function automatic logic [2:0] angle_rotation(input logic [3:0] angle, input logic all_rotations);
    if (all_rotations) begin
      return angle[3:1] + 3'(angle[0]);
    end
    return {angle[3:2] + 2'(angle[1]), 1'b0};
  endfunction

  // sign history
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_i_q <= '0;
      hist_q_q <= '0;
      count_q  <= '0;
    end else begin
      if (hist_load_valid) begin
        case (hist_load_word)
          2'd0: hist_i_q[63:0] <= hist_load_data;
          2'd1: hist_i_q[127:64] <= hist_load_data;
          2'd2: hist_q_q[63:0] <= hist_load_data;
          default: hist_q_q[127:64] <= hist_load_data;
        endcase
      end else if (hist_zero) begin
        hist_i_q <= '0;
        hist_q_q <= '0;
      end else if (sym_valid) begin
        hist_i_q <= {hist_i_q[126:0], sym_sample.re[15]};
        hist_q_q <= {hist_q_q[126:0], sym_sample.im[15]};
      end
      if (count_load_valid) begin
        count_q <= count_load_data;
      end else if (hist_zero || count_clear) begin
        count_q <= '0;
      end else if (sym_valid && count_q != 8'd255) begin
        count_q <= count_q + 1'b1;
      end
    end
  end

  assign hist_i = hist_i_q;
  assign hist_q = hist_q_q;
  assign hist_count = count_q;

  always_comb begin
    for (int j = 0; j < UW_BITS; j++) begin
      uw_mask[j] = 8'(j) < cfg_uw_len;
    end
    for (int j = 0; j < PILOT_BITS; j++) begin
      pilot_mask[j] = 7'(j) < cfg_pilot_len;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s <= '0;
    end else begin
      valid_s <= {valid_s[4:0], sym_valid};
    end
  end

  // stage 2: disagreements
  always_ff @(posedge clk) begin
    if (valid_s[0]) begin
      full_s2    <= count_q >= cfg_uw_len;
      diff_i_s2  <= (hist_i_q ^ cfg_uw) & uw_mask;
      diff_q_s2  <= (hist_q_q ^ cfg_uw) & uw_mask;
      pdiff_i_s2 <= (hist_i_q[63:0] ^ cfg_pilot) & pilot_mask;
      pdiff_q_s2 <= (hist_q_q[63:0] ^ cfg_pilot) & pilot_mask;
    end
  end

  // stage 3: partial counts
  always_ff @(posedge clk) begin
    if (valid_s[1]) begin
      full_s3 <= full_s2;
      for (int g = 0; g < GROUPS; g++) begin
        part_i_s3[g] <= popcount16(diff_i_s2[16*g+:16]);
        part_q_s3[g] <= popcount16(diff_q_s2[16*g+:16]);
      end
      for (int g = 0; g < PILOT_GROUPS; g++) begin
        ppart_i_s3[g] <= popcount16(pdiff_i_s2[16*g+:16]);
        ppart_q_s3[g] <= popcount16(pdiff_q_s2[16*g+:16]);
      end
    end
  end

  // stage 4: totals
  always_ff @(posedge clk) begin
    if (valid_s[2]) begin
      logic [7:0] sum_i;
      logic [7:0] sum_q;
      logic [6:0] psum_i;
      logic [6:0] psum_q;
      sum_i  = '0;
      sum_q  = '0;
      psum_i = '0;
      psum_q = '0;
      for (int g = 0; g < GROUPS; g++) begin
        sum_i = sum_i + 8'(part_i_s3[g]);
        sum_q = sum_q + 8'(part_q_s3[g]);
      end
      for (int g = 0; g < PILOT_GROUPS; g++) begin
        psum_i = psum_i + 7'(ppart_i_s3[g]);
        psum_q = psum_q + 7'(ppart_q_s3[g]);
      end
      full_s4 <= full_s3;
      ones_i_s4 <= sum_i;
      ones_q_s4 <= sum_q;
      pones_i_s4 <= psum_i;
      pones_q_s4 <= psum_q;
    end
  end

  // stage 5: correlations
  always_ff @(posedge clk) begin
    if (valid_s[3]) begin
      full_s5 <= full_s4;
      c_i_s5  <= corr_t'({2'b0, cfg_uw_len}) - corr_t'({1'b0, ones_i_s4, 1'b0});
      c_q_s5  <= corr_t'({2'b0, cfg_uw_len}) - corr_t'({1'b0, ones_q_s4, 1'b0});
      p_i_s5  <= corr_t'({3'b0, cfg_pilot_len}) - corr_t'({2'b0, pones_i_s4, 1'b0});
      p_q_s5  <= corr_t'({3'b0, cfg_pilot_len}) - corr_t'({2'b0, pones_q_s4, 1'b0});
    end
  end

  // stage 6: stronger rail
  always_ff @(posedge clk) begin
    if (valid_s[4]) begin
      full_s6 <= full_s5;
      uw_sign_rot_s6 <= sign_rotation(c_i_s5, c_q_s5);
      uw_peak_s6 <= magnitude(c_i_s5) > magnitude(c_q_s5) ? magnitude(c_i_s5) : magnitude(c_q_s5);
      pilot_peak_s6 <= magnitude(
          p_i_s5
      ) > magnitude(
          p_q_s5
      ) ? magnitude(
          p_i_s5
      ) : magnitude(
          p_q_s5
      );
    end
  end

  // stage 7: decisions
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_valid_s7 <= 1'b0;
    end else begin
      corr_valid_s7 <= valid_s[5];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s[5]) begin
      corr_full_s7   <= full_s6;
      corr_search_s7 <= uw_peak_s6 >= peak_t'(cfg_search_thr);
      corr_check_s7  <= uw_peak_s6 >= peak_t'(cfg_check_thr);
      uw_sign_rot_s7 <= uw_sign_rot_s6;
      corr_pilot_s7  <= pilot_peak_s6 >= peak_t'(cfg_pilot_thr);
    end
  end

  // soft sum of the job's last WINDOW symbols against the last bits of the unique word, one
  // partial sum per coming symbol so each step is a single add
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_re_q <= '0;
      window_im_q <= '0;
    end else if (job_token) begin
      window_re_q <= '0;
      window_im_q <= '0;
    end else if (sym_valid) begin
      for (int j = 1; j < int'(WINDOW) - 1; j++) begin
        window_re_q[j] <= window_re_q[j+1] + window_term(sym_sample.re, cfg_uw[j]);
        window_im_q[j] <= window_im_q[j+1] + window_term(sym_sample.im, cfg_uw[j]);
      end
      window_re_q[WINDOW-1] <= window_term(sym_sample.re, cfg_uw[WINDOW-1]);
      window_im_q[WINDOW-1] <= window_term(sym_sample.im, cfg_uw[WINDOW-1]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_valid_q <= 1'b0;
    end else begin
      search_valid_q <= sym_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sym_valid) begin
      search_re_q <= window_re_q[1] + window_term(sym_sample.re, cfg_uw[0]);
      search_im_q <= window_im_q[1] + window_term(sym_sample.im, cfg_uw[0]);
    end
  end

  nzc_frame_cordic #(
      .IN_W(WINDOW_W)
  ) u_search_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (search_valid_q),
      .in_re    (search_re_q),
      .in_im    (search_im_q),
      .out_valid(search_phase_valid),
      .out_angle(search_phase)
  );

  // unique-word sum at an expected word, ready with its check
  nzc_frame_pilot #(
      .WORD_BITS(UW_BITS),
      .LEN_W    (8),
      .SEGMENT  (SEGMENT_UW)
  ) u_uw_sum (
      .clk            (clk),
      .rst_n          (rst_n),
      .job_token      (job_token),
      .close_step     (close_step),
      .sym_valid      (sym_valid),
      .sym_sample     (sym_sample),
      .cfg_known      (cfg_uw),
      .cfg_known_len  (cfg_uw_len),
      .sync_state     (sync_state),
      .sync_seg       (sync_seg),
      .sync_pos       (sync_pos),
      .sync_late      (sync_late),
      .step_valid     (step_valid),
      .step_sample    (step_sample),
      .part_load_valid(uw_part_load_valid),
      .part_load_re   (uw_part_load_re),
      .part_load_im   (uw_part_load_im),
      .part_clear     (uw_part_clear),
      .part_re        (uw_part_re),
      .part_im        (uw_part_im),
      .phase_valid    (uw_phase_valid),
      .phase          (uw_phase)
  );

  // rotation of a check from its block sum, of a detection in search from the window sum, and of an
  // offset-qpsk word a symbol away from the signs
  assign uw_soft_rot = angle_rotation(uw_phase[15:12], cfg_all_rotations);
  assign search_soft_rot = angle_rotation(search_phase[15:12], cfg_all_rotations);
  assign pilot_soft_rot = angle_rotation(pilot_phase[15:12], cfg_all_rotations);
  assign corr_uw_rot_s7 = uw_phase_valid ? uw_soft_rot : search_soft_rot;
  assign corr_sign_rot_s7 = uw_sign_rot_s7;
  assign corr_pilot_rot_s7 = pilot_phase_valid ? pilot_soft_rot : 3'd0;

endmodule

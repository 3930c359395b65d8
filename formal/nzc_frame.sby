# progress of the frame synchronizer (nzc_frame_sync) for every frame setting with
# uw_len 2..4, payload_len 2..6, pilot_len 0..2, pilot_spacing 1..3 and max_miss 1..3,
# from reset, with free symbols, correlator results, modulation and job-start commands.
# prove: unbounded (abc pdr)
[tasks]
prove

[options]
prove: mode prove

[engines]
prove: abc pdr

[script]
read_slang nzc_frame_sync.sv nzc_frame_sync_formal.sv --top nzc_frame_sync_formal
prep -top nzc_frame_sync_formal

[files]
../rtl/engine/nzc_frame_sync.sv

[file nzc_frame_sync_formal.sv]
module nzc_frame_sync_formal (
  input logic        clk,
  input logic        step_valid,
  input logic        corr_full,
  input logic        corr_search,
  input logic        corr_check,
  input logic [ 2:0] corr_uw_rot,
  input logic [ 2:0] corr_uw_sign_rot,
  input logic        corr_pilot,
  input logic [ 2:0] corr_pilot_rot,
  input logic        oqpsk,
  input logic        force_search,
  input logic        force_init,
  input logic [ 7:0] uw_len,
  input logic [16:0] payload_len,
  input logic [ 6:0] pilot_len,
  input logic [12:0] pilot_spacing,
  input logic        pilot_after_last,
  input logic [ 3:0] max_miss
);

  logic [1:0] init_q = 2'd0;
  logic rst_n;
  logic [7:0] uw_len_q;
  logic [16:0] payload_len_q;
  logic [6:0] pilot_len_q;
  logic [12:0] pilot_spacing_q;
  logic pilot_after_last_q;
  logic [3:0] max_miss_q;
  logic [1:0] sync_state;
  logic [1:0] sync_seg;
  logic [6:0] sync_pos;
  logic [12:0] sync_ch;
  logic [16:0] sync_pay;
  logic [3:0] sync_miss;
  logic sync_early;
  logic [2:0] sync_early_rot;
  logic sync_late;
  logic step_payload;
  logic step_frame_start;
  logic step_fb;
  logic [2:0] step_fb_rot;
  logic step_slip;
  logic step_shift;
  logic step_release;
  logic step_unchecked;
  logic step_open;
  logic step_open_flywheel;
  logic step_frame_loss;
  logic [7:0] since_check_q;
  logic [7:0] check_bound;
  logic free;
  logic was_search_q;
  logic was_free_q;
  logic was_detect_q;
  logic was_verify_check_q;

  // reset in the first cycles, settings constant afterwards
  always_ff @(posedge clk) begin
    if (init_q != 2'd3) init_q <= init_q + 2'd1;
  end

  assign rst_n = init_q == 2'd3;

  always_ff @(posedge clk) begin
    uw_len_q <= uw_len;
    payload_len_q <= payload_len;
    pilot_len_q <= pilot_len;
    pilot_spacing_q <= pilot_spacing;
    pilot_after_last_q <= pilot_after_last;
    max_miss_q <= max_miss;
  end

  always_comb begin
    assume (uw_len_q >= 8'd2 && uw_len_q <= 8'd4);
    assume (payload_len_q >= 17'd2 && payload_len_q <= 17'd6);
    assume (pilot_len_q <= 7'd2);
    assume (pilot_spacing_q >= 13'd1 && pilot_spacing_q <= 13'd3);
    assume (max_miss_q >= 4'd1 && max_miss_q <= 4'd3);
    if (init_q != 2'd0) begin
      assume (uw_len == uw_len_q);
      assume (payload_len == payload_len_q);
      assume (pilot_len == pilot_len_q);
      assume (pilot_spacing == pilot_spacing_q);
      assume (pilot_after_last == pilot_after_last_q);
      assume (max_miss == max_miss_q);
    end
    if (!rst_n) begin
      assume (!force_search && !force_init && !step_valid);
    end
  end

  nzc_frame_sync u_sync (
    .clk                 (clk),
    .rst_n               (rst_n),
    .step_valid          (step_valid),
    .corr_full           (corr_full),
    .corr_search         (corr_search),
    .corr_check          (corr_check),
    .corr_uw_rot         (corr_uw_rot),
    .corr_uw_sign_rot    (corr_uw_sign_rot),
    .corr_pilot          (corr_pilot),
    .corr_pilot_rot      (corr_pilot_rot),
    .oqpsk               (oqpsk),
    .cfg_uw_len          (uw_len_q),
    .cfg_payload_len     (payload_len_q),
    .cfg_pilot_len       (pilot_len_q),
    .cfg_pilot_spacing   (pilot_spacing_q),
    .cfg_pilot_after_last(pilot_after_last_q),
    .cfg_max_miss        (max_miss_q),
    .load_valid          (1'b0),
    .load_state          (2'd0),
    .load_seg            (2'd0),
    .load_pos            (7'd0),
    .load_ch             (13'd0),
    .load_pay            (17'd0),
    .load_miss           (4'd0),
    .load_early          (1'b0),
    .load_early_rot      (3'd0),
    .load_late           (1'b0),
    .force_search        (force_search),
    .force_init          (force_init),
    .sync_state          (sync_state),
    .sync_seg            (sync_seg),
    .sync_pos            (sync_pos),
    .sync_ch             (sync_ch),
    .sync_pay            (sync_pay),
    .sync_miss           (sync_miss),
    .sync_early          (sync_early),
    .sync_early_rot      (sync_early_rot),
    .sync_late           (sync_late),
    .step_payload        (step_payload),
    .step_frame_start    (step_frame_start),
    .step_fb             (step_fb),
    .step_fb_rot         (step_fb_rot),
    .step_slip           (step_slip),
    .step_shift          (step_shift),
    .step_release        (step_release),
    .step_unchecked      (step_unchecked),
    .step_open           (step_open),
    .step_open_flywheel  (step_open_flywheel),
    .step_open_back      (),
    .step_frame_loss     (step_frame_loss),
    .step_position       (9'd0),
    .step_check          (),
    .step_gap            (),
    .step_span           ()
  );

  // symbols since the last unique-word check while a frame is tracked
  assign free = !force_search && !force_init;
  always_comb begin
    check_bound = 8'(uw_len_q) + 8'(payload_len_q) + 8'd1;
    if (pilot_len_q[0]) check_bound = check_bound + 8'(payload_len_q) + 8'd1;
    if (pilot_len_q[1]) check_bound = check_bound + 8'(payload_len_q) * 8'd2 + 8'd2;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !free || sync_state == 2'd0 || (step_valid && step_release)) begin
      since_check_q <= '0;
    end else if (step_valid) begin
      since_check_q <= since_check_q + 8'd1;
    end
    was_search_q <= sync_state == 2'd0;
    was_free_q <= free && rst_n;
    was_detect_q <= step_valid && corr_full && corr_search;
    was_verify_check_q <= free && step_valid && sync_state == 2'd1 && step_release;
  end

  always_ff @(posedge clk) begin
    if (rst_n && init_q == 2'd3) begin
      // a unique-word check within one frame length
      assert (since_check_q <= check_bound);
      // the flywheel never holds MAX_MISS misses
      assert (sync_state != 2'd3 || sync_miss < max_miss_q);
      // counters stay inside the frame
      assert (sync_state == 2'd0 || sync_seg != 2'd0 || 8'(sync_pos) < uw_len_q);
      assert (sync_state == 2'd0 || sync_seg != 2'd2 || sync_pos < pilot_len_q);
      assert (sync_state == 2'd0 || sync_pay <= payload_len_q);
      assert (sync_state == 2'd0 || sync_seg != 2'd3);
      // VERIFY ends at its first check
      assert (!was_verify_check_q || sync_state != 2'd1);
      // SEARCH is left only through a detection
      assert (!(was_search_q && was_free_q) || sync_state == 2'd0 || was_detect_q);
    end
  end

endmodule

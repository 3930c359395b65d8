module nzc_frame_sync #(
    parameter int unsigned GAP_W  = 17,
    parameter int unsigned SPAN_W = 8
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              step_valid,
    input  logic [       8:0] step_position,
    input  logic              corr_full,
    input  logic              corr_search,
    input  logic              corr_check,
    input  logic [       2:0] corr_uw_rot,
    input  logic [       2:0] corr_uw_sign_rot,
    input  logic              corr_pilot,
    input  logic [       2:0] corr_pilot_rot,
    input  logic              oqpsk,
    input  logic [       7:0] cfg_uw_len,
    input  logic [      16:0] cfg_payload_len,
    input  logic [       6:0] cfg_pilot_len,
    input  logic [      12:0] cfg_pilot_spacing,
    input  logic              cfg_pilot_after_last,
    input  logic [       3:0] cfg_max_miss,
    input  logic              load_valid,
    input  logic [       1:0] load_state,
    input  logic [       1:0] load_seg,
    input  logic [       6:0] load_pos,
    input  logic [      12:0] load_ch,
    input  logic [      16:0] load_pay,
    input  logic [       3:0] load_miss,
    input  logic              load_early,
    input  logic [       2:0] load_early_rot,
    input  logic              load_late,
    input  logic              force_search,
    input  logic              force_init,
    output logic [       1:0] sync_state,
    output logic [       1:0] sync_seg,
    output logic [       6:0] sync_pos,
    output logic [      12:0] sync_ch,
    output logic [      16:0] sync_pay,
    output logic [       3:0] sync_miss,
    output logic              sync_early,
    output logic [       2:0] sync_early_rot,
    output logic              sync_late,
    output logic              step_payload,
    output logic              step_frame_start,
    output logic              step_fb,
    output logic [       2:0] step_fb_rot,
    output logic              step_slip,
    output logic              step_shift,
    output logic              step_release,
    output logic              step_unchecked,
    output logic              step_open,
    output logic              step_open_flywheel,
    output logic              step_open_back,
    output logic              step_frame_loss,
    output logic              step_check,
    output logic [ GAP_W-1:0] step_gap,
    output logic [SPAN_W-1:0] step_span
);

  localparam logic [8:0] LAST_POSITION = 9'd511;
  localparam logic [3:0] LANDING_SYMBOLS = 4'd8;

  typedef enum logic [1:0] {
    SEARCH   = 2'd0,
    VERIFY   = 2'd1,
    LOCK     = 2'd2,
    FLYWHEEL = 2'd3
  } sync_state_e;

  typedef enum logic [1:0] {
    SEG_UW    = 2'd0,
    SEG_DATA  = 2'd1,
    SEG_PILOT = 2'd2
  } sync_seg_e;

  sync_state_e state_q;
  sync_state_e state_next;
  sync_seg_e seg_q;
  sync_seg_e seg_next;
  logic [6:0] pos_q;
  logic [6:0] pos_next;
  logic [12:0] ch_q;
  logic [12:0] ch_next;
  logic [16:0] pay_q;
  logic [16:0] pay_next;
  logic [3:0] miss_q;
  logic [3:0] miss_next;
  logic early_q;
  logic early_next;
  logic [2:0] early_rot_q;
  logic [2:0] early_rot_next;
  logic late_q;
  logic late_next;
  logic check_found;
  logic check_early;
  logic check_wait;
  logic [2:0] check_rot;
  logic [16:0] pay_inc;
  logic [12:0] ch_inc;
  logic [7:0] pos_inc;
  logic pilots_on;
  logic uw_end;
  logic [16:0] remaining_q;
  logic [GAP_W-1:0] pilot_gap_q;
  logic [SPAN_W-1:0] pilot_span_q;
  logic [GAP_W-1:0] uw_gap_q;
  logic [SPAN_W-1:0] uw_span_q;
  logic [SPAN_W-1:0] last_span;
  logic [8:0] tail_symbols;
  logic [3:0] passed;
  logic [GAP_W-1:0] next_gap;
  logic [SPAN_W-1:0] next_span;
  logic [GAP_W:0] gap_left;

  assign pay_inc = pay_q + 1'b1;
  assign ch_inc = ch_q + 1'b1;
  assign pos_inc = {1'b0, pos_q} + 1'b1;
  assign pilots_on = cfg_pilot_len != '0;

  // one symbol step
  always_comb begin
    state_next = state_q;
    seg_next = seg_q;
    pos_next = pos_q;
    ch_next = ch_q;
    pay_next = pay_q;
    miss_next = miss_q;
    early_next = early_q;
    early_rot_next = early_rot_q;
    late_next = late_q;
    check_found = 1'b0;
    check_early = 1'b0;
    check_wait = 1'b0;
    check_rot = '0;
    step_payload = 1'b0;
    step_frame_start = 1'b0;
    step_fb = 1'b0;
    step_fb_rot = '0;
    step_slip = 1'b0;
    step_shift = 1'b0;
    step_release = 1'b0;
    step_unchecked = 1'b0;
    step_open = 1'b0;
    step_open_flywheel = 1'b0;
    step_open_back = 1'b0;
    step_frame_loss = 1'b0;
    step_check = 1'b0;
    uw_end = 1'b0;

    if (step_valid) begin
      if (state_q == SEARCH) begin
        if (corr_full && corr_search) begin
          step_check = 1'b1;
          uw_end = 1'b1;
          step_fb = corr_uw_rot != '0;
          step_fb_rot = corr_uw_rot;
          step_open = 1'b1;
          state_next = VERIFY;
        end
      end else begin
        case (seg_q)
          SEG_DATA: begin
            step_payload = 1'b1;
            step_frame_start = pay_q == '0;
            pay_next = pay_inc;
            ch_next = ch_inc;
            if (pay_inc == cfg_payload_len) begin
              seg_next = pilots_on && cfg_pilot_after_last ? SEG_PILOT : SEG_UW;
              pos_next = '0;
            end else if (pilots_on && ch_inc == cfg_pilot_spacing) begin
              seg_next = SEG_PILOT;
              pos_next = '0;
              ch_next  = '0;
            end
          end
          SEG_PILOT: begin
            if (pos_inc < {1'b0, cfg_pilot_len}) begin
              pos_next = pos_inc[6:0];
            end else begin
              step_check = 1'b1;
              if (corr_pilot && corr_pilot_rot != '0) begin
                step_fb = 1'b1;
                step_fb_rot = corr_pilot_rot;
                step_slip = 1'b1;
              end
              pos_next = '0;
              ch_next  = '0;
              seg_next = pay_q == cfg_payload_len ? SEG_UW : SEG_DATA;
            end
          end
          default: begin
            if (!late_q && pos_inc < cfg_uw_len) begin
              pos_next = pos_inc[6:0];
              // offset qpsk: after a rail swap the word can end one symbol early
              if (oqpsk && pos_inc + 8'd1 == cfg_uw_len) begin
                early_next = corr_check;
                early_rot_next = corr_check ? corr_uw_sign_rot : '0;
              end
            end else begin
              if (late_q) begin
                check_found = corr_check;
                check_rot   = corr_uw_sign_rot;
                step_shift  = corr_check;
              end else if (corr_check) begin
                check_found = 1'b1;
                check_rot   = corr_uw_rot;
              end else if (early_q) begin
                check_found = 1'b1;
                check_early = 1'b1;
                check_rot   = early_rot_q;
                step_shift  = 1'b1;
              end else begin
                // or one symbol late, so the miss waits for the next symbol
                check_wait = oqpsk;
              end
              early_next = 1'b0;
              early_rot_next = '0;
              late_next = check_wait;
              if (!check_wait) begin
                step_release = 1'b1;
                step_check = 1'b1;
                uw_end = 1'b1;
                pos_next = '0;
                if (check_found) begin
                  // a word found early ended two positions back, where the frame is stamped
                  step_open_back = check_early;
                  step_fb = check_rot != '0;
                  step_fb_rot = check_rot;
                  step_slip = check_rot != '0 || step_shift;
                  step_open = 1'b1;
                  state_next = LOCK;
                  miss_next = '0;
                end else begin
                  step_unchecked = 1'b1;
                  if (state_q == VERIFY || {1'b0, miss_q} + 5'd1 >= {1'b0, cfg_max_miss}) begin
                    state_next = SEARCH;
                    miss_next = '0;
                    step_frame_loss = 1'b1;
                  end else begin
                    miss_next = miss_q + 1'b1;
                    step_open = 1'b1;
                    step_open_flywheel = 1'b1;
                    // a late check keeps the flywheel frame at the word's place, two positions
                    // back
                    step_open_back = late_q;
                    state_next = FLYWHEEL;
                  end
                end
              end
            end
          end
        endcase
      end
      if (step_open) begin
        seg_next = SEG_DATA;
        pay_next = '0;
        ch_next  = '0;
        pos_next = '0;
      end
      // a word found early, or a late check that opens the flywheel frame, leaves this symbol
      // as the first of the payload
      if (step_open_back) begin
        step_payload = 1'b1;
        step_frame_start = 1'b1;
        pay_next = 17'd1;
        ch_next = 13'd1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SEARCH;
      seg_q <= SEG_UW;
      pos_q <= '0;
      ch_q <= '0;
      pay_q <= '0;
      miss_q <= '0;
      early_q <= 1'b0;
      early_rot_q <= '0;
      late_q <= 1'b0;
    end else if (load_valid) begin
      state_q <= sync_state_e'(load_state);
      seg_q <= sync_seg_e'(load_seg);
      pos_q <= load_pos;
      ch_q <= load_ch;
      pay_q <= load_pay;
      miss_q <= load_miss;
      early_q <= load_early;
      early_rot_q <= load_early_rot;
      late_q <= load_late;
    end else if (force_init) begin
      state_q <= SEARCH;
      seg_q <= SEG_UW;
      pos_q <= '0;
      ch_q <= '0;
      pay_q <= '0;
      miss_q <= '0;
      early_q <= 1'b0;
      early_rot_q <= '0;
      late_q <= 1'b0;
    end else if (force_search) begin
      state_q <= SEARCH;
      miss_q <= '0;
      early_q <= 1'b0;
      early_rot_q <= '0;
      late_q <= 1'b0;
    end else begin
      state_q <= state_next;
      seg_q <= seg_next;
      pos_q <= pos_next;
      ch_q <= ch_next;
      pay_q <= pay_next;
      miss_q <= miss_next;
      early_q <= early_next;
      early_rot_q <= early_rot_next;
      late_q <= late_next;
    end
  end

  // next known span after a check, from values that are steady for a block before it
  assign last_span = cfg_uw_len + (pilots_on && cfg_pilot_after_last ? {1'b0, cfg_pilot_len} : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remaining_q <= '0;
      pilot_gap_q <= '0;
      pilot_span_q <= '0;
      uw_gap_q <= '0;
      uw_span_q <= '0;
    end else begin
      remaining_q <= cfg_payload_len - pay_q;
      if (remaining_q == '0) begin
        pilot_gap_q  <= '0;
        pilot_span_q <= cfg_uw_len;
      end else if (pilots_on && remaining_q > 17'(cfg_pilot_spacing)) begin
        pilot_gap_q  <= 17'(cfg_pilot_spacing);
        pilot_span_q <= {1'b0, cfg_pilot_len};
      end else begin
        pilot_gap_q  <= remaining_q;
        pilot_span_q <= last_span;
      end
      if (pilots_on && cfg_payload_len > 17'(cfg_pilot_spacing)) begin
        uw_gap_q  <= 17'(cfg_pilot_spacing);
        uw_span_q <= {1'b0, cfg_pilot_len};
      end else begin
        uw_gap_q  <= cfg_payload_len;
        uw_span_q <= last_span;
      end
    end
  end

  // symbol centres that nzc_carrier takes before the span lands, fewer at the end of the job
  assign tail_symbols = (LAST_POSITION - step_position) >> 1;
  assign passed = tail_symbols < 9'(LANDING_SYMBOLS) ? tail_symbols[3:0] : LANDING_SYMBOLS;
  assign next_gap = uw_end ? uw_gap_q : pilot_gap_q;
  assign next_span = uw_end ? uw_span_q : pilot_span_q;
  // the check symbol may already be the first of the payload
  assign gap_left = {1'b0, next_gap} - (GAP_W + 1)'(passed) - (GAP_W + 1)'(step_open_back);

  always_comb begin
    step_gap  = '0;
    step_span = '0;
    if (state_next != SEARCH) begin
      if (!gap_left[GAP_W]) begin
        step_gap  = gap_left[GAP_W-1:0];
        step_span = next_span;
      end else begin
        step_span = next_span + gap_left[SPAN_W-1:0];
      end
    end
  end

  assign sync_state = state_q;
  assign sync_seg = seg_q;
  assign sync_pos = pos_q;
  assign sync_ch = ch_q;
  assign sync_pay = pay_q;
  assign sync_miss = miss_q;
  assign sync_early = early_q;
  assign sync_early_rot = early_rot_q;
  assign sync_late = late_q;

endmodule

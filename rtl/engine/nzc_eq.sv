module nzc_eq
  import nzc_pkg::*;
  import nzc_ctx_word_pkg::*;
#(
    parameter bit NZC_HAS_OQPSK = 1'b1
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             timing_eq_valid,
    input  nzc_stage_t                       timing_eq_sample,
    input  nzc_token_t                       timing_eq_token,
    output logic                             eq_carrier_valid,
    output nzc_stage_t                       eq_carrier_sample,
    output nzc_token_t                       eq_carrier_token,
    input  logic                             carrier_eq_err_valid,
    input  nzc_eq_err_t                      carrier_eq_err,
    output logic                             eq_ctx_req_valid,
    output nzc_ctx_req_t                     eq_ctx_req,
    input  logic                             ctx_eq_req_ready,
    input  logic                             ctx_eq_rsp_valid,
    input  nzc_ctx_rsp_t                     ctx_eq_rsp,
    output logic                             eq_engine_saved_valid,
    output logic         [NZC_CARRIER_W-1:0] eq_engine_saved_carrier,
    output logic         [    NZC_SAT_W-1:0] eq_regs_sat
);

  localparam int unsigned TAPS = NZC_EQ_TAPS;
  localparam int unsigned TAP_W = 21;
  localparam int unsigned LINE = 34;
  localparam int unsigned OFFSET_W = 5;
  localparam int unsigned POS_W = 10;
  localparam int unsigned CFG_WORDS = 3;
  localparam int unsigned STATE_WORDS = 13;
  localparam int unsigned TAG_DEPTH = NZC_EQ_LATENCY + NZC_EQ_ERR_DELAY;
  localparam int unsigned CAPTURE_CYCLE = 17;
  localparam int unsigned CHECK_STAGE = 6;
  localparam int unsigned CMA_STAGE = 9;
  localparam int unsigned CMA_DELAY = 5;
  localparam int unsigned LAST_SLOT = NZC_JOB_OUTPUTS - NZC_EQ_ERR_DELAY - 1;
  localparam int unsigned LATE_SLOT = NZC_JOB_OUTPUTS - 1 - 2 * NZC_EQ_LATENCY - 2;
  localparam int unsigned HALF_SPAN = 256;
  localparam int unsigned POWER_SPAN = 224;
  localparam int unsigned DROP_AFTER = 8;
  localparam int unsigned QUARTERS = 4;
  localparam int unsigned LEVEL_SHIFT = 6;
  localparam int unsigned MOVED_DELAY = 2;
  localparam logic [TAP_W-1:0] TAP_ONE = TAP_W'(1 << 18);

  typedef struct packed {
    logic valid;
    logic tok;
    logic last;
    logic sym;
    logic carrier_drop;
    logic carrier_slip;
  } beat_ctl_t;

  typedef struct packed {
    logic sample;
    logic [POS_W-1:0] pos;
  } tag_t;

  typedef struct packed {
    logic hold;
    nzc_cplx_t err;
    logic [4:0] shift;
    logic counted;
    logic [OFFSET_W-1:0] offset;
  } update_slot_t;

  typedef struct packed {
    logic [31:0] cma_r2;
    logic [4:0] mu_cma;
    logic cma_en;
    logic [4:0] mu_dd;
    logic dd_en;
    logic div_en;
    logic [1:0] dd_gate;
    logic [7:0] dd_on;
    logic [7:0] dd_off;
    logic [31:0] tap_limit;
    logic [31:0] err_limit;
    logic [3:0] leak;
  } eq_cfg_t;

  // stream
  logic in_sample_en;
  logic in_token_en;
  logic in_last_en;
  beat_ctl_t ctl_q[NZC_EQ_LATENCY-1];
  tag_t tag_q[TAG_DEPTH];
  logic [POS_W-1:0] pos_q;
  nzc_token_t token_q;
  logic out_valid_q;
  nzc_stage_t out_q;

  // filter and update
  logic filter_valid;
  nzc_cplx_t filter_sample;
  logic [1:0] filter_sat;
  logic [34:0] energy;
  logic [TAPS-1:0][31:0] tap_energy;
  nzc_cplx_t [TAPS-1:0] window;
  nzc_cplx_t [TAPS-2:0] line_head;
  logic [OFFSET_W-1:0] window_offset;
  logic [TAPS-1:0][1:0][TAP_W-1:0] taps;
  logic taps_set;
  logic [TAPS-1:0][1:0][TAP_W-1:0] taps_set_value;
  logic [TAPS-1:0][1:0][TAP_W-1:0] taps_centre;
  logic [TAPS-1:0][1:0][TAP_W-1:0] taps_staged;
  logic taps_clamped;
  logic power_valid;
  logic [23:0] power;

  // cma error
  logic [30:0] cma_square_q[2];
  logic [31:0] cma_power_q;
  logic signed [32:0] cma_diff_q;
  logic signed [15:0] cma_scale_q;
  logic signed [32:0] cma_diff_shift;
  nzc_cplx_t cma_y_q[4];
  logic signed [31:0] cma_prod_re_q;
  logic signed [31:0] cma_prod_im_q;
  logic signed [31:0] cma_round_re_q;
  logic signed [31:0] cma_round_im_q;
  logic signed [31:0] cma_shift_re;
  logic signed [31:0] cma_shift_im;
  nzc_cplx_t cma_err_q[CMA_DELAY+1];

  // input level of each quarter, index 0 from the previous job
  logic [2:0] level_valid_q;
  logic [2:0] level_first_q;
  logic [3:0] level_last_q;
  logic [1:0] level_quarter_q[4];
  nzc_cplx_t level_sample_q;
  logic [30:0] level_square_q[2];
  logic [31-LEVEL_SHIFT:0] level_power_q;
  logic [31:0] level_sum_q;
  logic [32:0] level_limit_q;
  logic [QUARTERS:0] level_ok_q;

  // slots
  tag_t arrive_tag;
  logic arrive_slot;
  logic arr_valid_q;
  logic [POS_W-1:0] arr_pos_q;
  logic arr_err_valid_q;
  logic arr_dd_q;
  nzc_cplx_t arr_err_q;
  logic arr_hold_q;
  nzc_cplx_t arr_cma_q;
  logic signed [16:0] err_wide_re;
  logic signed [16:0] err_wide_im;
  logic [16:0] err_abs_re;
  logic [16:0] err_abs_im;
  logic [17:0] err_sum;
  logic err_doubtful;
  logic dd_counted;
  logic [7:0] run_dd_next;
  logic [7:0] run_nd_next;
  logic switch_dd;
  logic switch_cma;
  logic mode_next;
  logic update_dd;
  logic update_cma;
  logic slot_rail;
  logic slot_update;
  logic slot_late;
  logic slot_valid;
  logic [OFFSET_W-1:0] arrive_offset;
  update_slot_t slot_arrive;
  update_slot_t slot_delayed;
  update_slot_t slot_next;
  logic late_valid_q;
  update_slot_t late_q;

  // working set
  eq_cfg_t cfg_q;
  logic oqpsk_q;
  logic los_q;
  logic mode_q;
  logic acq_q;
  logic [7:0] run_dd_q;
  logic [7:0] run_nd_q;
  logic [15:0] div_count_q;
  logic drop_active_q;
  logic [POS_W-1:0] drop_high_q;

  // divergence
  logic check;
  logic div_q;
  logic div_out_q;
  logic [POS_W-1:0] div_pos_q;
  logic [31:0] power_sum_q;
  logic [TAPS-1:0] above_centre_q;
  logic [MOVED_DELAY:0] moved_q;

  // context
  logic activate;
  nzc_eq_ctx_word_t [CFG_WORDS+STATE_WORDS-1:0] staged_words;
  nzc_cplx_t [TAPS-2:0] staged_line;
  logic staged_initial;
  logic staged_oqpsk;
  logic staged_los;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NZC_CARRIER_W-1:0] active_carrier;
  /* verilator lint_on UNUSEDSIGNAL */
  logic capture_run_q;
  logic [4:0] capture_count_q;
  logic capture_fire;
  nzc_eq_ctx_word_t [STATE_WORDS-1:0] save_words;
  logic [8*3*TAP_W-1:0] taps_flat;
  logic [8*3*TAP_W-1:0] staged_flat;

  // the error's carrier field is checked by the bound checker
  logic [NZC_CARRIER_W-1:0] unused_err_carrier;
  assign unused_err_carrier = carrier_eq_err.carrier;

  assign in_sample_en = timing_eq_valid && !timing_eq_sample.tok;
  assign in_token_en = timing_eq_valid && timing_eq_sample.tok;
  assign in_last_en = in_sample_en && timing_eq_sample.last;

  // control delay line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NZC_EQ_LATENCY - 1; i++) begin
        ctl_q[i] <= '0;
      end
    end else begin
      ctl_q[0] <= '{
          valid: timing_eq_valid,
          tok: timing_eq_sample.tok,
          last: timing_eq_sample.last,
          sym: timing_eq_sample.sym,
          carrier_drop: timing_eq_sample.evt.carrier_drop,
          carrier_slip: timing_eq_sample.evt.carrier_slip
      };
      for (int i = 1; i < NZC_EQ_LATENCY - 1; i++) begin
        ctl_q[i] <= ctl_q[i-1];
      end
    end
  end

  // sample positions, carried to the error port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_q <= '0;
    end else if (in_token_en) begin
      pos_q <= '0;
    end else if (in_sample_en) begin
      pos_q <= pos_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < TAG_DEPTH; i++) begin
        tag_q[i] <= '0;
      end
    end else begin
      tag_q[0] <= '{sample : in_sample_en, pos: pos_q};
      for (int i = 1; i < TAG_DEPTH; i++) begin
        tag_q[i] <= tag_q[i-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_token_en) begin
      token_q <= timing_eq_token;
    end
  end

  // filter
  nzc_eq_filter #(
      .TAP_W   (TAP_W),
      .LINE    (LINE),
      .OFFSET_W(OFFSET_W)
  ) u_filter (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_sample_en),
      .in_sample    (timing_eq_sample.data),
      .load_valid   (activate),
      .load_line    (staged_initial ? '0 : staged_line),
      .taps         (taps),
      .window_offset(window_offset),
      .window       (window),
      .line_head    (line_head),
      .out_valid    (filter_valid),
      .out_sample   (filter_sample),
      .out_sat      (filter_sat),
      .tap_energy   (tap_energy),
      .energy       (energy)
  );

  // output beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      div_out_q   <= 1'b0;
    end else begin
      out_valid_q <= ctl_q[NZC_EQ_LATENCY-2].valid;
      div_out_q   <= div_q;
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_q[NZC_EQ_LATENCY-2].valid) begin
      out_q.tok <= ctl_q[NZC_EQ_LATENCY-2].tok;
      out_q.last <= ctl_q[NZC_EQ_LATENCY-2].last;
      out_q.sym <= ctl_q[NZC_EQ_LATENCY-2].sym;
      out_q.evt.carrier_drop <= ctl_q[NZC_EQ_LATENCY-2].carrier_drop;
      out_q.evt.carrier_slip <= ctl_q[NZC_EQ_LATENCY-2].carrier_slip;
      out_q.evt.eq_div <= filter_valid && div_out_q;
      out_q.evt.eq_acq <= filter_valid && acq_q;
      out_q.data <= filter_valid ? filter_sample : '0;
    end
  end

  assign eq_carrier_valid  = out_valid_q;
  assign eq_carrier_sample = out_q;
  assign eq_carrier_token  = token_q;

  // cma error from the output, ready when the carrier's error would arrive
  always_ff @(posedge clk) begin
    if (tag_q[CMA_STAGE].sample) begin
      cma_square_q[0] <= 31'(out_q.data.re * out_q.data.re);
      cma_square_q[1] <= 31'(out_q.data.im * out_q.data.im);
      cma_y_q[0] <= out_q.data;
    end
    if (tag_q[CMA_STAGE+1].sample) begin
      cma_power_q <= 32'(cma_square_q[0]) + 32'(cma_square_q[1]);
      cma_y_q[1]  <= cma_y_q[0];
    end
    if (tag_q[CMA_STAGE+2].sample) begin
      cma_diff_q <= $signed({1'b0, cfg_q.cma_r2}) - $signed({1'b0, cma_power_q});
      cma_y_q[2] <= cma_y_q[1];
    end
    if (tag_q[CMA_STAGE+3].sample) begin
      cma_scale_q <= cma_diff_shift > 33'sd32767 ? 16'sd32767
          : (cma_diff_shift < -33'sd32768 ? -16'sd32768 : cma_diff_shift[15:0]);
      cma_y_q[3] <= cma_y_q[2];
    end
    if (tag_q[CMA_STAGE+4].sample) begin
      cma_prod_re_q <= cma_y_q[3].re * cma_scale_q;
      cma_prod_im_q <= cma_y_q[3].im * cma_scale_q;
    end
    if (tag_q[CMA_STAGE+5].sample) begin
      cma_round_re_q <= cma_prod_re_q + 32'sd16384;
      cma_round_im_q <= cma_prod_im_q + 32'sd16384;
    end
    if (tag_q[CMA_STAGE+6].sample) begin
      cma_err_q[0].re <= cma_shift_re > 32'sd32767 ? 16'sd32767
          : (cma_shift_re < -32'sd32768 ? -16'sd32768 : cma_shift_re[15:0]);
      cma_err_q[0].im <= cma_shift_im > 32'sd32767 ? 16'sd32767
          : (cma_shift_im < -32'sd32768 ? -16'sd32768 : cma_shift_im[15:0]);
    end
    for (int i = 1; i <= CMA_DELAY; i++) begin
      if (tag_q[CMA_STAGE+6+i].sample) begin
        cma_err_q[i] <= cma_err_q[i-1];
      end
    end
  end

  assign cma_diff_shift = cma_diff_q >>> 12;
  assign cma_shift_re   = cma_round_re_q >>> 15;
  assign cma_shift_im   = cma_round_im_q >>> 15;

  // input power at the symbol centres, summed over each quarter of the job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_valid_q <= '0;
      level_last_q  <= '0;
    end else begin
      level_valid_q <= {level_valid_q[1:0], in_sample_en && pos_q[0]};
      level_last_q  <= {level_last_q[2:0], in_sample_en && pos_q[6:0] == 7'h7f};
    end
  end

  // the sample is registered before it is squared, because the stage input arrives late in its cycle
  always_ff @(posedge clk) begin
    if (in_sample_en && pos_q[0]) begin
      level_sample_q     <= timing_eq_sample.data;
      level_first_q[0]   <= pos_q[6:1] == '0;
      level_quarter_q[0] <= pos_q[8:7];
    end
    if (level_valid_q[0]) begin
      level_square_q[0]  <= 31'(level_sample_q.re * level_sample_q.re);
      level_square_q[1]  <= 31'(level_sample_q.im * level_sample_q.im);
      level_first_q[1]   <= level_first_q[0];
      level_quarter_q[1] <= level_quarter_q[0];
    end
    if (level_valid_q[1]) begin
      level_power_q <= (32-LEVEL_SHIFT)'((32'(level_square_q[0]) + 32'(level_square_q[1])) >> LEVEL_SHIFT);
      level_first_q[2] <= level_first_q[1];
      level_quarter_q[2] <= level_quarter_q[1];
    end
    if (level_valid_q[2]) begin
      level_sum_q <= (level_first_q[2] ? '0 : level_sum_q) + 32'(level_power_q);
      level_quarter_q[3] <= level_quarter_q[2];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_ok_q <= '0;
      level_limit_q <= '0;
    end else if (activate) begin
      level_ok_q <= '0;
      level_ok_q[0] <= !staged_initial && staged_words[CFG_WORDS+7].state_mode.level;
      level_limit_q <= 33'(staged_words[0].cfg_cma.cma_r2) + 33'(staged_words[0].cfg_cma.cma_r2[31:1]);
    end else if (level_last_q[3]) begin
      level_ok_q[3'(level_quarter_q[3])+3'd1] <= 33'(level_sum_q) <= level_limit_q;
    end
  end

  // slot arrival, twelve cycles after the sample left
  assign arrive_tag = tag_q[TAG_DEPTH-1];
  assign arrive_slot = arrive_tag.sample && arrive_tag.pos <= POS_W'(LAST_SLOT)
      && (oqpsk_q || arrive_tag.pos[0])
      && !(drop_active_q && arrive_tag.pos <= drop_high_q) && !div_q && !los_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arr_valid_q <= 1'b0;
    end else begin
      arr_valid_q <= arrive_slot;
    end
  end

  // a large error marks a doubtful decision, such as a symbol decided wrongly after a phase step
  assign err_wide_re = 17'(carrier_eq_err.err.re);
  assign err_wide_im = 17'(carrier_eq_err.err.im);
  assign err_abs_re = err_wide_re < 0 ? 17'(-err_wide_re) : 17'(err_wide_re);
  assign err_abs_im = err_wide_im < 0 ? 17'(-err_wide_im) : 17'(err_wide_im);
  assign err_sum = 18'(err_abs_re) + 18'(err_abs_im);
  assign err_doubtful = cfg_q.dd_gate != 2'd0 && err_sum >= (18'(1) << (5'd10 + 5'(cfg_q.dd_gate)));

  always_ff @(posedge clk) begin
    if (arrive_slot) begin
      arr_pos_q <= arrive_tag.pos;
      arr_err_valid_q <= carrier_eq_err_valid;
      arr_dd_q <= carrier_eq_err.dd;
      arr_err_q <= carrier_eq_err.err;
      arr_hold_q <= err_doubtful || carrier_eq_err.known;
      arr_cma_q <= cma_err_q[CMA_DELAY];
    end
  end

  // slot rules: lock count, mode, then the update
  assign dd_counted = arr_err_valid_q && arr_pos_q[0];
  assign run_dd_next = !dd_counted ? run_dd_q : (!arr_dd_q ? 8'd0
      : (run_dd_q == 8'hff ? run_dd_q : run_dd_q + 1'b1));
  assign run_nd_next = !dd_counted ? run_nd_q : (arr_dd_q ? 8'd0
      : (run_nd_q == 8'hff ? run_nd_q : run_nd_q + 1'b1));
  assign switch_dd = !mode_q && cfg_q.dd_en && run_dd_next >= cfg_q.dd_on;
  assign switch_cma = mode_q && run_nd_next >= cfg_q.dd_off;
  assign mode_next = switch_dd || (mode_q && !switch_cma);
  assign update_dd = mode_next && arr_err_valid_q && arr_dd_q;
  assign update_cma = !mode_next && cfg_q.cma_en && arr_pos_q[0] && !oqpsk_q && level_ok_q[3'(arr_pos_q[8:7])];

  // an offset-qpsk symbol updates one rail, the I rail at positions 4k + 1 and the Q rail at 4k + 2
  // the Q-rail update starts a cycle late, because an update takes the multipliers for two cycles
  assign slot_rail = !oqpsk_q || arr_pos_q[1:0] == 2'b01 || arr_pos_q[1:0] == 2'b10;
  assign slot_update = arr_valid_q && (update_dd || update_cma) && slot_rail;
  assign slot_late = slot_update && oqpsk_q && arr_pos_q[1:0] == 2'b10;

  assign arrive_offset = arr_pos_q <= POS_W'(LATE_SLOT) ? OFFSET_W'(2 * NZC_EQ_LATENCY + 2)
      : OFFSET_W'(POS_W'(NZC_JOB_OUTPUTS - 1) - arr_pos_q);
  assign slot_arrive = '{
          hold: update_dd && arr_hold_q,
          err: update_dd ? arr_err_q : arr_cma_q,
          shift: update_dd ? cfg_q.mu_dd : cfg_q.mu_cma,
          counted: arr_pos_q[7:0] < 8'(POWER_SPAN),
          offset: arrive_offset
      };

  // the late window sits one entry deeper in the delay line, until the job's last sample has entered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_valid_q <= 1'b0;
    end else if (div_q) begin
      late_valid_q <= 1'b0;
    end else begin
      late_valid_q <= slot_late;
    end
  end

  always_comb begin
    slot_delayed = slot_arrive;
    slot_delayed.offset = arr_pos_q < POS_W'(LATE_SLOT) ? OFFSET_W'(2 * NZC_EQ_LATENCY + 3)
        : OFFSET_W'(POS_W'(NZC_JOB_OUTPUTS - 1) - arr_pos_q);
  end

  always_ff @(posedge clk) begin
    if (slot_late) begin
      late_q <= slot_delayed;
    end
  end

  assign slot_valid = (slot_update && !slot_late) || late_valid_q;
  assign slot_next = late_valid_q ? late_q : slot_arrive;
  assign window_offset = slot_next.offset;

  nzc_eq_update #(
      .TAP_W(TAP_W)
  ) u_update (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_valid    (slot_valid),
      .slot_hold     (slot_next.hold),
      .slot_err      (slot_next.err),
      .slot_shift    (slot_next.shift),
      .leak_shift    (cfg_q.leak),
      .slot_counted  (slot_next.counted),
      .slot_window   (window),
      .flush         (div_q),
      .taps_set      (taps_set),
      .taps_set_value(taps_set_value),
      .taps          (taps),
      .taps_clamped  (taps_clamped),
      .power_valid   (power_valid),
      .power         (power)
  );

  // divergence checks at the ends of the two halves
  assign check = tag_q[CHECK_STAGE].sample && tag_q[CHECK_STAGE].pos[7:0] == 8'(HALF_SPAN - 1);

  // main tap off the centre, timed with the energy sum
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above_centre_q <= '0;
      moved_q <= '0;
    end else begin
      for (int j = 0; j < TAPS; j++) begin
        above_centre_q[j] <= j != NZC_EQ_CENTRE && tap_energy[j] > tap_energy[NZC_EQ_CENTRE];
      end
      moved_q <= {moved_q[MOVED_DELAY-1:0], |above_centre_q};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_q <= 1'b0;
      div_pos_q <= '0;
      power_sum_q <= '0;
    end else begin
      div_q <= check && cfg_q.div_en && !los_q && (36'(energy) > {cfg_q.tap_limit, 4'd0}
          || power_sum_q > cfg_q.err_limit || moved_q[MOVED_DELAY]);
      if (check) begin
        div_pos_q <= tag_q[CHECK_STAGE].pos;
      end
      if (check || activate) begin
        power_sum_q <= '0;
      end else if (power_valid) begin
        power_sum_q <= power_sum_q + 32'(power);
      end
    end
  end

  // slot state, reset by a divergence and loaded at activation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q <= 1'b0;
      acq_q <= 1'b0;
      run_dd_q <= '0;
      run_nd_q <= '0;
      div_count_q <= '0;
      drop_active_q <= 1'b0;
      drop_high_q <= '0;
    end else if (activate) begin
      mode_q <= !staged_initial && !staged_los && staged_words[CFG_WORDS+7].state_mode.mode;
      acq_q <= !staged_initial && staged_words[CFG_WORDS+7].state_mode.acq;
      run_dd_q <= (staged_initial || staged_los) ? '0 : staged_words[CFG_WORDS+7].state_mode.run_dd;
      run_nd_q <= (staged_initial || staged_los) ? '0 : staged_words[CFG_WORDS+7].state_mode.run_nd;
      div_count_q <= staged_initial ? '0 : staged_words[CFG_WORDS+7].state_mode.div_count;
      drop_active_q <= 1'b0;
    end else if (div_q) begin
      mode_q <= 1'b0;
      acq_q <= 1'b1;
      run_dd_q <= '0;
      run_nd_q <= '0;
      if (div_count_q != 16'hffff) begin
        div_count_q <= div_count_q + 1'b1;
      end
      drop_active_q <= 1'b1;
      drop_high_q   <= div_pos_q + POS_W'(DROP_AFTER);
    end else if (arr_valid_q) begin
      mode_q   <= mode_next;
      run_dd_q <= run_dd_next;
      run_nd_q <= run_nd_next;
      if (switch_dd) begin
        acq_q <= 1'b0;
      end
    end
  end

  // configuration of the working set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q   <= '0;
      oqpsk_q <= 1'b0;
      los_q   <= 1'b0;
    end else if (activate) begin
      cfg_q <= '{
          cma_r2: staged_words[0].cfg_cma.cma_r2,
          mu_cma: staged_words[0].cfg_cma.mu_cma,
          cma_en: staged_words[0].cfg_cma.cma_en,
          mu_dd: staged_words[0].cfg_cma.mu_dd,
          dd_en: staged_words[0].cfg_cma.dd_en,
          div_en: staged_words[0].cfg_cma.div_en,
          dd_gate: staged_words[0].cfg_cma.dd_gate,
          dd_on: staged_words[0].cfg_cma.dd_on,
          dd_off: staged_words[0].cfg_cma.dd_off,
          tap_limit: staged_words[1].cfg_limit.tap_limit,
          err_limit: staged_words[1].cfg_limit.err_limit,
          leak: staged_words[2].cfg_leak.leak
      };
      oqpsk_q <= staged_oqpsk;
      los_q <= staged_los;
    end
  end

  // taps: loaded at activation, centre after a divergence and in a job with loss of signal
  always_comb begin
    taps_centre = '0;
    taps_centre[NZC_EQ_CENTRE][0] = TAP_ONE;
    staged_flat = '0;
    for (int w = 0; w < 7; w++) begin
      staged_flat[w*3*TAP_W+:3*TAP_W] = staged_words[CFG_WORDS+w].state_taps.rail;
    end
    staged_flat[7*3*TAP_W+:TAP_W] = staged_words[CFG_WORDS+7].state_mode.rail;
    for (int i = 0; i < 5; i++) begin
      staged_line[2*i+:2] = staged_words[CFG_WORDS+8+i].state_line.sample;
    end
    for (int j = 0; j < TAPS; j++) begin
      taps_staged[j][0] = staged_flat[(2*j)*TAP_W+:TAP_W];
      taps_staged[j][1] = staged_flat[(2*j+1)*TAP_W+:TAP_W];
    end
  end

  assign taps_set = activate || div_q;
  assign taps_set_value = (div_q || staged_initial || staged_los) ? taps_centre : taps_staged;

  // capture of the finished job once its last update has landed
  assign capture_fire = capture_run_q && capture_count_q == 5'(CAPTURE_CYCLE - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_run_q   <= 1'b0;
      capture_count_q <= '0;
    end else if (in_last_en) begin
      capture_run_q   <= 1'b1;
      capture_count_q <= '0;
    end else if (capture_fire) begin
      capture_run_q <= 1'b0;
    end else if (capture_run_q) begin
      capture_count_q <= capture_count_q + 1'b1;
    end
  end

  always_comb begin
    taps_flat = '0;
    for (int j = 0; j < TAPS; j++) begin
      taps_flat[(2*j)*TAP_W+:TAP_W]   = taps[j][0];
      taps_flat[(2*j+1)*TAP_W+:TAP_W] = taps[j][1];
    end
    save_words = '0;
    for (int w = 0; w < 7; w++) begin
      save_words[w].state_taps = '{rail: taps_flat[w*3*TAP_W+:3*TAP_W], default: '0};
    end
    save_words[7].state_mode = '{
        div_count: div_count_q,
        run_nd: run_nd_q,
        run_dd: run_dd_q,
        level: level_ok_q[QUARTERS],
        acq: acq_q,
        mode: mode_q,
        rail: taps_flat[7*3*TAP_W+:TAP_W],
        default: '0
    };
    for (int i = 0; i < 5; i++) begin
      save_words[8+i].state_line = '{sample : line_head[2*i+:2]};
    end
  end

  nzc_eq_ctx #(
      .NZC_HAS_OQPSK(NZC_HAS_OQPSK),
      .CFG_WORDS    (CFG_WORDS),
      .STATE_WORDS  (STATE_WORDS),
      .CLOSE_DELAY  (CAPTURE_CYCLE)
  ) u_ctx (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .token_valid            (in_token_en),
      .token                  (timing_eq_token),
      .capture                (capture_fire),
      .save_words             (save_words),
      .activate               (activate),
      .staged_words           (staged_words),
      .staged_initial         (staged_initial),
      .staged_oqpsk           (staged_oqpsk),
      .staged_los             (staged_los),
      .active_carrier         (active_carrier),
      .eq_ctx_req_valid       (eq_ctx_req_valid),
      .eq_ctx_req             (eq_ctx_req),
      .ctx_eq_req_ready       (ctx_eq_req_ready),
      .ctx_eq_rsp_valid       (ctx_eq_rsp_valid),
      .ctx_eq_rsp             (ctx_eq_rsp),
      .eq_engine_saved_valid  (eq_engine_saved_valid),
      .eq_engine_saved_carrier(eq_engine_saved_carrier)
  );

  // saturation count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_regs_sat <= '0;
    end else begin
      eq_regs_sat <= NZC_SAT_W'(filter_sat[0]) + NZC_SAT_W'(filter_sat[1]) + NZC_SAT_W'(taps_clamped);
    end
  end

endmodule

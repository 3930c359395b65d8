module nzc_tuner_hb
  import nzc_pkg::*;
  import nzc_tuner_coef_pkg::*;
#(
    localparam int unsigned DATA_W  = 20,
    localparam int unsigned STAGES  = NZC_HB_MAX,
    localparam int unsigned STAGE_W = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       run,
    input  logic                       flush,
    input  logic        [NZC_HB_W-1:0] hb_count,
    input  logic                       fir_hb_valid,
    input  logic                       fir_hb_gap,
    input  logic                       fir_hb_ovr,
    input  logic signed [  DATA_W-1:0] fir_hb_re,
    input  logic signed [  DATA_W-1:0] fir_hb_im,
    output logic                       hb_out_valid_s7,
    output logic                       hb_out_gap_s7,
    output logic                       hb_out_ovr_s7,
    output logic signed [  DATA_W-1:0] hb_out_re_s7,
    output logic signed [  DATA_W-1:0] hb_out_im_s7,
    output logic        [         1:0] hb_sat_count_s7
);

  localparam int unsigned HALF = NZC_TUNER_HB_HALF;
  localparam int unsigned ODD_TAPS = 2 * HALF + 2;
  localparam int unsigned EVEN_TAPS = HALF + 1;
  localparam int unsigned FILL_W = $clog2(ODD_TAPS + 1);
  localparam int unsigned PRE_W = DATA_W + 1;
  localparam int unsigned SHIFT = NZC_TUNER_HB_FRAC;
  localparam int unsigned COEF_BITS = SHIFT + 1;
  localparam int unsigned ACC_W = DATA_W + $clog2(tap_gain() + 1);
  localparam logic signed [ACC_W-1:0] ROUND = ACC_W'(1) <<< (SHIFT - 1);
  localparam logic signed [ACC_W-1:0] DATA_MAX = ACC_W'((1 << (DATA_W - 1)) - 1);
  localparam logic signed [ACC_W-1:0] DATA_MIN = -ACC_W'(1 << (DATA_W - 1));
  localparam int unsigned SLOT_W = 10;
  localparam logic [SLOT_W-1:0] SLOT_START = SLOT_W'(996);
  localparam int unsigned PIPE = 7;
  localparam int unsigned KEPT_ODD = ODD_TAPS - 1;
  localparam int unsigned KEPT_EVEN = EVEN_TAPS - 1;
  localparam int unsigned LINE_W = (KEPT_ODD + KEPT_EVEN) * DATA_W;
  localparam int unsigned LINE_DEPTH = 2 * STAGES;
  localparam int unsigned LINE_ADDR_W = $clog2(LINE_DEPTH);
  localparam int unsigned STAGE_ADDR_W = $clog2(STAGES);

  function automatic int unsigned magnitude(input int value);
    return (value < 0) ? -value : value;
  endfunction

  // sum of the absolute taps in units of the centre tap's LSB, which bounds every sum
  function automatic int unsigned tap_gain();
    int unsigned gain;
    gain = 1 << (SHIFT - 1);
    for (int t = 0; t < EVEN_TAPS; t++) begin
      gain += 2 * magnitude(int'(NZC_TUNER_HB[t]));
    end
    return gain;
  endfunction

  // digit of the non-adjacent form of a tap, -1, 0 or +1, so a product needs the fewest adds
  function automatic int naf_digit(input int value, input int position);
    int rest;
    int digit;
    rest  = value;
    digit = 0;
    for (int i = 0; i <= position; i++) begin
      if (rest % 2 != 0) begin
        digit = 2 - (((rest % 4) + 4) % 4);
        rest  = rest - digit;
      end else begin
        digit = 0;
      end
      rest = rest / 2;
    end
    return digit;
  endfunction

  typedef struct packed {
    logic valid;
    logic [STAGE_W-1:0] stage;
    logic gap;
    logic ovr;
  } tag_t;

  // newest input pair of each stage, waiting for its slot
  logic signed [DATA_W-1:0] odd_re_q[STAGES];
  logic signed [DATA_W-1:0] odd_im_q[STAGES];
  logic signed [DATA_W-1:0] even_re_q[STAGES];
  logic signed [DATA_W-1:0] even_im_q[STAGES];
  logic [FILL_W-1:0] fill_q[STAGES];
  logic [STAGES-1:0] next_odd_q;
  logic [STAGES-1:0] pair_valid_q;
  logic [STAGES-1:0] pair_gap_q;
  logic [STAGES-1:0] pair_ovr_q;
  logic [STAGES-1:0] even_gap_q;
  logic [STAGES-1:0] even_ovr_q;

  logic [STAGES-1:0] line_write;
  logic signed [DATA_W-1:0] line_re[STAGES];
  logic signed [DATA_W-1:0] line_im[STAGES];
  logic line_gap[STAGES];
  logic line_ovr[STAGES];

  logic [NZC_HB_W-1:0] stage_count;
  logic [STAGES-1:0] stage_used;
  logic [STAGES-1:0] stage_used_q;
  logic [STAGE_W-1:0] last_stage_q;
  logic [SLOT_W-1:0] slot_q;
  logic [SLOT_W-2:0] slot_half;
  logic [SLOT_W-2:0] next_half;
  logic slot_open;
  logic [STAGE_W-1:0] slot_stage;
  logic [STAGE_ADDR_W-1:0] next_stage;
  logic [STAGES-1:0] slot_take;

  tag_t tag_q[1:PIPE];
  tag_t slot_tag;

  logic [FILL_W-1:0] slot_fill;
  logic signed [DATA_W-1:0] slot_odd_re;
  logic signed [DATA_W-1:0] slot_odd_im;
  logic signed [DATA_W-1:0] slot_even_re;
  logic signed [DATA_W-1:0] slot_even_im;
  logic signed [DATA_W-1:0] held_odd_im_q;
  logic signed [DATA_W-1:0] held_even_im_q;
  logic [FILL_W-1:0] held_fill_q;

  logic [LINE_ADDR_W:0] clear_q;
  logic line_clear;
  logic line_wr_req;
  logic [LINE_ADDR_W-1:0] line_wr_addr;
  logic [LINE_W-1:0] line_wr_data;
  logic line_read;
  logic [LINE_ADDR_W-1:0] line_read_addr;
  logic [LINE_W-1:0] line_kept;
  logic line_store;
  logic [LINE_ADDR_W-1:0] line_store_addr;
  logic [LINE_W-1:0] line_next;

  logic merge_im;
  logic [FILL_W-1:0] merge_fill;
  logic [STAGE_ADDR_W-1:0] merge_stage;
  logic signed [DATA_W-1:0] odd_tap[ODD_TAPS];
  logic signed [DATA_W-1:0] even_tap[EVEN_TAPS];
  logic signed [PRE_W-1:0] pre_sum[EVEN_TAPS];
  logic signed [PRE_W-1:0] pre_re_s1[EVEN_TAPS];
  logic signed [PRE_W-1:0] pre_im_s1[EVEN_TAPS];
  logic signed [DATA_W-1:0] centre_re_s1;
  logic signed [DATA_W-1:0] centre_im_s1;
  logic signed [PRE_W-1:0] operand[EVEN_TAPS];
  logic signed [ACC_W-1:0] product[EVEN_TAPS];
  logic signed [ACC_W-1:0] product_s2[EVEN_TAPS];
  logic signed [DATA_W-1:0] centre_s2;
  logic signed [ACC_W-1:0] sum4_s3[4];
  logic signed [ACC_W-1:0] sum2_s4[2];
  logic signed [ACC_W-1:0] sum_s5;
  logic signed [ACC_W-1:0] rounded;
  logic signed [DATA_W-1:0] result;
  logic result_sat;
  logic sat_re_q;
  logic signed [DATA_W-1:0] result_re_s7;
  logic signed [DATA_W-1:0] result_im_s7;

  assign stage_count = (hb_count == '0) ? NZC_HB_W'(1) :
                       (hb_count > NZC_HB_W'(NZC_HB_MAX)) ? NZC_HB_W'(NZC_HB_MAX) : hb_count;

  always_comb begin
    for (int i = 0; i < STAGES; i++) begin
      stage_used[i] = STAGE_W'(i) < STAGE_W'(stage_count);
    end
  end

  // the stage decode and the last stage are taken from registers, so hb_count reaches only a register
  // and the output valid does not follow it in the same cycle. the count changes only with a flush,
  // which empties the pipeline, so no pair or result reads the old decode in the cycle after, and the
  // gain stage drops the output of the flush cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_used_q <= STAGES'(1);
      last_stage_q <= '0;
    end else begin
      stage_used_q <= stage_used;
      last_stage_q <= STAGE_W'(stage_count - 1'b1);
    end
  end

  // line inputs: fir into stage 0, results of stage i into stage i+1
  always_comb begin
    line_write[0] = fir_hb_valid;
    line_re[0] = fir_hb_re;
    line_im[0] = fir_hb_im;
    line_gap[0] = fir_hb_gap;
    line_ovr[0] = fir_hb_ovr;
    for (int i = 1; i < STAGES; i++) begin
      line_write[i] = tag_q[PIPE].valid && (tag_q[PIPE].stage == STAGE_W'(i - 1)) &&
                      stage_used_q[i];
      line_re[i] = result_re_s7;
      line_im[i] = result_im_s7;
      line_gap[i] = tag_q[PIPE].gap;
      line_ovr[i] = tag_q[PIPE].ovr;
    end
  end

  // ruler schedule: stage i owns even slots whose half index has i trailing zeros
  assign slot_half = slot_q[SLOT_W-1:1];
  assign slot_open = !slot_q[0] && (slot_half != '0);

  always_comb begin
    slot_stage = '0;
    for (int i = STAGES - 1; i >= 0; i--) begin
      if (slot_half[i]) slot_stage = STAGE_W'(i);
    end
  end

  // owner of the next even slot, whose kept line is read one cycle ahead
  assign next_half = slot_half + 1'b1;

  always_comb begin
    next_stage = '0;
    for (int i = STAGES - 1; i >= 0; i--) begin
      if (next_half[i]) next_stage = STAGE_ADDR_W'(i);
    end
  end

  always_comb begin
    for (int i = 0; i < STAGES; i++) begin
      slot_take[i] = slot_open && (slot_stage == STAGE_W'(i)) && pair_valid_q[i] && stage_used_q[i];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= SLOT_START;
    end else if (flush) begin
      slot_q <= run ? SLOT_START + 1'b1 : SLOT_START;
    end else if (run) begin
      slot_q <= slot_q + 1'b1;
    end
  end

  // pair tracking and fill counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_odd_q   <= '0;
      pair_valid_q <= '0;
      pair_gap_q   <= '0;
      pair_ovr_q   <= '0;
      even_gap_q   <= '0;
      even_ovr_q   <= '0;
      for (int i = 0; i < STAGES; i++) fill_q[i] <= '0;
    end else if (flush) begin
      next_odd_q   <= '0;
      pair_valid_q <= '0;
      pair_gap_q   <= '0;
      pair_ovr_q   <= '0;
      even_gap_q   <= '0;
      even_ovr_q   <= '0;
      for (int i = 0; i < STAGES; i++) fill_q[i] <= '0;
    end else if (run) begin
      for (int i = 0; i < STAGES; i++) begin
        if (line_write[i]) begin
          next_odd_q[i] <= !next_odd_q[i];
          if (next_odd_q[i]) begin
            pair_valid_q[i] <= 1'b1;
            pair_gap_q[i]   <= even_gap_q[i] || line_gap[i];
            pair_ovr_q[i]   <= even_ovr_q[i] || line_ovr[i];
            if (fill_q[i] != FILL_W'(ODD_TAPS)) fill_q[i] <= fill_q[i] + 1'b1;
          end else begin
            even_gap_q[i] <= line_gap[i];
            even_ovr_q[i] <= line_ovr[i];
          end
        end
        if (slot_take[i]) begin
          pair_valid_q[i] <= 1'b0;
        end
      end
    end
  end

  // newest pair of each stage
  // the pair, held, pre-add and centre registers are reset although every value is written before it is
  // used, because the netlist merges their selects into the adders, and an unknown start value in a
  // stage or rail that is not selected would pass into the selected sum of a run from X
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < STAGES; i++) begin
        odd_re_q[i]  <= '0;
        odd_im_q[i]  <= '0;
        even_re_q[i] <= '0;
        even_im_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < STAGES; i++) begin
        if (run && line_write[i]) begin
          if (next_odd_q[i]) begin
            odd_re_q[i] <= line_re[i];
            odd_im_q[i] <= line_im[i];
          end else begin
            even_re_q[i] <= line_re[i];
            even_im_q[i] <= line_im[i];
          end
        end
      end
    end
  end

  // slot tag
  always_comb begin
    slot_tag = '0;
    for (int i = 0; i < STAGES; i++) begin
      if (slot_take[i]) begin
        slot_tag.valid = 1'b1;
        slot_tag.stage = STAGE_W'(i);
        slot_tag.gap   = pair_gap_q[i];
        slot_tag.ovr   = pair_ovr_q[i];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 1; p <= PIPE; p++) tag_q[p] <= '0;
    end else if (flush) begin
      for (int p = 1; p <= PIPE; p++) tag_q[p] <= '0;
    end else if (run) begin
      tag_q[1] <= slot_tag;
      for (int p = 2; p <= PIPE; p++) tag_q[p] <= tag_q[p-1];
    end
  end

  // pair of the slot's stage, Q half held for the next cycle
  always_comb begin
    slot_fill = '0;
    slot_odd_re = '0;
    slot_odd_im = '0;
    slot_even_re = '0;
    slot_even_im = '0;
    for (int i = 0; i < STAGES; i++) begin
      if (slot_take[i]) begin
        slot_fill = fill_q[i];
        slot_odd_re = odd_re_q[i];
        slot_odd_im = odd_im_q[i];
        slot_even_re = even_re_q[i];
        slot_even_im = even_im_q[i];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_odd_im_q  <= '0;
      held_even_im_q <= '0;
      held_fill_q    <= '0;
    end else if (run && slot_tag.valid) begin
      held_odd_im_q  <= slot_odd_im;
      held_even_im_q <= slot_even_im;
      held_fill_q    <= slot_fill;
    end
  end

  // kept lines, one word per stage and rail
  // the I word is read in the run cycle before the slot and the Q word in the slot, and each is written
  // back one cycle after its read, so a read and a write never meet on one word
  assign line_read = run;
  assign line_read_addr = slot_q[0] ? {next_stage, 1'b0} : {STAGE_ADDR_W'(slot_stage), 1'b1};

  assign merge_im = tag_q[1].valid;
  assign merge_stage = merge_im ? STAGE_ADDR_W'(tag_q[1].stage) : STAGE_ADDR_W'(slot_tag.stage);
  assign merge_fill = merge_im ? held_fill_q : slot_fill;
  assign line_store = run && !flush && (slot_tag.valid || merge_im);
  assign line_store_addr = {merge_stage, merge_im};

  // zero every word once after reset, so no read of the line is unknown in a netlist started from X. the
  // sweep ends before the first fir output can reach a slot, so it never meets a store
  assign line_clear = !clear_q[LINE_ADDR_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= '0;
    end else if (line_clear) begin
      clear_q <= clear_q + 1'b1;
    end
  end

  assign line_wr_req  = line_store || line_clear;
  assign line_wr_addr = line_clear ? clear_q[LINE_ADDR_W-1:0] : line_store_addr;
  assign line_wr_data = line_clear ? '0 : line_next;

  nzc_ram_2p #(
      .DEPTH(LINE_DEPTH),
      .WIDTH(LINE_W)
  ) u_line (
      .clk    (clk),
      .wr_req (line_wr_req),
      .wr_addr(line_wr_addr),
      .wr_data(line_wr_data),
      .rd_req (line_read),
      .rd_addr(line_read_addr),
      .rd_data(line_kept)
  );

  // new pair in front of the kept line, entries not written since the flush read as zero
  always_comb begin
    odd_tap[0]  = merge_im ? held_odd_im_q : slot_odd_re;
    even_tap[0] = merge_im ? held_even_im_q : slot_even_re;
    for (int t = 1; t < ODD_TAPS; t++) begin
      odd_tap[t] = line_kept[(t-1)*DATA_W+:DATA_W];
    end
    for (int t = 1; t < EVEN_TAPS; t++) begin
      even_tap[t] = line_kept[(KEPT_ODD+t-1)*DATA_W+:DATA_W];
    end
    for (int t = 0; t < ODD_TAPS; t++) begin
      if (merge_fill <= FILL_W'(t)) odd_tap[t] = '0;
    end
    for (int t = 0; t < EVEN_TAPS; t++) begin
      if (merge_fill <= FILL_W'(t)) even_tap[t] = '0;
    end
  end

  always_comb begin
    for (int t = 0; t < KEPT_ODD; t++) begin
      line_next[t*DATA_W+:DATA_W] = odd_tap[t];
    end
    for (int t = 0; t < KEPT_EVEN; t++) begin
      line_next[(KEPT_ODD+t)*DATA_W+:DATA_W] = even_tap[t];
    end
  end

  // symmetric pre-add, I in the slot and Q in the cycle after
  always_comb begin
    for (int t = 0; t < EVEN_TAPS; t++) begin
      pre_sum[t] = PRE_W'(odd_tap[t]) + PRE_W'(odd_tap[ODD_TAPS-1-t]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_re_s1 <= '{default: '0};
      centre_re_s1 <= '0;
    end else if (run && slot_tag.valid) begin
      pre_re_s1 <= pre_sum;
      centre_re_s1 <= even_tap[EVEN_TAPS-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_im_s1 <= '{default: '0};
      centre_im_s1 <= '0;
    end else if (run && merge_im) begin
      pre_im_s1 <= pre_sum;
      centre_im_s1 <= even_tap[EVEN_TAPS-1];
    end
  end

  // one product set for both rails: I in the cycle after the select, Q in the cycle after that
  always_comb begin
    for (int t = 0; t < EVEN_TAPS; t++) begin
      operand[t] = tag_q[1].valid ? pre_re_s1[t] : pre_im_s1[t];
    end
  end

  // shift-and-add products, each only as wide as its tap needs
  for (genvar t = 0; t < EVEN_TAPS; t++) begin : g_tap
    localparam int COEF = int'(NZC_TUNER_HB[t]);
    localparam int unsigned TERM_W = PRE_W + $clog2(magnitude(COEF) + 1);

    logic signed [TERM_W-1:0] term;

    always_comb begin
      term = '0;
      for (int b = 0; b < COEF_BITS; b++) begin
        if (naf_digit(COEF, b) > 0) begin
          term = term + (TERM_W'(operand[t]) <<< b);
        end else if (naf_digit(COEF, b) < 0) begin
          term = term - (TERM_W'(operand[t]) <<< b);
        end
      end
    end

    assign product[t] = ACC_W'(term);
  end

  always_ff @(posedge clk) begin
    if (run) begin
      for (int t = 0; t < EVEN_TAPS; t++) product_s2[t] <= product[t];
      centre_s2 <= tag_q[1].valid ? centre_re_s1 : centre_im_s1;
    end
  end

  // adder tree, the centre tap is a shift
  always_ff @(posedge clk) begin
    if (run) begin
      for (int t = 0; t < 3; t++) begin
        sum4_s3[t] <= product_s2[2*t] + product_s2[2*t+1];
      end
      sum4_s3[3] <= ACC_W'(centre_s2) <<< (SHIFT - 1);
    end
  end

  always_ff @(posedge clk) begin
    if (run) begin
      for (int t = 0; t < 2; t++) sum2_s4[t] <= sum4_s3[2*t] + sum4_s3[2*t+1];
    end
  end

  always_ff @(posedge clk) begin
    if (run) sum_s5 <= sum2_s4[0] + sum2_s4[1];
  end

  // round and saturate, I one cycle ahead of Q so both leave together
  assign rounded = (sum_s5 + ROUND) >>> SHIFT;
  assign result_sat = rounded > DATA_MAX || rounded < DATA_MIN;
  assign result = (rounded > DATA_MAX) ? DATA_W'(DATA_MAX) :
                  (rounded < DATA_MIN) ? DATA_W'(DATA_MIN) : DATA_W'(rounded);

  always_ff @(posedge clk) begin
    if (run && tag_q[5].valid) begin
      result_re_s7 <= result;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_re_q <= 1'b0;
    end else if (run && tag_q[5].valid) begin
      sat_re_q <= result_sat;
    end
  end

  always_ff @(posedge clk) begin
    if (run && tag_q[6].valid) begin
      result_im_s7 <= result;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hb_sat_count_s7 <= '0;
    end else if (flush) begin
      hb_sat_count_s7 <= '0;
    end else if (run) begin
      hb_sat_count_s7 <= tag_q[6].valid ? 2'(sat_re_q) + 2'(result_sat) : 2'd0;
    end
  end

  assign hb_out_valid_s7 = tag_q[PIPE].valid && (tag_q[PIPE].stage == last_stage_q);
  assign hb_out_gap_s7 = tag_q[PIPE].gap;
  assign hb_out_ovr_s7 = tag_q[PIPE].ovr;
  assign hb_out_re_s7 = result_re_s7;
  assign hb_out_im_s7 = result_im_s7;

endmodule

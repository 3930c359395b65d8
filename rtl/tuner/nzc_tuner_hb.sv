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
  localparam int unsigned PRE_W = DATA_W + 1;
  localparam int unsigned ACC_W = 38;
  localparam int unsigned SHIFT = NZC_TUNER_HB_FRAC;
  localparam logic signed [ACC_W-1:0] ROUND = ACC_W'(1) <<< (SHIFT - 1);
  localparam logic signed [ACC_W-1:0] DATA_MAX = ACC_W'((1 << (DATA_W - 1)) - 1);
  localparam logic signed [ACC_W-1:0] DATA_MIN = -ACC_W'(1 << (DATA_W - 1));
  localparam int unsigned SLOT_W = 10;
  localparam logic [SLOT_W-1:0] SLOT_START = SLOT_W'(996);
  localparam int unsigned PIPE = 7;

  typedef struct packed {
    logic valid;
    logic [STAGE_W-1:0] stage;
    logic gap;
    logic ovr;
  } tag_t;

  // per-stage delay lines
  logic signed [DATA_W-1:0] odd_re_q[STAGES][ODD_TAPS];
  logic signed [DATA_W-1:0] odd_im_q[STAGES][ODD_TAPS];
  logic signed [DATA_W-1:0] even_re_q[STAGES][EVEN_TAPS];
  logic signed [DATA_W-1:0] even_im_q[STAGES][EVEN_TAPS];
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
  logic [SLOT_W-1:0] slot_q;
  logic [SLOT_W-2:0] slot_half;
  logic slot_open;
  logic [STAGE_W-1:0] slot_stage;
  logic [STAGES-1:0] slot_take;

  tag_t tag_q[1:PIPE];
  tag_t slot_tag;

  logic signed [DATA_W-1:0] odd_re_s1[ODD_TAPS];
  logic signed [DATA_W-1:0] odd_im_s1[ODD_TAPS];
  logic signed [DATA_W-1:0] centre_re_s1;
  logic signed [DATA_W-1:0] centre_im_s1;
  logic signed [PRE_W-1:0] pre_re_s2[EVEN_TAPS];
  logic signed [PRE_W-1:0] pre_im_s2[EVEN_TAPS];
  logic signed [DATA_W-1:0] centre_re_s2;
  logic signed [DATA_W-1:0] centre_im_s2;
  logic signed [ACC_W-1:0] product_re_s3[EVEN_TAPS+1];
  logic signed [ACC_W-1:0] product_im_s3[EVEN_TAPS+1];
  logic signed [ACC_W-1:0] sum4_re_s4[4];
  logic signed [ACC_W-1:0] sum4_im_s4[4];
  logic signed [ACC_W-1:0] sum2_re_s5[2];
  logic signed [ACC_W-1:0] sum2_im_s5[2];
  logic signed [ACC_W-1:0] sum_re_s6;
  logic signed [ACC_W-1:0] sum_im_s6;
  logic signed [ACC_W-1:0] rounded_re;
  logic signed [ACC_W-1:0] rounded_im;
  logic signed [DATA_W-1:0] result_re_s7;
  logic signed [DATA_W-1:0] result_im_s7;

  assign stage_count = (hb_count == '0) ? NZC_HB_W'(1) :
                       (hb_count > NZC_HB_W'(NZC_HB_MAX)) ? NZC_HB_W'(NZC_HB_MAX) : hb_count;

  // line inputs: fir into stage 0, results of stage i into stage i+1
  always_comb begin
    line_write[0] = fir_hb_valid;
    line_re[0] = fir_hb_re;
    line_im[0] = fir_hb_im;
    line_gap[0] = fir_hb_gap;
    line_ovr[0] = fir_hb_ovr;
    for (int i = 1; i < STAGES; i++) begin
      line_write[i] = tag_q[PIPE].valid && (tag_q[PIPE].stage == STAGE_W'(i - 1)) &&
                      (STAGE_W'(i) < STAGE_W'(stage_count));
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

  always_comb begin
    for (int i = 0; i < STAGES; i++) begin
      slot_take[i] = slot_open && (slot_stage == STAGE_W'(i)) && pair_valid_q[i] &&
                     (STAGE_W'(i) < STAGE_W'(stage_count));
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

  // pair tracking
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_odd_q   <= '0;
      pair_valid_q <= '0;
      pair_gap_q   <= '0;
      pair_ovr_q   <= '0;
      even_gap_q   <= '0;
      even_ovr_q   <= '0;
    end else if (flush) begin
      next_odd_q   <= '0;
      pair_valid_q <= '0;
      pair_gap_q   <= '0;
      pair_ovr_q   <= '0;
      even_gap_q   <= '0;
      even_ovr_q   <= '0;
    end else if (run) begin
      for (int i = 0; i < STAGES; i++) begin
        if (line_write[i]) begin
          next_odd_q[i] <= !next_odd_q[i];
          if (next_odd_q[i]) begin
            pair_valid_q[i] <= 1'b1;
            pair_gap_q[i]   <= even_gap_q[i] || line_gap[i];
            pair_ovr_q[i]   <= even_ovr_q[i] || line_ovr[i];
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

  // delay lines, newest at index 0
  always_ff @(posedge clk) begin
    for (int i = 0; i < STAGES; i++) begin
      if (flush) begin
        for (int t = 0; t < ODD_TAPS; t++) begin
          odd_re_q[i][t] <= '0;
          odd_im_q[i][t] <= '0;
        end
        for (int t = 0; t < EVEN_TAPS; t++) begin
          even_re_q[i][t] <= '0;
          even_im_q[i][t] <= '0;
        end
      end else if (run && line_write[i]) begin
        if (next_odd_q[i]) begin
          odd_re_q[i][0] <= line_re[i];
          odd_im_q[i][0] <= line_im[i];
          for (int t = 1; t < ODD_TAPS; t++) begin
            odd_re_q[i][t] <= odd_re_q[i][t-1];
            odd_im_q[i][t] <= odd_im_q[i][t-1];
          end
        end else begin
          even_re_q[i][0] <= line_re[i];
          even_im_q[i][0] <= line_im[i];
          for (int t = 1; t < EVEN_TAPS; t++) begin
            even_re_q[i][t] <= even_re_q[i][t-1];
            even_im_q[i][t] <= even_im_q[i][t-1];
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

  // operand select
  always_ff @(posedge clk) begin
    if (run && slot_tag.valid) begin
      for (int t = 0; t < ODD_TAPS; t++) begin
        odd_re_s1[t] <= '0;
        odd_im_s1[t] <= '0;
      end
      centre_re_s1 <= '0;
      centre_im_s1 <= '0;
      for (int i = 0; i < STAGES; i++) begin
        if (slot_take[i]) begin
          for (int t = 0; t < ODD_TAPS; t++) begin
            odd_re_s1[t] <= odd_re_q[i][t];
            odd_im_s1[t] <= odd_im_q[i][t];
          end
          centre_re_s1 <= even_re_q[i][EVEN_TAPS-1];
          centre_im_s1 <= even_im_q[i][EVEN_TAPS-1];
        end
      end
    end
  end

  // symmetric pre-add
  always_ff @(posedge clk) begin
    if (run && tag_q[1].valid) begin
      for (int t = 0; t < EVEN_TAPS; t++) begin
        pre_re_s2[t] <= PRE_W'(odd_re_s1[t]) + PRE_W'(odd_re_s1[ODD_TAPS-1-t]);
        pre_im_s2[t] <= PRE_W'(odd_im_s1[t]) + PRE_W'(odd_im_s1[ODD_TAPS-1-t]);
      end
      centre_re_s2 <= centre_re_s1;
      centre_im_s2 <= centre_im_s1;
    end
  end

  // constant products, centre tap is a shift
  always_ff @(posedge clk) begin
    if (run && tag_q[2].valid) begin
      for (int t = 0; t < EVEN_TAPS; t++) begin
        product_re_s3[t] <= ACC_W'(pre_re_s2[t]) * ACC_W'(NZC_TUNER_HB[t]);
        product_im_s3[t] <= ACC_W'(pre_im_s2[t]) * ACC_W'(NZC_TUNER_HB[t]);
      end
      product_re_s3[EVEN_TAPS] <= ACC_W'(centre_re_s2) <<< (SHIFT - 1);
      product_im_s3[EVEN_TAPS] <= ACC_W'(centre_im_s2) <<< (SHIFT - 1);
    end
  end

  // adder tree
  always_ff @(posedge clk) begin
    if (run && tag_q[3].valid) begin
      for (int t = 0; t < 3; t++) begin
        sum4_re_s4[t] <= product_re_s3[2*t] + product_re_s3[2*t+1];
        sum4_im_s4[t] <= product_im_s3[2*t] + product_im_s3[2*t+1];
      end
      sum4_re_s4[3] <= product_re_s3[EVEN_TAPS];
      sum4_im_s4[3] <= product_im_s3[EVEN_TAPS];
    end
  end

  always_ff @(posedge clk) begin
    if (run && tag_q[4].valid) begin
      for (int t = 0; t < 2; t++) begin
        sum2_re_s5[t] <= sum4_re_s4[2*t] + sum4_re_s4[2*t+1];
        sum2_im_s5[t] <= sum4_im_s4[2*t] + sum4_im_s4[2*t+1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (run && tag_q[5].valid) begin
      sum_re_s6 <= sum2_re_s5[0] + sum2_re_s5[1];
      sum_im_s6 <= sum2_im_s5[0] + sum2_im_s5[1];
    end
  end

  // round and saturate
  assign rounded_re = (sum_re_s6 + ROUND) >>> SHIFT;
  assign rounded_im = (sum_im_s6 + ROUND) >>> SHIFT;

  always_ff @(posedge clk) begin
    if (run && tag_q[6].valid) begin
      result_re_s7 <= (rounded_re > DATA_MAX) ? DATA_W'(DATA_MAX) :
                      (rounded_re < DATA_MIN) ? DATA_W'(DATA_MIN) : DATA_W'(rounded_re);
      result_im_s7 <= (rounded_im > DATA_MAX) ? DATA_W'(DATA_MAX) :
                      (rounded_im < DATA_MIN) ? DATA_W'(DATA_MIN) : DATA_W'(rounded_im);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hb_sat_count_s7 <= '0;
    end else if (flush) begin
      hb_sat_count_s7 <= '0;
    end else if (run) begin
      hb_sat_count_s7 <= tag_q[6].valid ?
          2'(rounded_re > DATA_MAX || rounded_re < DATA_MIN) +
          2'(rounded_im > DATA_MAX || rounded_im < DATA_MIN) : 2'd0;
    end
  end

  assign hb_out_valid_s7 = tag_q[PIPE].valid && (tag_q[PIPE].stage == STAGE_W'(stage_count - 1'b1));
  assign hb_out_gap_s7 = tag_q[PIPE].gap;
  assign hb_out_ovr_s7 = tag_q[PIPE].ovr;
  assign hb_out_re_s7 = result_re_s7;
  assign hb_out_im_s7 = result_im_s7;

endmodule

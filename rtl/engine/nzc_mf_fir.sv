module nzc_mf_fir
  import nzc_pkg::*;
#(
    parameter int unsigned TAG_W = 8,
    parameter int unsigned COEFS = 21
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      mf_fir_flush,
    input  logic                                      mf_fir_run,
    input  logic                                      mf_fir_push,
    input  nzc_cplx_t   [      1:0]                   mf_fir_pair,
    input  logic        [TAG_W-1:0]                   mf_fir_tag,
    input  logic signed [COEFS-1:0][NZC_SAMPLE_W-1:0] mf_fir_coef,
    output logic                                      fir_mf_valid,
    output logic        [TAG_W-1:0]                   fir_mf_tag,
    output nzc_cplx_t   [      1:0]                   fir_mf_sample,
    output logic        [      3:0]                   fir_mf_sat
);

  localparam int unsigned TAPS = 2 * COEFS - 1;
  localparam int unsigned LINE = TAPS + 1;
  localparam int unsigned PAIRS = COEFS - 1;
  localparam int unsigned PRE_W = NZC_SAMPLE_W + 1;
  localparam int unsigned PROD_W = PRE_W + NZC_SAMPLE_W;
  localparam int unsigned ACC_W = PROD_W + 5;
  localparam int unsigned STAGES = 8;
  localparam int unsigned LANES = 2;
  localparam int unsigned RAILS = 2;
  localparam int unsigned L1 = (COEFS + 1) / 2;
  localparam int unsigned L2 = (L1 + 1) / 2;
  localparam int unsigned L3 = (L2 + 1) / 2;
  localparam int unsigned L4 = (L3 + 1) / 2;

  typedef logic signed [NZC_SAMPLE_W-1:0] sample_t;
  typedef logic signed [PRE_W-1:0] pre_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  // delay line, index 0 newest, per rail
  sample_t line_q[RAILS][LINE];
  sample_t line_d[RAILS][LINE];

  pre_t pre_q[LANES][RAILS][COEFS];
  prod_t prod_q[LANES][RAILS][COEFS];
  acc_t sum1_q[LANES][RAILS][L1];
  acc_t sum2_q[LANES][RAILS][L2];
  acc_t sum3_q[LANES][RAILS][L3];
  acc_t sum4_q[LANES][RAILS][L4];
  acc_t sum5_q[LANES][RAILS];

  logic [STAGES-1:0] valid_q;
  logic [TAG_W-1:0] tag_q[STAGES];

  // five adder levels keep the latency
  if (COEFS < 2 || COEFS > 32) begin : g_check
    $error("nzc_mf_fir: unsupported coefficient count %0d", COEFS);
  end

  // new line contents with the pushed pair
  always_comb begin
    for (int rail = 0; rail < RAILS; rail++) begin
      line_d[rail][0] = rail == 0 ? mf_fir_pair[1].re : mf_fir_pair[1].im;
      line_d[rail][1] = rail == 0 ? mf_fir_pair[0].re : mf_fir_pair[0].im;
      for (int k = 2; k < LINE; k++) begin
        line_d[rail][k] = line_q[rail][k-2];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (mf_fir_run && mf_fir_push) begin
      line_q <= line_d;
    end
  end

  // symmetric pre-add, lane 1 is the later output
  always_ff @(posedge clk) begin
    if (mf_fir_run && mf_fir_push) begin
      for (int rail = 0; rail < RAILS; rail++) begin
        for (int j = 0; j < PAIRS; j++) begin
          pre_q[1][rail][j] <= pre_t'(line_d[rail][j]) + pre_t'(line_d[rail][TAPS-1-j]);
          pre_q[0][rail][j] <= pre_t'(line_d[rail][j+1]) + pre_t'(line_d[rail][TAPS-j]);
        end
        pre_q[1][rail][PAIRS] <= pre_t'(line_d[rail][PAIRS]);
        pre_q[0][rail][PAIRS] <= pre_t'(line_d[rail][PAIRS+1]);
      end
    end
  end

  // products
  always_ff @(posedge clk) begin
    if (mf_fir_run) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int rail = 0; rail < RAILS; rail++) begin
          for (int j = 0; j < COEFS; j++) begin
            prod_q[lane][rail][j] <= pre_q[lane][rail][j] * prod_t'($signed(mf_fir_coef[j]));
          end
        end
      end
    end
  end

  // adder tree
  always_ff @(posedge clk) begin
    if (mf_fir_run) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int rail = 0; rail < RAILS; rail++) begin
          for (int k = 0; k < L1; k++) begin
            if (2 * k + 1 < COEFS) begin
              sum1_q[lane][rail][k] <= acc_t'(prod_q[lane][rail][2*k]) +
                                       acc_t'(prod_q[lane][rail][2*k+1]);
            end else begin
              sum1_q[lane][rail][k] <= acc_t'(prod_q[lane][rail][2*k]);
            end
          end
          for (int k = 0; k < L2; k++) begin
            if (2 * k + 1 < L1) begin
              sum2_q[lane][rail][k] <= sum1_q[lane][rail][2*k] + sum1_q[lane][rail][2*k+1];
            end else begin
              sum2_q[lane][rail][k] <= sum1_q[lane][rail][2*k];
            end
          end
          for (int k = 0; k < L3; k++) begin
            if (2 * k + 1 < L2) begin
              sum3_q[lane][rail][k] <= sum2_q[lane][rail][2*k] + sum2_q[lane][rail][2*k+1];
            end else begin
              sum3_q[lane][rail][k] <= sum2_q[lane][rail][2*k];
            end
          end
          for (int k = 0; k < L4; k++) begin
            if (2 * k + 1 < L3) begin
              sum4_q[lane][rail][k] <= sum3_q[lane][rail][2*k] + sum3_q[lane][rail][2*k+1];
            end else begin
              sum4_q[lane][rail][k] <= sum3_q[lane][rail][2*k];
            end
          end
          if (L4 > 1) begin
            sum5_q[lane][rail] <= sum4_q[lane][rail][0] + sum4_q[lane][rail][L4-1];
          end else begin
            sum5_q[lane][rail] <= sum4_q[lane][rail][0];
          end
        end
      end
    end
  end

  // round, shift by 15, saturate
  acc_t rounded[LANES][RAILS];
  sample_t clamped[LANES][RAILS];
  logic [3:0] clamp_hit;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int rail = 0; rail < RAILS; rail++) begin
        rounded[lane][rail] = (sum5_q[lane][rail] + acc_t'(1 << 14)) >>> 15;
        clamp_hit[2*lane+rail] = 1'b0;
        clamped[lane][rail] = sample_t'(rounded[lane][rail]);
        if (rounded[lane][rail] > acc_t'(32767)) begin
          clamp_hit[2*lane+rail] = 1'b1;
          clamped[lane][rail] = sample_t'(32767);
        end else if (rounded[lane][rail] < -acc_t'(32768)) begin
          clamp_hit[2*lane+rail] = 1'b1;
          clamped[lane][rail] = sample_t'(-32768);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (mf_fir_run) begin
      for (int lane = 0; lane < LANES; lane++) begin
        fir_mf_sample[lane].re <= clamped[lane][0];
        fir_mf_sample[lane].im <= clamped[lane][1];
      end
      fir_mf_sat <= clamp_hit;
    end
  end

  // valid and tag alongside the data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (mf_fir_flush) begin
      valid_q <= '0;
    end else if (mf_fir_run) begin
      valid_q <= {valid_q[STAGES-2:0], mf_fir_push};
    end
  end

  always_ff @(posedge clk) begin
    if (mf_fir_run) begin
      tag_q[0] <= mf_fir_tag;
      for (int stage = 1; stage < STAGES; stage++) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
  end

  assign fir_mf_valid = valid_q[STAGES-1];
  assign fir_mf_tag   = tag_q[STAGES-1];

endmodule

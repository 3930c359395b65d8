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

  localparam int unsigned Taps = 2 * COEFS - 1;
  localparam int unsigned Line = Taps + 1;
  localparam int unsigned Pairs = COEFS - 1;
  localparam int unsigned PreW = NZC_SAMPLE_W + 1;
  localparam int unsigned ProdW = PreW + NZC_SAMPLE_W;
  localparam int unsigned AccW = ProdW + 5;
  localparam int unsigned Stages = 8;
  localparam int unsigned Lanes = 2;
  localparam int unsigned Rails = 2;
  localparam int unsigned L1 = 11;
  localparam int unsigned L2 = 6;
  localparam int unsigned L3 = 3;
  localparam int unsigned L4 = 2;

  typedef logic signed [NZC_SAMPLE_W-1:0] sample_t;
  typedef logic signed [PreW-1:0] pre_t;
  typedef logic signed [ProdW-1:0] prod_t;
  typedef logic signed [AccW-1:0] acc_t;

  // delay line, index 0 newest, per rail
  sample_t line_q[Rails][Line];
  sample_t line_d[Rails][Line];

  pre_t pre_q[Lanes][Rails][COEFS];
  prod_t prod_q[Lanes][Rails][COEFS];
  acc_t sum1_q[Lanes][Rails][L1];
  acc_t sum2_q[Lanes][Rails][L2];
  acc_t sum3_q[Lanes][Rails][L3];
  acc_t sum4_q[Lanes][Rails][L4];
  acc_t sum5_q[Lanes][Rails];

  logic [Stages-1:0] valid_q;
  logic [TAG_W-1:0] tag_q[Stages];

  // new line contents with the pushed pair
  always_comb begin
    for (int rail = 0; rail < Rails; rail++) begin
      line_d[rail][0] = rail == 0 ? mf_fir_pair[1].re : mf_fir_pair[1].im;
      line_d[rail][1] = rail == 0 ? mf_fir_pair[0].re : mf_fir_pair[0].im;
      for (int k = 2; k < Line; k++) begin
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
      for (int rail = 0; rail < Rails; rail++) begin
        for (int j = 0; j < Pairs; j++) begin
          pre_q[1][rail][j] <= pre_t'(line_d[rail][j]) + pre_t'(line_d[rail][Taps-1-j]);
          pre_q[0][rail][j] <= pre_t'(line_d[rail][j+1]) + pre_t'(line_d[rail][Taps-j]);
        end
        pre_q[1][rail][Pairs] <= pre_t'(line_d[rail][Pairs]);
        pre_q[0][rail][Pairs] <= pre_t'(line_d[rail][Pairs+1]);
      end
    end
  end

  // products
  always_ff @(posedge clk) begin
    if (mf_fir_run) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        for (int rail = 0; rail < Rails; rail++) begin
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
      for (int lane = 0; lane < Lanes; lane++) begin
        for (int rail = 0; rail < Rails; rail++) begin
          for (int k = 0; k < L1 - 1; k++) begin
            sum1_q[lane][rail][k] <= acc_t'(prod_q[lane][rail][2*k]) +
                                     acc_t'(prod_q[lane][rail][2*k+1]);
          end
          sum1_q[lane][rail][L1-1] <= acc_t'(prod_q[lane][rail][COEFS-1]);
          for (int k = 0; k < L2 - 1; k++) begin
            sum2_q[lane][rail][k] <= sum1_q[lane][rail][2*k] + sum1_q[lane][rail][2*k+1];
          end
          sum2_q[lane][rail][L2-1] <= sum1_q[lane][rail][L1-1];
          for (int k = 0; k < L3; k++) begin
            sum3_q[lane][rail][k] <= sum2_q[lane][rail][2*k] + sum2_q[lane][rail][2*k+1];
          end
          sum4_q[lane][rail][0] <= sum3_q[lane][rail][0] + sum3_q[lane][rail][1];
          sum4_q[lane][rail][1] <= sum3_q[lane][rail][2];
          sum5_q[lane][rail] <= sum4_q[lane][rail][0] + sum4_q[lane][rail][1];
        end
      end
    end
  end

  // round, shift by 15, saturate
  acc_t rounded[Lanes][Rails];
  sample_t clamped[Lanes][Rails];
  logic [3:0] clamp_hit;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int rail = 0; rail < Rails; rail++) begin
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
      for (int lane = 0; lane < Lanes; lane++) begin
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
      valid_q <= {valid_q[Stages-2:0], mf_fir_push};
    end
  end

  always_ff @(posedge clk) begin
    if (mf_fir_run) begin
      tag_q[0] <= mf_fir_tag;
      for (int stage = 1; stage < Stages; stage++) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
  end

  assign fir_mf_valid = valid_q[Stages-1];
  assign fir_mf_tag   = tag_q[Stages-1];

endmodule

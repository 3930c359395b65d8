module nzc_dma_track
  import nzc_pkg::*;
  import nzc_dma_pkg::*;
#(
    parameter int unsigned NZC_NUM_CARRIERS = NZC_MAX_CARRIERS,
    parameter int unsigned TRACK_DEPTH = NZC_DMA_TRACK_DEPTH,
    localparam int unsigned CARRIER_IDX_W = NZC_NUM_CARRIERS > 1 ? $clog2(NZC_NUM_CARRIERS) : 1
) (
    input logic clk,
    input logic rst_n,

    // bursts issued by the allocator
    input logic                     alloc_track_push_valid,
    input logic [NZC_CARRIER_W-1:0] alloc_track_push_carrier,
    input logic                     alloc_track_push_record,
    input logic                     alloc_track_apply_valid,
    input logic [CARRIER_IDX_W-1:0] alloc_track_apply_carrier,
    input logic                     alloc_track_apply_start,

    input nzc_ring_cfg_t [NZC_NUM_CARRIERS-1:0] regs_dma_ring,

    // axi write response
    input  logic [NZC_AXI_ID_W-1:0] m_axi_bid,
    // okay and exokay are alike here, bit 1 flags slverr and decerr
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [             1:0] m_axi_bresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    m_axi_bvalid,
    output logic                    m_axi_bready,

    // carrier state
    output logic [NZC_NUM_CARRIERS-1:0]                     track_alloc_halted,
    output logic [NZC_NUM_CARRIERS-1:0][NZC_RING_IDX_W-1:0] track_alloc_wr_idx,
    output logic [NZC_NUM_CARRIERS-1:0]                     track_alloc_idle,
    output logic [NZC_NUM_CARRIERS-1:0]                     track_alloc_full,
    output logic [NZC_NUM_CARRIERS-1:0]                     track_regs_error,
    output logic [NZC_NUM_CARRIERS-1:0]                     track_regs_frame
);

  localparam int unsigned CARRIERS = NZC_NUM_CARRIERS;
  localparam int unsigned DEPTH = TRACK_DEPTH;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic bready_q;
  logic b_fire;
  logic b_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bready_q <= 1'b0;
    end else begin
      bready_q <= 1'b1;
    end
  end

  assign m_axi_bready = bready_q;
  assign b_fire = m_axi_bvalid && bready_q;
  assign b_error = m_axi_bresp[1];

  logic [CARRIERS-1:0][DEPTH-1:0] kind_q;
  logic [CARRIERS-1:0][PTR_W-1:0] head_q;
  logic [CARRIERS-1:0][COUNT_W-1:0] count_q;
  logic [CARRIERS-1:0][COUNT_W-1:0] records_q;
  logic [CARRIERS-1:0] halted_q;
  logic [CARRIERS-1:0][NZC_RING_IDX_W-1:0] wr_idx_q;
  logic [CARRIERS-1:0] error_q;
  logic [CARRIERS-1:0] frame_q;
  logic [CARRIERS-1:0] commit_vec;

  for (genvar c = 0; c < CARRIERS; c++) begin : g_carrier
    logic push;
    logic pop;
    logic pop_record;
    logic apply;
    logic commit;
    logic [PTR_W-1:0] tail;
    logic [NZC_RING_IDX_W-1:0] wr_step;

    assign push = alloc_track_push_valid && alloc_track_push_carrier == NZC_CARRIER_W'(c);
    assign pop = b_fire && m_axi_bid == NZC_AXI_ID_W'(c) && count_q[c] != '0;
    assign pop_record = kind_q[c][head_q[c]];
    assign apply = alloc_track_apply_valid && alloc_track_apply_carrier == CARRIER_IDX_W'(c);
    assign commit = pop && pop_record && !b_error && !halted_q[c];
    assign tail = head_q[c] + PTR_W'(count_q[c]);
    assign wr_step = wr_idx_q[c] + 1'b1 == regs_dma_ring[c].slots ? '0 : wr_idx_q[c] + 1'b1;

    // issue-order queue of burst kinds
    always_ff @(posedge clk) begin
      if (push) begin
        kind_q[c][tail] <= alloc_track_push_record;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_q[c]  <= '0;
        count_q[c] <= '0;
      end else begin
        if (pop) begin
          head_q[c] <= head_q[c] + 1'b1;
        end
        if (push != pop) begin
          count_q[c] <= push ? count_q[c] + 1'b1 : count_q[c] - 1'b1;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        records_q[c] <= '0;
      end else if ((push && alloc_track_push_record) != (pop && pop_record)) begin
        records_q[c] <= push && alloc_track_push_record ? records_q[c] + 1'b1 : records_q[c] - 1'b1;
      end
    end

    // halt and write index
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        halted_q[c] <= 1'b0;
        wr_idx_q[c] <= '0;
        error_q[c]  <= 1'b0;
        frame_q[c]  <= 1'b0;
      end else begin
        error_q[c] <= pop && b_error && !halted_q[c];
        frame_q[c] <= commit;
        if (apply) begin
          halted_q[c] <= 1'b0;
          if (alloc_track_apply_start) begin
            wr_idx_q[c] <= '0;
          end
        end else begin
          if (pop && b_error) begin
            halted_q[c] <= 1'b1;
          end
          if (commit) begin
            wr_idx_q[c] <= wr_step;
          end
        end
      end
    end

    assign commit_vec[c] = commit;
    assign track_alloc_idle[c] = count_q[c] == '0;
    assign track_alloc_full[c] = count_q[c] == COUNT_W'(DEPTH);
  end

  assign track_alloc_halted = halted_q;
  assign track_alloc_wr_idx = wr_idx_q;
  assign track_regs_error   = error_q;
  assign track_regs_frame   = frame_q;

endmodule

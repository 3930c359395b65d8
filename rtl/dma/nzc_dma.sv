module nzc_dma
  import nzc_pkg::*;
  import nzc_dma_pkg::*;
#(
    parameter int unsigned NZC_NUM_CARRIERS  = NZC_MAX_CARRIERS,
    parameter int unsigned NZC_DMA_OUT_DEPTH = NZC_DMA_FIFO_DEPTH
) (
    input logic clk,
    input logic rst_n,

    // engines and scheduler
    input  logic         [NZC_NUM_ENGINES-1:0] engine_dma_valid,
    input  nzc_eng_out_t [NZC_NUM_ENGINES-1:0] engine_dma_out,
    output logic         [NZC_NUM_ENGINES-1:0] dma_sched_room,

    // registers
    input  nzc_ring_cfg_t [NZC_NUM_CARRIERS-1:0]                     regs_dma_ring,
    input  logic          [NZC_NUM_CARRIERS-1:0][NZC_RING_IDX_W-1:0] regs_dma_rd_idx,
    input  logic          [NZC_NUM_CARRIERS-1:0]                     regs_dma_start,
    input  logic          [NZC_NUM_CARRIERS-1:0]                     regs_dma_restart,
    input  nzc_axi_cfg_t                                             regs_dma_axi_cfg,
    input  logic                                                     regs_dma_clear,
    output nzc_dma_stat_t [NZC_NUM_CARRIERS-1:0]                     dma_regs_stat,
    output logic          [NZC_NUM_CARRIERS-1:0]                     dma_regs_error,
    output logic          [NZC_NUM_CARRIERS-1:0]                     dma_regs_frame,

    // axi write address
    output logic [  NZC_AXI_ID_W-1:0] m_axi_awid,
    output logic [NZC_AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [               7:0] m_axi_awlen,
    output logic [               2:0] m_axi_awsize,
    output logic [               1:0] m_axi_awburst,
    output logic                      m_axi_awlock,
    output logic [               3:0] m_axi_awcache,
    output logic [               2:0] m_axi_awprot,
    output logic [               3:0] m_axi_awqos,
    output logic                      m_axi_awvalid,
    input  logic                      m_axi_awready,

    // axi write data
    output logic [NZC_AXI_DATA_W-1:0] m_axi_wdata,
    output logic [NZC_AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                      m_axi_wlast,
    output logic                      m_axi_wvalid,
    input  logic                      m_axi_wready,

    // axi write response
    input  logic [NZC_AXI_ID_W-1:0] m_axi_bid,
    input  logic [             1:0] m_axi_bresp,
    input  logic                    m_axi_bvalid,
    output logic                    m_axi_bready,

    // axi read address, never used
    output logic [  NZC_AXI_ID_W-1:0] m_axi_arid,
    output logic [NZC_AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [               7:0] m_axi_arlen,
    output logic [               2:0] m_axi_arsize,
    output logic [               1:0] m_axi_arburst,
    output logic                      m_axi_arlock,
    output logic [               3:0] m_axi_arcache,
    output logic [               2:0] m_axi_arprot,
    output logic [               3:0] m_axi_arqos,
    output logic                      m_axi_arvalid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                      m_axi_arready,
    /* verilator lint_on UNUSEDSIGNAL */

    // axi read data, never used
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  NZC_AXI_ID_W-1:0] m_axi_rid,
    input  logic [NZC_AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [               1:0] m_axi_rresp,
    input  logic                      m_axi_rlast,
    input  logic                      m_axi_rvalid,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      m_axi_rready
);

  localparam int unsigned CARRIERS = NZC_NUM_CARRIERS;
  localparam int unsigned CARRIER_IDX_W = CARRIERS > 1 ? $clog2(CARRIERS) : 1;
  localparam int unsigned STAGE_ADDR_W = CARRIER_IDX_W + 1 + NZC_DMA_BEAT_IDX_W;

  logic order_alloc_valid;
  nzc_eng_out_t order_alloc_entry;
  logic alloc_order_ready;

  logic [CARRIERS-1:0] track_alloc_halted;
  logic [CARRIERS-1:0][NZC_RING_IDX_W-1:0] track_alloc_wr_idx;
  logic [CARRIERS-1:0] track_alloc_idle;
  logic [CARRIERS-1:0] track_alloc_full;
  logic alloc_track_apply_valid;
  logic [CARRIER_IDX_W-1:0] alloc_track_apply_carrier;
  logic alloc_track_apply_start;

  logic alloc_axi_beat_valid;
  logic [STAGE_ADDR_W-1:0] alloc_axi_beat_addr;
  logic [NZC_AXI_DATA_W-1:0] alloc_axi_beat_data;
  logic alloc_axi_desc_valid;
  logic axi_alloc_desc_ready;
  nzc_dma_desc_t alloc_axi_desc;
  logic alloc_axi_rec_valid;
  logic axi_alloc_rec_ready;
  nzc_dma_record_t alloc_axi_rec;
  logic axi_alloc_release_valid;
  logic [CARRIER_IDX_W-1:0] axi_alloc_release_carrier;
  logic axi_alloc_release_bsel;

  logic [CARRIERS-1:0][NZC_COUNT_W-1:0] alloc_regs_dropped;
  logic [CARRIERS-1:0] track_regs_error;
  logic [CARRIERS-1:0] track_regs_frame;

  nzc_dma_order #(
      .NZC_NUM_CARRIERS(CARRIERS),
      .FIFO_DEPTH      (NZC_DMA_OUT_DEPTH)
  ) u_order (
      .clk              (clk),
      .rst_n            (rst_n),
      .engine_dma_valid (engine_dma_valid),
      .engine_dma_out   (engine_dma_out),
      .dma_sched_room   (dma_sched_room),
      .order_alloc_valid(order_alloc_valid),
      .order_alloc_entry(order_alloc_entry),
      .alloc_order_ready(alloc_order_ready)
  );

  nzc_dma_alloc #(
      .NZC_NUM_CARRIERS(CARRIERS)
  ) u_alloc (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .order_alloc_valid        (order_alloc_valid),
      .order_alloc_entry        (order_alloc_entry),
      .alloc_order_ready        (alloc_order_ready),
      .regs_dma_ring            (regs_dma_ring),
      .regs_dma_rd_idx          (regs_dma_rd_idx),
      .regs_dma_start           (regs_dma_start),
      .regs_dma_restart         (regs_dma_restart),
      .regs_dma_clear           (regs_dma_clear),
      .track_alloc_halted       (track_alloc_halted),
      .track_alloc_wr_idx       (track_alloc_wr_idx),
      .track_alloc_idle         (track_alloc_idle),
      .track_alloc_full         (track_alloc_full),
      .alloc_track_apply_valid  (alloc_track_apply_valid),
      .alloc_track_apply_carrier(alloc_track_apply_carrier),
      .alloc_track_apply_start  (alloc_track_apply_start),
      .alloc_axi_beat_valid     (alloc_axi_beat_valid),
      .alloc_axi_beat_addr      (alloc_axi_beat_addr),
      .alloc_axi_beat_data      (alloc_axi_beat_data),
      .alloc_axi_desc_valid     (alloc_axi_desc_valid),
      .axi_alloc_desc_ready     (axi_alloc_desc_ready),
      .alloc_axi_desc           (alloc_axi_desc),
      .alloc_axi_rec_valid      (alloc_axi_rec_valid),
      .axi_alloc_rec_ready      (axi_alloc_rec_ready),
      .alloc_axi_rec            (alloc_axi_rec),
      .axi_alloc_release_valid  (axi_alloc_release_valid),
      .axi_alloc_release_carrier(axi_alloc_release_carrier),
      .axi_alloc_release_bsel   (axi_alloc_release_bsel),
      .alloc_regs_dropped       (alloc_regs_dropped)
  );

  nzc_dma_axi #(
      .NZC_NUM_CARRIERS(CARRIERS)
  ) u_axi (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_dma_ring            (regs_dma_ring),
      .regs_dma_axi_cfg         (regs_dma_axi_cfg),
      .alloc_axi_beat_valid     (alloc_axi_beat_valid),
      .alloc_axi_beat_addr      (alloc_axi_beat_addr),
      .alloc_axi_beat_data      (alloc_axi_beat_data),
      .alloc_axi_desc_valid     (alloc_axi_desc_valid),
      .axi_alloc_desc_ready     (axi_alloc_desc_ready),
      .alloc_axi_desc           (alloc_axi_desc),
      .alloc_axi_rec_valid      (alloc_axi_rec_valid),
      .axi_alloc_rec_ready      (axi_alloc_rec_ready),
      .alloc_axi_rec            (alloc_axi_rec),
      .axi_alloc_release_valid  (axi_alloc_release_valid),
      .axi_alloc_release_carrier(axi_alloc_release_carrier),
      .axi_alloc_release_bsel   (axi_alloc_release_bsel),
      .m_axi_awid               (m_axi_awid),
      .m_axi_awaddr             (m_axi_awaddr),
      .m_axi_awlen              (m_axi_awlen),
      .m_axi_awsize             (m_axi_awsize),
      .m_axi_awburst            (m_axi_awburst),
      .m_axi_awlock             (m_axi_awlock),
      .m_axi_awcache            (m_axi_awcache),
      .m_axi_awprot             (m_axi_awprot),
      .m_axi_awqos              (m_axi_awqos),
      .m_axi_awvalid            (m_axi_awvalid),
      .m_axi_awready            (m_axi_awready),
      .m_axi_wdata              (m_axi_wdata),
      .m_axi_wstrb              (m_axi_wstrb),
      .m_axi_wlast              (m_axi_wlast),
      .m_axi_wvalid             (m_axi_wvalid),
      .m_axi_wready             (m_axi_wready)
  );

  nzc_dma_track #(
      .NZC_NUM_CARRIERS(CARRIERS)
  ) u_track (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .alloc_track_push_valid   (alloc_axi_desc_valid),
      .alloc_track_push_carrier (alloc_axi_desc.carrier),
      .alloc_track_push_record  (alloc_axi_desc.record),
      .alloc_track_apply_valid  (alloc_track_apply_valid),
      .alloc_track_apply_carrier(alloc_track_apply_carrier),
      .alloc_track_apply_start  (alloc_track_apply_start),
      .regs_dma_ring            (regs_dma_ring),
      .m_axi_bid                (m_axi_bid),
      .m_axi_bresp              (m_axi_bresp),
      .m_axi_bvalid             (m_axi_bvalid),
      .m_axi_bready             (m_axi_bready),
      .track_alloc_halted       (track_alloc_halted),
      .track_alloc_wr_idx       (track_alloc_wr_idx),
      .track_alloc_idle         (track_alloc_idle),
      .track_alloc_full         (track_alloc_full),
      .track_regs_error         (track_regs_error),
      .track_regs_frame         (track_regs_frame)
  );

  // status
  for (genvar c = 0; c < CARRIERS; c++) begin : g_stat
    assign dma_regs_stat[c] = '{
            wr_idx: track_alloc_wr_idx[c],
            halted: track_alloc_halted[c],
            dropped_frames: alloc_regs_dropped[c]
        };
  end

  assign dma_regs_error = track_regs_error;
  assign dma_regs_frame = track_regs_frame;

  // read channel is idle, r beats are accepted and ignored
  logic rready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rready_q <= 1'b0;
    end else begin
      rready_q <= 1'b1;
    end
  end

  assign m_axi_arid = '0;
  assign m_axi_araddr = '0;
  assign m_axi_arlen = '0;
  assign m_axi_arsize = '0;
  assign m_axi_arburst = '0;
  assign m_axi_arlock = 1'b0;
  assign m_axi_arcache = '0;
  assign m_axi_arprot = '0;
  assign m_axi_arqos = '0;
  assign m_axi_arvalid = 1'b0;
  assign m_axi_rready = rready_q;

endmodule

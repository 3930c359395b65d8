module nzc_dma_axi
  import nzc_pkg::*;
  import nzc_dma_pkg::*;
#(
    parameter int unsigned NZC_NUM_CARRIERS = NZC_MAX_CARRIERS,
    localparam int unsigned CARRIER_IDX_W = NZC_NUM_CARRIERS > 1 ? $clog2(NZC_NUM_CARRIERS) : 1,
    localparam int unsigned STAGE_ADDR_W = CARRIER_IDX_W + 1 + NZC_DMA_BEAT_IDX_W
) (
    input logic clk,
    input logic rst_n,

    input nzc_ring_cfg_t [NZC_NUM_CARRIERS-1:0] regs_dma_ring,
    input nzc_axi_cfg_t                         regs_dma_axi_cfg,

    // staging ram write
    input logic                      alloc_axi_beat_valid,
    input logic [  STAGE_ADDR_W-1:0] alloc_axi_beat_addr,
    input logic [NZC_AXI_DATA_W-1:0] alloc_axi_beat_data,

    // bursts and records
    input  logic                                alloc_axi_desc_valid,
    output logic                                axi_alloc_desc_ready,
    input  nzc_dma_desc_t                       alloc_axi_desc,
    input  logic                                alloc_axi_rec_valid,
    output logic                                axi_alloc_rec_ready,
    input  nzc_dma_record_t                     alloc_axi_rec,
    output logic                                axi_alloc_release_valid,
    output logic            [CARRIER_IDX_W-1:0] axi_alloc_release_carrier,
    output logic                                axi_alloc_release_bsel,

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
    input  logic                      m_axi_wready
);

  localparam int unsigned CARRIERS = NZC_NUM_CARRIERS;
  localparam int unsigned DATA_W = NZC_AXI_DATA_W;
  localparam int unsigned STRB_W = NZC_AXI_STRB_W;
  localparam int unsigned BEAT_W = NZC_DMA_BEAT_IDX_W;
  localparam int unsigned STAGE_DEPTH = CARRIERS * 2 * NZC_DMA_BLOCK_BEATS;
  localparam int unsigned PRODUCT_W = NZC_RING_IDX_W + NZC_STRIDE_W;
  localparam int unsigned PAGE_W = NZC_AXI_ADDR_W - 8;
  localparam int unsigned DESC_DEPTH = 4;
  localparam int unsigned REC_DEPTH = 4;
  localparam int unsigned WAIT_DEPTH = 4;
  localparam int unsigned BEAT_DEPTH = 4;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [2:0] SIZE16 = 3'd4;

  typedef struct packed {
    nzc_dma_desc_t desc;
    nzc_axi_cfg_t  axi_cfg;
  } queued_t;

  typedef struct packed {
    logic [CARRIER_IDX_W-1:0] carrier;
    logic bsel;
    logic record;
    logic [BEAT_W-1:0] first_beat;
    logic [BEAT_W-1:0] last_beat;
    logic [STRB_W-1:0] last_strb;
  } wjob_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic last;
  } wbeat_t;

  // staging ram
  logic stage_rd;
  logic [STAGE_ADDR_W-1:0] stage_rd_addr;
  logic [DATA_W-1:0] stage_rd_data;

  nzc_ram_2p #(
      .DEPTH(STAGE_DEPTH),
      .WIDTH(DATA_W)
  ) u_stage (
      .clk    (clk),
      .wr_req (alloc_axi_beat_valid),
      .wr_addr(alloc_axi_beat_addr),
      .wr_data(alloc_axi_beat_data),
      .rd_req (stage_rd),
      .rd_addr(stage_rd_addr),
      .rd_data(stage_rd_data)
  );

  // descriptor and record queues
  logic desc_pop_valid;
  logic desc_pop_ready;
  queued_t desc_head;
  logic rec_pop_valid;
  logic rec_pop_ready;
  nzc_dma_record_t rec_head;

  nzc_fifo #(
      .WIDTH($bits(queued_t)),
      .DEPTH(DESC_DEPTH)
  ) u_desc (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(alloc_axi_desc_valid),
      .push_ready(axi_alloc_desc_ready),
      .push_data ({alloc_axi_desc, regs_dma_axi_cfg}),
      .pop_valid (desc_pop_valid),
      .pop_ready (desc_pop_ready),
      .pop_data  (desc_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .fifo_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  nzc_fifo #(
      .WIDTH($bits(nzc_dma_record_t)),
      .DEPTH(REC_DEPTH)
  ) u_rec (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(alloc_axi_rec_valid),
      .push_ready(axi_alloc_rec_ready),
      .push_data (alloc_axi_rec),
      .pop_valid (rec_pop_valid),
      .pop_ready (rec_pop_ready),
      .pop_data  (rec_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .fifo_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // address pipeline
  logic sel_valid_q;
  queued_t sel_q;
  logic [NZC_STRIDE_W-1:0] sel_stride_q;
  logic [PAGE_W-1:0] sel_base_q;
  logic mul_valid_q;
  queued_t mul_q;
  logic [PRODUCT_W-1:0] mul_product_q;
  logic [PAGE_W-1:0] mul_base_q;
  logic off_valid_q;
  queued_t off_q;
  logic [PRODUCT_W-1:0] off_block_q;
  logic [PAGE_W-1:0] off_base_q;
  logic aw_valid_q;
  queued_t aw_q;
  logic [NZC_AXI_ADDR_W-1:0] aw_addr_q;
  logic aw_fire;
  logic aw_load;
  logic off_load;
  logic mul_load;
  logic sel_load;
  logic wait_push_ready;
  logic [CARRIER_IDX_W-1:0] desc_carrier;

  assign desc_carrier = CARRIER_IDX_W'(desc_head.desc.carrier);

  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign aw_load = off_valid_q && (!aw_valid_q || aw_fire);
  assign off_load = mul_valid_q && (!off_valid_q || aw_load);
  assign mul_load = sel_valid_q && (!mul_valid_q || off_load);
  assign sel_load = desc_pop_valid && (!sel_valid_q || mul_load);
  assign desc_pop_ready = sel_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_valid_q <= 1'b0;
      mul_valid_q <= 1'b0;
      off_valid_q <= 1'b0;
      aw_valid_q  <= 1'b0;
    end else begin
      if (sel_load || mul_load) begin
        sel_valid_q <= sel_load;
      end
      if (mul_load || off_load) begin
        mul_valid_q <= mul_load;
      end
      if (off_load || aw_load) begin
        off_valid_q <= off_load;
      end
      if (aw_load || aw_fire) begin
        aw_valid_q <= aw_load;
      end
    end
  end

  // ring of the carrier
  always_ff @(posedge clk) begin
    if (sel_load) begin
      sel_q <= desc_head;
      sel_stride_q <= regs_dma_ring[desc_carrier].stride;
      sel_base_q <= regs_dma_ring[desc_carrier].base[NZC_AXI_ADDR_W-1:8];
    end
  end

  // slot times stride
  always_ff @(posedge clk) begin
    if (mul_load) begin
      mul_q <= sel_q;
      mul_product_q <= sel_q.desc.slot * sel_stride_q;
      mul_base_q <= sel_base_q;
    end
  end

  // plus block within the slot
  always_ff @(posedge clk) begin
    if (off_load) begin
      off_q <= mul_q;
      off_block_q <= mul_product_q + PRODUCT_W'(mul_q.desc.block);
      off_base_q <= mul_base_q;
    end
  end

  // plus ring base, 256-byte aligned
  always_ff @(posedge clk) begin
    if (aw_load) begin
      aw_q <= off_q;
      aw_addr_q <= {off_base_q + PAGE_W'(off_block_q), off_q.desc.first_beat, 4'h0};
    end
  end

  assign m_axi_awvalid = aw_valid_q && wait_push_ready;
  assign m_axi_awid = aw_q.desc.carrier;
  assign m_axi_awaddr = aw_addr_q;
  assign m_axi_awlen = 8'(aw_q.desc.last_beat - aw_q.desc.first_beat);
  assign m_axi_awsize = SIZE16;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awlock = 1'b0;
  assign m_axi_awcache = aw_q.axi_cfg.awcache;
  assign m_axi_awprot = aw_q.axi_cfg.awprot;
  assign m_axi_awqos = '0;

  // w jobs in address order
  wjob_t wait_push_data;
  logic  wait_pop_valid;
  logic  wait_pop_ready;
  wjob_t wjob;

  assign wait_push_data = '{
          carrier: CARRIER_IDX_W'(aw_q.desc.carrier),
          bsel: aw_q.desc.bsel,
          record: aw_q.desc.record,
          first_beat: aw_q.desc.first_beat,
          last_beat: aw_q.desc.last_beat,
          last_strb: aw_q.desc.last_strb
      };

  nzc_fifo #(
      .WIDTH($bits(wjob_t)),
      .DEPTH(WAIT_DEPTH)
  ) u_wait (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(aw_fire),
      .push_ready(wait_push_ready),
      .push_data (wait_push_data),
      .pop_valid (wait_pop_valid),
      .pop_ready (wait_pop_ready),
      .pop_data  (wjob),
      /* verilator lint_off PINCONNECTEMPTY */
      .fifo_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // beat reads, one cycle ahead of the beat buffer
  logic [BEAT_W-1:0] beat_q;
  logic [BEAT_W-1:0] beat_idx;
  logic beat_last;
  logic read_issue;
  logic read_valid_q;
  logic read_record_q;
  logic read_last_q;
  logic [STRB_W-1:0] read_strb_q;
  logic [$clog2(BEAT_DEPTH+1)-1:0] beat_count;
  wbeat_t beat_push_data;
  wbeat_t beat_head;
  logic beat_pop_valid;

  assign beat_idx = wjob.record ? beat_q : wjob.first_beat + beat_q;
  assign beat_last = beat_idx == wjob.last_beat;
  assign read_issue = wait_pop_valid && (!wjob.record || rec_pop_valid) &&
      ({1'b0, beat_count} + {{($bits(
      beat_count
  )) {1'b0}}, read_valid_q}) < ($bits(
      beat_count
  ) + 1)'(BEAT_DEPTH);
  assign wait_pop_ready = read_issue && beat_last;
  assign rec_pop_ready = read_issue && beat_last && wjob.record;
  assign stage_rd = read_issue && !wjob.record;
  assign stage_rd_addr = {wjob.carrier, wjob.bsel, beat_idx};

  assign axi_alloc_release_valid = read_issue && beat_last && !wjob.record;
  assign axi_alloc_release_carrier = wjob.carrier;
  assign axi_alloc_release_bsel = wjob.bsel;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= read_issue;
      if (read_issue) begin
        beat_q <= beat_last ? '0 : beat_q + 1'b1;
      end
    end
  end

  logic [DATA_W-1:0] rec_beat_q;

  always_ff @(posedge clk) begin
    if (read_issue) begin
      read_record_q <= wjob.record;
      read_last_q <= beat_last;
      read_strb_q <= beat_last && !wjob.record ? wjob.last_strb : '1;
      rec_beat_q <= beat_q[0] ? rec_head[2*DATA_W-1:DATA_W] : rec_head[DATA_W-1:0];
    end
  end

  assign beat_push_data = '{
          data: read_record_q ? rec_beat_q : stage_rd_data,
          strb: read_strb_q,
          last: read_last_q
      };

  nzc_fifo #(
      .WIDTH($bits(wbeat_t)),
      .DEPTH(BEAT_DEPTH)
  ) u_beat (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(read_valid_q),
      // reads are issued against the free count, so the push is never refused
      /* verilator lint_off PINCONNECTEMPTY */
      .push_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .push_data (beat_push_data),
      .pop_valid (beat_pop_valid),
      .pop_ready (m_axi_wready),
      .pop_data  (beat_head),
      .fifo_count(beat_count)
  );

  assign m_axi_wvalid = beat_pop_valid;
  assign m_axi_wdata  = beat_head.data;
  assign m_axi_wstrb  = beat_head.strb;
  assign m_axi_wlast  = beat_head.last;

endmodule

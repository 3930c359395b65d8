module nzc_gate_dma_tb;
  import nzc_pkg::*;

  localparam int unsigned CARRIERS = NZC_MAX_CARRIERS;
  localparam int unsigned ENGINES = NZC_NUM_ENGINES;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned CHECK_CYCLES = 400;
  localparam int unsigned LLR_ENTRIES = 4;
  localparam logic [NZC_AXI_ADDR_W-1:0] RING_BASE = NZC_AXI_ADDR_W'(40'h00_0001_0000);

  logic clk;
  logic rst_n;
  logic [ENGINES-1:0] engine_dma_valid;
  nzc_eng_out_t [ENGINES-1:0] engine_dma_out;
  logic [ENGINES-1:0] dma_sched_room;
  nzc_ring_cfg_t [CARRIERS-1:0] regs_dma_ring;
  logic [CARRIERS-1:0][NZC_RING_IDX_W-1:0] regs_dma_rd_idx;
  logic [CARRIERS-1:0] regs_dma_start;
  logic [CARRIERS-1:0] regs_dma_restart;
  nzc_axi_cfg_t regs_dma_axi_cfg;
  logic regs_dma_clear;
  nzc_dma_stat_t [CARRIERS-1:0] dma_regs_stat;
  logic [CARRIERS-1:0] dma_regs_error;
  logic [CARRIERS-1:0] dma_regs_frame;
  logic [NZC_AXI_ID_W-1:0] m_axi_awid;
  logic [NZC_AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awlock;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic [3:0] m_axi_awqos;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [NZC_AXI_DATA_W-1:0] m_axi_wdata;
  logic [NZC_AXI_STRB_W-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [NZC_AXI_ID_W-1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [NZC_AXI_ID_W-1:0] m_axi_arid;
  logic [NZC_AXI_ADDR_W-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_arlock;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic [3:0] m_axi_arqos;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [NZC_AXI_ID_W-1:0] m_axi_rid;
  logic [NZC_AXI_DATA_W-1:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic m_axi_rready;

  nzc_dma u_dma (
      .clk             (clk),
      .rst_n           (rst_n),
      .engine_dma_valid(engine_dma_valid),
      .engine_dma_out  (engine_dma_out),
      .dma_sched_room  (dma_sched_room),
      .regs_dma_ring   (regs_dma_ring),
      .regs_dma_rd_idx (regs_dma_rd_idx),
      .regs_dma_start  (regs_dma_start),
      .regs_dma_restart(regs_dma_restart),
      .regs_dma_axi_cfg(regs_dma_axi_cfg),
      .regs_dma_clear  (regs_dma_clear),
      .dma_regs_stat   (dma_regs_stat),
      .dma_regs_error  (dma_regs_error),
      .dma_regs_frame  (dma_regs_frame),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awlock    (m_axi_awlock),
      .m_axi_awcache   (m_axi_awcache),
      .m_axi_awprot    (m_axi_awprot),
      .m_axi_awqos     (m_axi_awqos),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .m_axi_arid      (m_axi_arid),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_arsize    (m_axi_arsize),
      .m_axi_arburst   (m_axi_arburst),
      .m_axi_arlock    (m_axi_arlock),
      .m_axi_arcache   (m_axi_arcache),
      .m_axi_arprot    (m_axi_arprot),
      .m_axi_arqos     (m_axi_arqos),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready),
      .m_axi_rid       (m_axi_rid),
      .m_axi_rdata     (m_axi_rdata),
      .m_axi_rresp     (m_axi_rresp),
      .m_axi_rlast     (m_axi_rlast),
      .m_axi_rvalid    (m_axi_rvalid),
      .m_axi_rready    (m_axi_rready)
  );

  // carrier 0 has a ring of four slots of 256 bytes; the memory takes every beat at once
  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    engine_dma_valid = '0;
    engine_dma_out = '0;
    regs_dma_ring = '0;
    regs_dma_ring[0].base = RING_BASE;
    regs_dma_ring[0].slots = NZC_RING_IDX_W'(4);
    regs_dma_ring[0].stride = NZC_STRIDE_W'(1);
    regs_dma_rd_idx = '0;
    regs_dma_start = '0;
    regs_dma_restart = '0;
    regs_dma_axi_cfg = '0;
    regs_dma_clear = 1'b0;
    m_axi_awready = 1'b1;
    m_axi_wready = 1'b1;
    m_axi_bid = '0;
    m_axi_bresp = 2'b00;
    m_axi_bvalid = 1'b0;
    m_axi_arready = 1'b0;
    m_axi_rid = '0;
    m_axi_rdata = '0;
    m_axi_rresp = '0;
    m_axi_rlast = 1'b0;
    m_axi_rvalid = 1'b0;
  end

  always #1111 clk = ~clk;

  int unsigned errors = 0;
  int unsigned frames = 0;
  int unsigned bursts = 0;

  // address and data channels are checked only with their valids
  task automatic check_known(input string phase, input int unsigned cycle);
    if ($isunknown(
            dma_sched_room
        ) || $isunknown(
            dma_regs_stat
        ) || $isunknown(
            dma_regs_error
        ) || $isunknown(
            dma_regs_frame
        ) || $isunknown(
            m_axi_awvalid
        ) || (m_axi_awvalid && $isunknown(
            {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}
        )) || $isunknown(
            m_axi_wvalid
        ) || (m_axi_wvalid && $isunknown(
            {m_axi_wlast, m_axi_wstrb}
        )) || $isunknown(
            m_axi_bready
        ) || $isunknown(
            m_axi_arvalid
        ) || $isunknown(
            m_axi_rready
        )) begin
      errors++;
      $display(
          "ERROR: unknown output %s cycle %0d: room %b awvalid %b wvalid %b bready %b frame %h",
          phase, cycle, dma_sched_room, m_axi_awvalid, m_axi_wvalid, m_axi_bready, dma_regs_frame);
    end
  endtask

  // write responses, OKAY and in address order, once the burst's last beat is taken
  logic [NZC_AXI_ID_W-1:0] aw_ids[$];
  int unsigned last_beats = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (m_axi_awvalid === 1'b1 && m_axi_awready) begin
        aw_ids.push_back(m_axi_awid);
        bursts++;
        if (m_axi_awaddr < RING_BASE || m_axi_awaddr >= RING_BASE + NZC_AXI_ADDR_W'(4 * 256)) begin
          errors++;
          $display("ERROR: burst to %h, outside the ring of carrier 0", m_axi_awaddr);
        end
      end
      if (m_axi_wvalid === 1'b1 && m_axi_wready && m_axi_wlast === 1'b1) last_beats++;
      if (m_axi_bvalid && m_axi_bready === 1'b1) m_axi_bvalid <= 1'b0;
      else if (!m_axi_bvalid && last_beats != 0 && aw_ids.size() != 0) begin
        m_axi_bvalid <= 1'b1;
        m_axi_bid <= aw_ids.pop_front();
        last_beats--;
      end
      if (dma_regs_frame[0] === 1'b1) frames++;
    end
  end

  // one job of carrier 0 on engine 0: a frame of 12 LLRs, its record and the job end
  task automatic push(input nzc_out_kind_e kind, input logic [NZC_OUT_DATA_W-1:0] data);
    engine_dma_valid[0] = 1'b1;
    engine_dma_out[0].kind = kind;
    engine_dma_out[0].carrier = '0;
    engine_dma_out[0].seq = '0;
    engine_dma_out[0].data = data;
    @(posedge clk);
    #1;
    check_known("job", 0);
  endtask

  initial begin
    nzc_out_llr_t llr;
    nzc_out_rec_lo_t rec_lo;
    nzc_out_rec_hi_t rec_hi;
    @(posedge clk);
    #1;
    check_known("in reset", 0);
    repeat (RESET_CYCLES) @(posedge clk);
    #500;
    rst_n = 1'b1;

    // START in the first cycle after reset. The entries follow a cycle later, because the output
    // FIFOs take no push in the first cycle after reset (their push ready is a flop reset low), which
    // the block never meets, since no job is granted before the context store has been swept.
    regs_dma_start[0] = 1'b1;
    @(posedge clk);
    #1;
    check_known("after reset", 0);
    regs_dma_start[0] = 1'b0;
    for (int unsigned entry = 0; entry < LLR_ENTRIES; entry++) begin
      llr = '0;
      llr.frame_start = (entry == 0);
      llr.count = 2'd3;
      llr.llr = {6'(entry + 1), 6'(-2), 6'(3)};
      push(NZC_OUT_LLR, NZC_OUT_DATA_W'(llr));
    end
    rec_lo = '0;
    rec_lo.timestamp = NZC_TS_W'(1000);
    rec_lo.frame_seq = 32'd0;
    push(NZC_OUT_REC_LO, NZC_OUT_DATA_W'(rec_lo));
    rec_hi = '0;
    rec_hi.llr_count = 32'(3 * LLR_ENTRIES);
    rec_hi.modulation = 8'(NZC_MOD_QPSK);
    push(NZC_OUT_REC_HI, NZC_OUT_DATA_W'(rec_hi));
    push(NZC_OUT_JOB_END, '0);
    engine_dma_valid = '0;

    for (int unsigned cycle = 1; cycle <= CHECK_CYCLES; cycle++) begin
      @(posedge clk);
      #1;
      check_known("after reset", cycle);
    end

    // the slot's record was answered OKAY, so the write index has moved to 1
    if (frames != 1 || dma_regs_stat[0].wr_idx !== NZC_RING_IDX_W'(1) || bursts == 0) begin
      errors++;
      $display("ERROR: %0d bursts, %0d frame pulses and write index %0d, not one frame in slot 0",
               bursts, frames, dma_regs_stat[0].wr_idx);
    end
    if (errors == 0)
      $display(
          "PASS: control outputs known in reset and for %0d cycles after it, %0d bursts, one frame",
          CHECK_CYCLES,
          bursts
      );
    else $display("FAIL: %0d errors", errors);
    $finish;
  end
endmodule

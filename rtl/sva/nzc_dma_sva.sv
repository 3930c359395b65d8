module nzc_dma_sva
  import nzc_pkg::*;
#(
    parameter int unsigned NZC_NUM_CARRIERS = NZC_MAX_CARRIERS
) (
    input logic clk,
    input logic rst_n,

    input logic [NZC_NUM_ENGINES-1:0] engine_dma_valid,
    input logic [NZC_NUM_ENGINES-1:0] fifo_push_ready,

    input logic                        entry_valid,
    input logic                        entry_ready,
    input logic [NZC_NUM_CARRIERS-1:0] entry_halted,

    input logic [  NZC_AXI_ID_W-1:0] m_axi_awid,
    input logic [NZC_AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [               7:0] m_axi_awlen,
    input logic [               2:0] m_axi_awsize,
    input logic [               1:0] m_axi_awburst,
    input logic                      m_axi_awlock,
    input logic [               3:0] m_axi_awcache,
    input logic [               2:0] m_axi_awprot,
    input logic [               3:0] m_axi_awqos,
    input logic                      m_axi_awvalid,
    input logic                      m_axi_awready,
    input logic [NZC_AXI_DATA_W-1:0] m_axi_wdata,
    input logic [NZC_AXI_STRB_W-1:0] m_axi_wstrb,
    input logic                      m_axi_wlast,
    input logic                      m_axi_wvalid,
    input logic                      m_axi_wready,
    input logic                      m_axi_bready,
    input logic [  NZC_AXI_ID_W-1:0] m_axi_bid,
    input logic [               1:0] m_axi_bresp,
    input logic                      m_axi_bvalid,
    input logic                      m_axi_arvalid,
    input logic                      m_axi_rready,

    input logic                        frame_drop,
    input logic                        slot_wrap,
    input logic                        record_held,
    input logic [NZC_NUM_CARRIERS-1:0] halted,
    input logic [NZC_NUM_CARRIERS-1:0] restart
);

  localparam int unsigned BEAT_BYTES = NZC_AXI_DATA_W / 8;

  // high from the first rising edge out of reset on
  logic run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  logic aw_fire;
  logic w_fire;
  int unsigned burst_beats[$];
  int unsigned w_beat_q;
  int unsigned w_expected;
  logic w_expected_valid;

  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_fire  = m_axi_wvalid && m_axi_wready;

  // beats owed per accepted address, in address order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_beats.delete();
      w_beat_q <= 0;
    end else begin
      if (w_fire) begin
        if (m_axi_wlast) begin
          if (burst_beats.size() != 0) begin
            void'(burst_beats.pop_front());
          end
          w_beat_q <= 0;
        end else begin
          w_beat_q <= w_beat_q + 1;
        end
      end
      if (aw_fire) begin
        burst_beats.push_back(int'(m_axi_awlen) + 1);
      end
    end
  end

  always_comb begin
    w_expected_valid = burst_beats.size() != 0;
    w_expected = w_expected_valid ? burst_beats[0] : 0;
  end

  // no valid in reset
  a_reset_quiet :
  assert property (@(posedge clk) rst_n && !run_q |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid);

  // address channel
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awid
  ) && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ) && $stable(
      m_axi_awcache
  ) && $stable(
      m_axi_awprot
  ));
  a_aw_len :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q) m_axi_awvalid |-> m_axi_awlen <= 8'd15);
  a_aw_fixed :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q)
    m_axi_awvalid |-> m_axi_awsize == 3'd4 && m_axi_awburst == 2'b01 && !m_axi_awlock &&
      m_axi_awqos == '0 && m_axi_awaddr[3:0] == '0);
  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q)
    m_axi_awvalid |-> 32'(m_axi_awaddr[11:0]) + (32'(m_axi_awlen) + 1) * BEAT_BYTES <= 4096);
  a_aw_id :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q)
    m_axi_awvalid |-> 32'(m_axi_awid) < NZC_NUM_CARRIERS);

  // data channel
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ));
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q) m_axi_wvalid |-> w_expected_valid);
  a_w_count :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q)
    m_axi_wvalid && w_expected_valid |-> m_axi_wlast == (w_beat_q + 1 == w_expected));
  a_w_strobe :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q)
    m_axi_wvalid && !m_axi_wlast |-> m_axi_wstrb == '1);

  // idle read channel, responses always taken
  a_ar_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q) !m_axi_arvalid);
  a_b_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q) m_axi_bready && m_axi_rready);

  // engines never meet a full fifo
  for (genvar engine = 0; engine < NZC_NUM_ENGINES; engine++) begin : g_engine
    a_fifo_room :
    assert property (@(posedge clk) disable iff (!rst_n || !run_q)
      engine_dma_valid[engine] |-> fifo_push_ready[engine]);
  end

  // a halted carrier never stalls the fifos
  a_halted_no_stall :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q)
    entry_valid && entry_halted != '0 |-> entry_ready);

  // bursts whose last beat is sent and whose response is still owed, in W order
  localparam int unsigned B_WAIT_W = 6;

  logic [NZC_AXI_ID_W-1:0] b_owed[$];
  logic [NZC_AXI_ID_W-1:0] aw_ids[$];
  logic b_out_of_order;
  logic [B_WAIT_W-1:0] b_wait_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_owed.delete();
      aw_ids.delete();
    end else begin
      if (m_axi_bvalid && m_axi_bready) begin
        for (int index = 0; index < b_owed.size(); index++) begin
          if (b_owed[index] == m_axi_bid) begin
            b_owed.delete(index);
            break;
          end
        end
      end
      if (w_fire && m_axi_wlast && aw_ids.size() != 0) begin
        b_owed.push_back(aw_ids.pop_front());
      end
      if (aw_fire) begin
        aw_ids.push_back(m_axi_awid);
      end
    end
  end

  always_comb begin
    b_out_of_order = m_axi_bvalid && b_owed.size() > 1 && b_owed[0] != m_axi_bid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_wait_q <= '0;
    end else if (m_axi_bvalid || b_owed.size() == 0) begin
      b_wait_q <= '0;
    end else if (b_wait_q != '1) begin
      b_wait_q <= b_wait_q + 1'b1;
    end
  end

  // burst shapes
  c_burst_length01 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && m_axi_awlen == 8'd0);
  c_burst_length02 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && m_axi_awlen == 8'd1);
  c_burst_length03 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && m_axi_awlen == 8'd2);
  c_burst_length04 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && m_axi_awlen == 8'd3);
  c_burst_length05 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && m_axi_awlen == 8'd4);
  c_burst_length06 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && m_axi_awlen == 8'd5);
  c_burst_length07 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && m_axi_awlen == 8'd6);
  c_burst_length08 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && m_axi_awlen == 8'd7);
  c_burst_length09 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && m_axi_awlen == 8'd8);
  c_burst_length10 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && m_axi_awlen == 8'd9);
  c_burst_length11 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && m_axi_awlen == 8'd10);
  c_burst_length12 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && m_axi_awlen == 8'd11);
  c_burst_length13 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && m_axi_awlen == 8'd12);
  c_burst_length14 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && m_axi_awlen == 8'd13);
  c_burst_length15 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && m_axi_awlen == 8'd14);
  c_burst_length16 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && m_axi_awlen == 8'd15);
  c_partial_strobe :
  cover property (@(posedge clk) disable iff (!rst_n) w_fire && m_axi_wlast && m_axi_wstrb != '1);
  c_cut_256 :
  cover property (@(posedge clk) disable iff (!rst_n)
    aw_fire && 9'(m_axi_awaddr[7:0]) + 9'({m_axi_awlen[3:0], 4'd0}) + 9'd16 == 9'd256 &&
      m_axi_awaddr[7:0] != '0);

  // frames and carriers
  c_slot_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) slot_wrap);
  c_dropped_frame :
  cover property (@(posedge clk) disable iff (!rst_n) frame_drop);
  c_record_held :
  cover property (@(posedge clk) disable iff (!rst_n) record_held);
  c_halt :
  cover property (@(posedge clk) disable iff (!rst_n) (halted & ~$past(halted)) != '0);
  c_restart :
  cover property (@(posedge clk) disable iff (!rst_n) (restart & halted) != '0);

  // memory slave behaviour seen at the port
  c_w_stall :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready);
  c_b_stall :
  cover property (@(posedge clk) disable iff (!rst_n) b_wait_q == '1);
  c_b_reorder :
  cover property (@(posedge clk) disable iff (!rst_n) b_out_of_order);
  c_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid && m_axi_bresp == 2'b10);
  c_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid && m_axi_bresp == 2'b11);

endmodule

bind nzc_dma nzc_dma_sva #(
    .NZC_NUM_CARRIERS(NZC_NUM_CARRIERS)
) u_dma_sva (
    .clk(clk),
    .rst_n(rst_n),
    .engine_dma_valid(engine_dma_valid),
    .fifo_push_ready(u_order.fifo_push_ready),
    .entry_valid(order_alloc_valid),
    .entry_ready(alloc_order_ready),
    .entry_halted(track_alloc_halted & NZC_NUM_CARRIERS'(1 << u_alloc.carrier)),
    .m_axi_awid(m_axi_awid),
    .m_axi_awaddr(m_axi_awaddr),
    .m_axi_awlen(m_axi_awlen),
    .m_axi_awsize(m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awlock(m_axi_awlock),
    .m_axi_awcache(m_axi_awcache),
    .m_axi_awprot(m_axi_awprot),
    .m_axi_awqos(m_axi_awqos),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata(m_axi_wdata),
    .m_axi_wstrb(m_axi_wstrb),
    .m_axi_wlast(m_axi_wlast),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .m_axi_bready(m_axi_bready),
    .m_axi_bid(m_axi_bid),
    .m_axi_bresp(m_axi_bresp),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_rready(m_axi_rready),
    .frame_drop(u_alloc.fire && u_alloc.drop),
    .slot_wrap(u_alloc.slot_taken && u_alloc.alloc_step == '0),
    .record_held     (u_alloc.fire && u_alloc.order_alloc_entry.kind == nzc_pkg::NZC_OUT_REC_HI &&
                      u_alloc.state.wait_state != nzc_dma_pkg::NZC_DMA_FRAME_NONE),
    .halted(track_alloc_halted),
    .restart(regs_dma_restart)
);

bind nzc_dma nzc_dma_ring_sva #(
    .NZC_NUM_CARRIERS(NZC_NUM_CARRIERS)
) u_ring_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .ring         (regs_dma_ring),
    .rd_idx       (regs_dma_rd_idx),
    .alloc_idx    (u_alloc.alloc_idx),
    .wr_idx       (track_alloc_wr_idx),
    .records      (u_track.records_q),
    .commit       (u_track.commit_vec),
    .slot_taken   (u_alloc.slot_taken),
    .slot_carrier (u_alloc.carrier),
    .apply_valid  (alloc_track_apply_valid),
    .apply_carrier(alloc_track_apply_carrier),
    .rec_valid    (alloc_axi_desc_valid && alloc_axi_desc.record),
    .rec_carrier  (alloc_axi_desc.carrier),
    .rec_slot     (alloc_axi_desc.slot)
);

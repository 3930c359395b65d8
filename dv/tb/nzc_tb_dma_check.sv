module nzc_tb_dma_check
  import nzc_pkg::*;
  import nzc_tb_pkg::*;
  import nzc_model_pkg::*;
#(
    parameter int unsigned NUM = NZC_MAX_CARRIERS
) (
    input logic clk,
    input logic rst_n,

    input logic         [NZC_NUM_ENGINES-1:0] engine_dma_valid,
    input nzc_eng_out_t [NZC_NUM_ENGINES-1:0] engine_dma_out,

    input nzc_ring_cfg_t [NUM-1:0]                     regs_dma_ring,
    input logic          [NUM-1:0][NZC_RING_IDX_W-1:0] regs_dma_rd_idx,
    input logic          [NUM-1:0]                     regs_dma_start,
    input logic          [NUM-1:0]                     regs_dma_restart,
    input nzc_dma_stat_t [NUM-1:0]                     dma_regs_stat,
    input logic          [NUM-1:0]                     dma_regs_error,
    input logic          [NUM-1:0]                     dma_regs_frame,

    input logic [  NZC_AXI_ID_W-1:0] m_axi_awid,
    input logic [NZC_AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [               7:0] m_axi_awlen,
    input logic                      m_axi_awvalid,
    input logic                      m_axi_awready,
    input logic [NZC_AXI_DATA_W-1:0] m_axi_wdata,
    input logic [NZC_AXI_STRB_W-1:0] m_axi_wstrb,
    input logic                      m_axi_wvalid,
    input logic                      m_axi_wready,
    input logic [  NZC_AXI_ID_W-1:0] m_axi_bid,
    input logic [               1:0] m_axi_bresp,
    input logic                      m_axi_bvalid,
    input logic                      m_axi_bready
);

  // bursts on the bus, per id in issue order
  typedef struct {
    int unsigned carrier;
    longint unsigned addr;
    int unsigned beats;
    int unsigned seen;
  } open_burst_t;

  open_burst_t aw_order[$];
  bit halted_seen[NUM];
  bit kinds[NUM][$];
  longint unsigned record_okays[NUM];
  longint unsigned commits[NUM];
  longint unsigned compared[NUM];
  longint unsigned entries;
  bit enabled = 1'b1;

  initial begin
    if ($test$plusargs("no_dma_check")) enabled = 1'b0;
  end

  function automatic void compare_beat(open_burst_t burst, logic [127:0] data, logic [15:0] strb);
    longint addr;
    int beats;
    int is_record;
    bit [127:0] exp_data;
    int exp_strb;
    string where;
    if (halted_seen[burst.carrier]) return;
    where =
        $sformatf("dma: carrier %0d burst at %h beat %0d", burst.carrier, burst.addr, burst.seen);
    if (burst.seen == 0) begin
      if (nzc_model_dma_next(int'(burst.carrier), addr, beats, is_record) == 0) begin
        nzc_tb_report::error($sformatf("%s not expected by the model", where));
        return;
      end
      kinds[burst.carrier].push_back(is_record != 0);
      if (longint'(burst.addr) != addr || int'(burst.beats) != beats)
        nzc_tb_report::error($sformatf(
                             "%s len %0d, model %h len %0d", where, burst.beats, addr, beats));
      compared[burst.carrier]++;
      nzc_tb_report::count("dma");
    end
    nzc_model_dma_beat(int'(burst.carrier), int'(burst.seen), exp_data, exp_strb);
    if (strb != exp_strb[15:0])
      nzc_tb_report::error($sformatf("%s wstrb %h, model %h", where, strb, exp_strb[15:0]));
    for (int b = 0; b < 16; b++) begin
      if (strb[b] && data[8*b+:8] != exp_data[8*b+:8]) begin
        nzc_tb_report::error(
            $sformatf("%s byte %0d is %h, model %h", where, b, data[8*b+:8], exp_data[8*b+:8]));
        break;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      aw_order.delete();
      foreach (kinds[c]) kinds[c].delete();
      foreach (halted_seen[c]) halted_seen[c] = 1'b0;
      foreach (record_okays[c]) record_okays[c] = 0;
      foreach (commits[c]) commits[c] = 0;
    end else if (enabled) begin
      // software side first, then engine entries of this cycle
      for (int c = 0; c < int'(NUM); c++) begin
        nzc_model_dma_ring(c, longint'(regs_dma_ring[c].base), int'(regs_dma_ring[c].slots),
                           int'(regs_dma_ring[c].stride));
        nzc_model_dma_event(c, 0, 0, int'(regs_dma_rd_idx[c]));
        if (regs_dma_start[c]) begin
          nzc_model_dma_command(c, 1);
          halted_seen[c] = 1'b0;
        end
        if (regs_dma_restart[c]) nzc_model_dma_command(c, 5);
        if (dma_regs_error[c]) begin
          nzc_model_dma_event(c, 1, 0, -1);
          halted_seen[c] = 1'b1;
        end
        if (dma_regs_frame[c]) nzc_model_dma_event(c, 0, 1, -1);
      end
      for (int e = 0; e < int'(NZC_NUM_ENGINES); e++) begin
        if (engine_dma_valid[e]) begin
          if (nzc_tb_probe::engine_exempt[engine_dma_out[e].carrier]) begin
            // the model cannot say which samples a full buffer drops, so its mismatches are kept apart
            longint prior;
            prior = nzc_model_engine_mismatches();
            void'(nzc_model_engine_entry(
                e,
                int'(engine_dma_out[e].kind),
                int'(engine_dma_out[e].carrier),
                int'(engine_dma_out[e].seq),
                engine_dma_out[e].data
            ));
            nzc_tb_probe::exempt_mismatches += 64'(nzc_model_engine_mismatches() - prior);
          end else if (nzc_model_engine_entry(
                           e,
                           int'(engine_dma_out[e].kind),
                           int'(engine_dma_out[e].carrier),
                           int'(engine_dma_out[e].seq),
                           engine_dma_out[e].data
                       ) != 0)
            nzc_tb_report::error(nzc_model_engine_last());
          else nzc_tb_report::count("engine");
          void'(nzc_model_dma_push(
              e,
              int'(engine_dma_out[e].kind),
              int'(engine_dma_out[e].carrier),
              int'(engine_dma_out[e].seq),
              engine_dma_out[e].data
          ));
          entries++;
        end
      end

      // bus side
      if (m_axi_awvalid && m_axi_awready) begin
        open_burst_t burst;
        burst.carrier = m_axi_awid;
        burst.addr = m_axi_awaddr;
        burst.beats = m_axi_awlen + 1;
        burst.seen = 0;
        aw_order.push_back(burst);
      end
      if (m_axi_wvalid && m_axi_wready && aw_order.size() != 0) begin
        compare_beat(aw_order[0], m_axi_wdata, m_axi_wstrb);
        aw_order[0].seen++;
        if (aw_order[0].seen == aw_order[0].beats) void'(aw_order.pop_front());
      end

      // an okay record response commits the slot
      if (m_axi_bvalid && m_axi_bready && m_axi_bid < NUM && kinds[m_axi_bid].size() != 0) begin
        if (kinds[m_axi_bid].pop_front() && m_axi_bresp == NZC_TB_OKAY && !halted_seen[m_axi_bid])
          record_okays[m_axi_bid]++;
      end

      // write index after commits
      for (int c = 0; c < int'(NUM); c++) begin
        if (dma_regs_frame[c]) begin
          commits[c]++;
          if (!halted_seen[c] && commits[c] > record_okays[c])
            nzc_tb_report::error(
                $sformatf("dma: carrier %0d committed a slot before its record's response", c));
        end
        if (!halted_seen[c] && dma_regs_frame[c] && int'(dma_regs_stat[c].wr_idx) != nzc_model_dma_wr(
                c
            ))
          nzc_tb_report::error($sformatf(
                               "dma: carrier %0d wr_idx %0d, model %0d",
                               c,
                               dma_regs_stat[c].wr_idx,
                               nzc_model_dma_wr(
                                   c
                               )
                               ));
      end
    end
  end

  // end-of-run checks once the testbench announces the end
  bit ended = 1'b0;
  always @(posedge clk) begin
    if (nzc_tb_report::ending && !ended && enabled) begin
      longint unsigned total;
      total = 0;
      ended = 1'b1;
      foreach (compared[c]) total += compared[c];
      foreach (commits[c]) begin
        if (!halted_seen[c] && commits[c] != record_okays[c])
          nzc_tb_report::error($sformatf(
                               "dma: carrier %0d %0d commits for %0d okay record responses",
                               c,
                               commits[c],
                               record_okays[c]
                               ));
      end
      for (int c = 0; c < int'(NUM); c++) begin
        longint addr;
        int beats;
        int is_record;
        int left;
        left = 0;
        while (nzc_model_dma_next(c, addr, beats, is_record) != 0) left++;
        if (left != 0 && !halted_seen[c])
          nzc_tb_report::error(
              $sformatf(
              "dma: carrier %0d has %0d bursts the model expects and the bus never had", c, left));
      end
      nzc_tb_report::note($sformatf("dma check: %0d entries, %0d bursts compared", entries, total));
    end
  end

endmodule

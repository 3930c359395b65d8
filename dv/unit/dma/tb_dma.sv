// the model, the slave and the software run in clocked processes with blocking
// assignments, and not every dut output or class field is read
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off DECLFILENAME */
module tb_dma;
  import nzc_pkg::*;

  localparam int C = 16;
  localparam int E = NZC_NUM_ENGINES;
  localparam int IDX_W = NZC_RING_IDX_W;

  typedef enum int {
    FRAME_NONE,
    FRAME_SLOT,
    FRAME_DROP
  } frame_e;

  // expected burst, from the model
  class burst_c;
    int carrier;
    longint unsigned addr;
    int beats;
    bit record;
    logic [NZC_AXI_DATA_W-1:0] data[$];
    logic [NZC_AXI_STRB_W-1:0] strb[$];
    logic [3:0] awcache;
    logic [2:0] awprot;
    bit error;
  endclass

  // frame in a slot, checked against memory at commit
  class frame_c;
    int slot;
    longint unsigned addr;
    byte unsigned payload[$];
    byte unsigned record[32];
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = !clk;

  // asynchronous reset before the first edge
  initial #2 rst_n = 1'b0;

  // dut ports
  logic [E-1:0] engine_dma_valid;
  nzc_eng_out_t [E-1:0] engine_dma_out;
  logic [E-1:0] dma_sched_room;
  nzc_ring_cfg_t [C-1:0] regs_dma_ring;
  logic [C-1:0][IDX_W-1:0] regs_dma_rd_idx;
  logic [C-1:0] regs_dma_start;
  logic [C-1:0] regs_dma_restart;
  nzc_axi_cfg_t regs_dma_axi_cfg;
  logic regs_dma_clear;
  nzc_dma_stat_t [C-1:0] dma_regs_stat;
  logic [C-1:0] dma_regs_error;
  logic [C-1:0] dma_regs_frame;

  logic [NZC_AXI_ID_W-1:0] awid;
  logic [NZC_AXI_ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [3:0] awqos;
  logic awvalid;
  logic awready;
  logic [NZC_AXI_DATA_W-1:0] wdata;
  logic [NZC_AXI_STRB_W-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [NZC_AXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [NZC_AXI_ID_W-1:0] arid;
  logic [NZC_AXI_ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic [3:0] arqos;
  logic arvalid;
  logic rready;

  nzc_dma #(
      .NZC_NUM_CARRIERS(C)
  ) u_dma (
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
      .m_axi_awid      (awid),
      .m_axi_awaddr    (awaddr),
      .m_axi_awlen     (awlen),
      .m_axi_awsize    (awsize),
      .m_axi_awburst   (awburst),
      .m_axi_awlock    (awlock),
      .m_axi_awcache   (awcache),
      .m_axi_awprot    (awprot),
      .m_axi_awqos     (awqos),
      .m_axi_awvalid   (awvalid),
      .m_axi_awready   (awready),
      .m_axi_wdata     (wdata),
      .m_axi_wstrb     (wstrb),
      .m_axi_wlast     (wlast),
      .m_axi_wvalid    (wvalid),
      .m_axi_wready    (wready),
      .m_axi_bid       (bid),
      .m_axi_bresp     (bresp),
      .m_axi_bvalid    (bvalid),
      .m_axi_bready    (bready),
      .m_axi_arid      (arid),
      .m_axi_araddr    (araddr),
      .m_axi_arlen     (arlen),
      .m_axi_arsize    (arsize),
      .m_axi_arburst   (arburst),
      .m_axi_arlock    (arlock),
      .m_axi_arcache   (arcache),
      .m_axi_arprot    (arprot),
      .m_axi_arqos     (arqos),
      .m_axi_arvalid   (arvalid),
      .m_axi_arready   (1'b0),
      .m_axi_rid       ('0),
      .m_axi_rdata     ('0),
      .m_axi_rresp     ('0),
      .m_axi_rlast     (1'b0),
      .m_axi_rvalid    (1'b0),
      .m_axi_rready    (rready)
  );

  // per-process drivers, one variable each
  logic drv_valid[E];
  nzc_eng_out_t drv_out[E];
  logic [IDX_W-1:0] drv_rd_idx[C];
  logic drv_start[C];
  logic drv_restart[C];

  for (genvar e = 0; e < E; e++) begin : g_engine_drv
    assign engine_dma_valid[e] = drv_valid[e];
    assign engine_dma_out[e]   = drv_out[e];
  end

  for (genvar c = 0; c < C; c++) begin : g_carrier_drv
    assign regs_dma_rd_idx[c]  = drv_rd_idx[c];
    assign regs_dma_start[c]   = drv_start[c];
    assign regs_dma_restart[c] = drv_restart[c];
  end

  // scenario
  string run_name;
  string scenario;
  int errors = 0;
  int carriers = 4;
  int frames[C];
  int frame_min = 4;
  int frame_max = 40;
  int llr_per_entry[C];
  int job_max = 40;
  int engine_rate = 100;
  int rec_delay_max = 4;
  int slots[C];
  int stride[C];
  int aw_ready_pct = 100;
  int w_ready_pct = 100;
  int aw_stall_period = 0;
  int aw_stall_len = 0;
  int w_stall_period = 0;
  int w_stall_len = 0;
  int b_lat_min = 1;
  int b_lat_max = 8;
  int consumer_min = 1;
  int consumer_max = 20;
  int fast_carrier = -1;
  int err_carrier = -1;
  int err_nth = 0;
  bit err_record = 0;
  string barrier_action[C];
  int barrier_job[C];
  bit random_clear = 0;
  bit random_axi_cfg = 0;
  int reset_at = 0;
  bit reset_done = 0;
  int generation = 0;
  int watchdog = 400000;

  task automatic fail(string msg);
    errors++;
    if (errors <= 20) begin
      $display("ERROR %0t %s", $time, msg);
    end
  endtask

  // stimulus
  nzc_eng_out_t stream[C][$];
  nzc_eng_out_t expected_entries[C][$];
  int jobs_total[C];
  int jobs_done[C];
  bit owned[C];
  int last_engine[C];
  bit barrier_done[C];
  bit consumer_paused[C];
  int alternations = 0;
  int room_low = 0;

  function automatic logic [NZC_LLR_W-1:0] random_llr();
    return NZC_LLR_W'($urandom);
  endfunction

  function automatic nzc_eng_out_t make_llr(int c, bit frame_start, int count);
    nzc_eng_out_t entry;
    nzc_out_llr_t llr;
    llr = '0;
    llr.frame_start = frame_start;
    llr.count = 2'(count);
    for (int i = 0; i < NZC_LLR_MAX; i++) begin
      llr.llr[i] = i < count ? random_llr() : '0;
    end
    entry = '0;
    entry.kind = NZC_OUT_LLR;
    entry.carrier = NZC_CARRIER_W'(c);
    entry.data = llr;
    return entry;
  endfunction

  // carrier entry stream: frames, delayed records, jobs
  task automatic build_stream(int c);
    nzc_eng_out_t flat[$];
    nzc_eng_out_t held_lo;
    nzc_eng_out_t held_hi;
    nzc_eng_out_t entry;
    bit held;
    int delay;
    int seq;
    int job_len;
    int llrs;
    int pos;
    int clean_pos;
    held = 0;
    delay = 0;
    clean_pos = -1;
    for (int f = 0; f < frames[c]; f++) begin
      int entries = frame_min + int'($urandom_range(0, frame_max - frame_min));
      llrs = 0;
      for (int i = 0; i < entries; i++) begin
        int count = llr_per_entry[c] > 0 ? llr_per_entry[c] : int'($urandom_range(1, 3));
        flat.push_back(make_llr(c, i == 0, count));
        llrs += count;
        if (held && (delay == 0 || i == entries - 1)) begin
          flat.push_back(held_lo);
          flat.push_back(held_hi);
          held = 0;
        end else if (held) begin
          delay--;
        end
      end
      begin
        nzc_out_rec_lo_t lo;
        nzc_out_rec_hi_t hi;
        lo.timestamp = {$urandom, $urandom};
        lo.frame_seq = 32'(f);
        lo.flags = 16'($urandom);
        hi = '0;
        hi.llr_count = 32'(llrs);
        hi.snr = 16'($urandom);
        hi.noise_var = 16'($urandom);
        hi.modulation = 8'($urandom_range(0, 3));
        held_lo = '0;
        held_lo.kind = NZC_OUT_REC_LO;
        held_lo.carrier = NZC_CARRIER_W'(c);
        held_lo.data = NZC_OUT_DATA_W'(lo);
        held_hi = '0;
        held_hi.kind = NZC_OUT_REC_HI;
        held_hi.carrier = NZC_CARRIER_W'(c);
        held_hi.data = NZC_OUT_DATA_W'(hi);
      end
      delay = int'($urandom_range(0, rec_delay_max));
      if (delay == 0 || f == frames[c] - 1 || f == frames[c] / 2 - 1) begin
        flat.push_back(held_lo);
        flat.push_back(held_hi);
        if (f == frames[c] / 2 - 1) clean_pos = flat.size();
      end else begin
        held = 1;
        delay--;
      end
    end

    // cut into jobs, never between record halves
    // a barrier job ends where no frame is open
    seq = 0;
    pos = 0;
    while (flat.size() != 0) begin
      job_len = int'($urandom_range(0, job_max));
      for (int i = 0; i < job_len && flat.size() != 0; i++) begin
        entry = flat.pop_front();
        entry.seq = 8'(seq);
        stream[c].push_back(entry);
        pos++;
        if (entry.kind == NZC_OUT_REC_LO) begin
          entry = flat.pop_front();
          entry.seq = 8'(seq);
          stream[c].push_back(entry);
          pos++;
          i++;
        end
        if (pos == clean_pos) begin
          barrier_job[c] = seq + 1;
          break;
        end
      end
      entry = '0;
      entry.kind = NZC_OUT_JOB_END;
      entry.carrier = NZC_CARRIER_W'(c);
      entry.seq = 8'(seq);
      stream[c].push_back(entry);
      seq++;
    end
    jobs_total[c] = seq;
    foreach (stream[c][i]) expected_entries[c].push_back(stream[c][i]);
  endtask

  function automatic bit eligible(int c);
    if (owned[c] || jobs_done[c] >= jobs_total[c]) return 0;
    if (barrier_action[c] != "" && !barrier_done[c] && jobs_done[c] == barrier_job[c]) return 0;
    return 1;
  endfunction

  // engine: takes a job when its fifo has room, sends it without stalls
  task automatic engine_run(int e);
    int gen;
    bit aborted;
    int c;
    int candidates[$];
    nzc_eng_out_t entry;
    forever begin
      @(posedge clk);
      if (!rst_n || !dma_sched_room[e]) continue;
      candidates.delete();
      for (int i = 0; i < carriers; i++) if (eligible(i)) candidates.push_back(i);
      if (candidates.size() == 0) continue;
      c = candidates[$urandom_range(0, candidates.size()-1)];
      if (fast_carrier >= 0 && eligible(fast_carrier) && last_engine[fast_carrier] != e) begin
        c = fast_carrier;
      end
      if (last_engine[c] >= 0 && last_engine[c] != e) alternations += c == fast_carrier ? 1 : 0;
      owned[c] = 1;
      last_engine[c] = e;
      gen = generation;
      repeat (int'($urandom_range(0, 3))) @(posedge clk);
      aborted = 0;
      do begin
        if (gen != generation || !rst_n) begin
          aborted = 1;
          break;
        end
        entry = stream[c].pop_front();
        while (entry.kind != NZC_OUT_REC_HI && int'($urandom_range(
            1, 100
        )) > engine_rate) begin
          drv_valid[e] <= 1'b0;
          @(posedge clk);
        end
        drv_valid[e] <= 1'b1;
        drv_out[e]   <= entry;
        @(posedge clk);
      end while (entry.kind != NZC_OUT_JOB_END);
      drv_valid[e] <= 1'b0;
      if (!aborted) begin
        jobs_done[c]++;
        owned[c] = 0;
      end
    end
  endtask

  // software
  int rd[C];

  task automatic consumer_run(int c);
    forever begin
      @(posedge clk);
      if (!rst_n || consumer_paused[c]) continue;
      if (int'(dma_regs_stat[c].wr_idx) != rd[c]) begin
        repeat (int'($urandom_range(consumer_min, consumer_max))) @(posedge clk);
        if (!consumer_paused[c] && int'(dma_regs_stat[c].wr_idx) != rd[c]) begin
          rd[c] = rd[c] + 1 == slots[c] ? 0 : rd[c] + 1;
          drv_rd_idx[c] <= IDX_W'(rd[c]);
        end
      end
    end
  endtask

  // model state, declared here for the quiescence test
  int m_outstanding[C];

  task automatic barrier_run(int c);
    int applies;
    if (barrier_action[c] == "") return;
    while (jobs_done[c] != barrier_job[c] || owned[c]) @(posedge clk);
    do begin
      repeat (200) @(posedge clk);
    end while (m_outstanding[c] != 0 || expected_entries[c].size() != stream[c].size() ||
               (barrier_action[c] == "start" && (m_alloc[c] != m_wr[c] || rd[c] != m_wr[c])));
    consumer_paused[c] = 1;
    @(posedge clk);
    if (barrier_action[c] == "start") begin
      rd[c] = 0;
      drv_rd_idx[c] <= '0;
      drv_start[c]  <= 1'b1;
    end else begin
      drv_restart[c] <= 1'b1;
    end
    @(posedge clk);
    drv_start[c]   <= 1'b0;
    drv_restart[c] <= 1'b0;
    barrier_done[c] = 1;
    if (barrier_action[c] == "start" || m_restart_pend[c]) begin
      applies = m_applies[c];
      while (m_applies[c] == applies) @(posedge clk);
    end
    consumer_paused[c] = 0;
  endtask

  // memory slave
  byte unsigned mem[longint unsigned];
  burst_c m_bursts[C][$];
  burst_c w_queue[$];
  burst_c b_issued[C][$];
  longint b_due[C][$];
  int burst_count[C];
  int w_beat = 0;
  longint cycle = 0;
  int aw_count = 0;
  int err_seen = 0;

  function automatic bit stalled(int period, int len);
    if (period == 0) return 0;
    return (cycle % longint'(period)) < longint'(len);
  endfunction

  // reference model
  frame_e m_cur[C];
  frame_e m_wait[C];
  int m_cur_slot[C];
  int m_wait_slot[C];
  int m_alloc[C];
  int m_wr[C];
  bit m_halted[C];
  bit m_start_pend[C];
  bit m_restart_pend[C];
  longint unsigned m_rec_dropped[C];
  longint unsigned m_stat_dropped[C];
  int m_off[C];
  int m_piece[C];
  byte unsigned m_bytes[C][int];
  nzc_out_rec_lo_t m_lo;
  frame_c m_commit[C][$];
  frame_c m_cur_frame[C];
  frame_c m_wait_frame[C];
  bit m_frame_next[C];
  bit m_error_next[C];
  int m_commits[C];
  int m_drops[C];
  int m_applies[C];
  int m_clipped = 0;
  nzc_axi_cfg_t m_axi_cfg;

  function automatic longint unsigned slot_addr(int c, int slot);
    return longint'(regs_dma_ring[c].base) + longint'(slot) * longint'(stride[c]) * 256;
  endfunction

  function automatic frame_e effective(frame_e state, bit halted);
    return halted && state == FRAME_SLOT ? FRAME_DROP : state;
  endfunction

  function automatic void issue(burst_c b);
    b.awcache = m_axi_cfg.awcache;
    b.awprot  = m_axi_cfg.awprot;
    m_bursts[b.carrier].push_back(b);
    m_outstanding[b.carrier]++;
  endfunction

  // payload bytes [m_piece, m_off) as one burst
  function automatic void issue_piece(int c);
    burst_c b;
    int first;
    int last;
    if (m_off[c] <= m_piece[c]) return;
    b = new();
    b.carrier = c;
    first = m_piece[c] / 16;
    last = (m_off[c] - 1) / 16;
    b.addr = slot_addr(c, m_cur_slot[c]) + longint'(first * 16);
    b.beats = last - first + 1;
    b.record = 0;
    for (int beat = first; beat <= last; beat++) begin
      logic [NZC_AXI_DATA_W-1:0] data = '0;
      logic [NZC_AXI_STRB_W-1:0] strb = '0;
      for (int i = 0; i < 16; i++) begin
        int o = beat * 16 + i;
        if (o >= m_piece[c] && o < m_off[c]) begin
          data[i*8+:8] = m_bytes[c][o];
          strb[i] = 1'b1;
        end
      end
      b.data.push_back(data);
      b.strb.push_back(strb);
    end
    issue(b);
    m_piece[c] = m_off[c];
  endfunction

  function automatic void place(int c, nzc_out_llr_t llr);
    int limit = stride[c] * 256;
    for (int i = 0; i < int'(llr.count); i++) begin
      if (m_off[c] < limit) begin
        byte unsigned value = {{2{llr.llr[i][5]}}, llr.llr[i]};
        m_bytes[c][m_off[c]] = value;
        m_cur_frame[c].payload.push_back(value);
        m_off[c]++;
        if (m_off[c] % 256 == 0) issue_piece(c);
      end else begin
        m_clipped++;
      end
    end
  endfunction

  function automatic void consume(nzc_eng_out_t entry);
    int c = int'(entry.carrier);
    nzc_out_llr_t llr = nzc_out_llr_t'(entry.data);
    nzc_out_rec_hi_t hi = nzc_out_rec_hi_t'(entry.data);
    bit halted = m_halted[c];
    case (entry.kind)
      NZC_OUT_LLR: begin
        if (llr.frame_start) begin
          bit apply = (m_start_pend[c] || m_restart_pend[c]) && m_outstanding[c] == 0;
          int base;
          int next;
          if (m_wait[c] != FRAME_NONE) $fatal(1, "stimulus: frame start with a record missing");
          if (apply) begin
            m_wait[c] = m_cur[c] == FRAME_NONE ? FRAME_NONE : FRAME_DROP;
            if (m_start_pend[c]) begin
              base = 0;
              m_wr[c] = 0;
              m_rec_dropped[c] = 0;
            end else begin
              base = m_wr[c];
            end
            m_commit[c].delete();
            m_halted[c] = 0;
            m_start_pend[c] = 0;
            m_restart_pend[c] = 0;
            m_applies[c]++;
          end else begin
            if (effective(m_cur[c], halted) == FRAME_SLOT) issue_piece(c);
            m_wait[c] = effective(m_cur[c], halted);
            m_wait_slot[c] = m_cur_slot[c];
            m_wait_frame[c] = m_cur_frame[c];
            base = m_alloc[c];
          end
          next = base + 1 == slots[c] ? 0 : base + 1;
          if ((halted && !apply) || next == rd_seen[c]) begin
            m_cur[c]   = FRAME_DROP;
            m_alloc[c] = base;
            if (m_rec_dropped[c] != 64'hffff_ffff) m_rec_dropped[c]++;
            if (m_stat_dropped[c] != 64'hffff_ffff) m_stat_dropped[c]++;
            m_drops[c]++;
          end else begin
            m_cur[c] = FRAME_SLOT;
            m_cur_slot[c] = base;
            m_alloc[c] = next;
            m_off[c] = 32;
            m_piece[c] = 32;
            m_bytes[c].delete();
            m_cur_frame[c] = new();
            m_cur_frame[c].slot = base;
            m_cur_frame[c].addr = slot_addr(c, base);
            place(c, llr);
          end
        end else if (effective(m_cur[c], halted) == FRAME_SLOT) begin
          place(c, llr);
        end
      end
      NZC_OUT_REC_LO: begin
        m_lo = nzc_out_rec_lo_t'(entry.data);
        if (m_wait[c] == FRAME_NONE && effective(m_cur[c], halted) == FRAME_SLOT) issue_piece(c);
      end
      NZC_OUT_REC_HI: begin
        frame_e target;
        frame_c frame;
        int slot;
        if (m_wait[c] != FRAME_NONE) begin
          target = effective(m_wait[c], halted);
          frame = m_wait_frame[c];
          slot = m_wait_slot[c];
          m_wait[c] = FRAME_NONE;
        end else begin
          target = effective(m_cur[c], halted);
          frame = m_cur_frame[c];
          slot = m_cur_slot[c];
          m_cur[c] = FRAME_NONE;
        end
        if (target == FRAME_SLOT) begin
          burst_c b = new();
          byte unsigned rec[32];
          logic [NZC_AXI_DATA_W-1:0] beat;
          for (int i = 0; i < 32; i++) rec[i] = 0;
          for (int i = 0; i < 4; i++) rec[i] = m_lo.frame_seq[i*8+:8];
          rec[4] = 8'(c);
          rec[5] = hi.modulation;
          for (int i = 0; i < 2; i++) rec[6+i] = m_lo.flags[i*8+:8];
          for (int i = 0; i < 4; i++) rec[8+i] = hi.llr_count[i*8+:8];
          for (int i = 0; i < 4; i++) rec[12+i] = m_rec_dropped[c][i*8+:8];
          for (int i = 0; i < 8; i++) rec[16+i] = m_lo.timestamp[i*8+:8];
          for (int i = 0; i < 2; i++) rec[24+i] = hi.snr[i*8+:8];
          for (int i = 0; i < 2; i++) rec[26+i] = hi.noise_var[i*8+:8];
          m_rec_dropped[c] = 0;
          b.carrier = c;
          b.addr = slot_addr(c, slot);
          b.beats = 2;
          b.record = 1;
          for (int k = 0; k < 2; k++) begin
            for (int i = 0; i < 16; i++) beat[i*8+:8] = rec[k*16+i];
            b.data.push_back(beat);
            b.strb.push_back('1);
          end
          frame.record = rec;
          m_commit[c].push_back(frame);
          issue(b);
        end
      end
      default: begin
      end
    endcase
  endfunction

  int rd_seen[C];

  // per-cycle monitor: pre-edge values describe the cycle that ends here
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;

      // registered outputs against the model
      for (int c = 0; c < C; c++) begin
        if (dma_regs_frame[c] !== m_frame_next[c])
          fail($sformatf(
               "carrier %0d frame pulse %b, model %b", c, dma_regs_frame[c], m_frame_next[c]));
        if (dma_regs_error[c] !== m_error_next[c])
          fail($sformatf(
               "carrier %0d error pulse %b, model %b", c, dma_regs_error[c], m_error_next[c]));
        if (int'(dma_regs_stat[c].wr_idx) != m_wr[c])
          fail($sformatf("carrier %0d wr_idx %0d, model %0d", c, dma_regs_stat[c].wr_idx, m_wr[c]));
        if (dma_regs_stat[c].halted !== m_halted[c])
          fail($sformatf("carrier %0d halted %b, model %b", c, dma_regs_stat[c].halted, m_halted[c]
               ));
        if (longint'(dma_regs_stat[c].dropped_frames) != m_stat_dropped[c])
          fail($sformatf(
               "carrier %0d dropped %0d, model %0d",
               c,
               dma_regs_stat[c].dropped_frames,
               m_stat_dropped[c]
               ));
        m_frame_next[c] = 0;
        m_error_next[c] = 0;
        rd_seen[c] = int'(regs_dma_rd_idx[c]);
      end
      m_axi_cfg = regs_dma_axi_cfg;
      if (dma_sched_room != '1) room_low++;

      // entries as taken by the allocator, per carrier in generation order
      if (u_dma.order_alloc_valid && u_dma.alloc_order_ready) begin
        automatic nzc_eng_out_t entry = u_dma.order_alloc_entry;
        automatic int c = int'(entry.carrier);
        if (expected_entries[c].size() == 0) begin
          fail($sformatf("carrier %0d unexpected entry", c));
        end else if (entry !== expected_entries[c][0]) begin
          fail($sformatf(
               "carrier %0d entry out of order: %032x, expected %032x",
               c,
               entry,
               expected_entries[c][0]
               ));
          void'(expected_entries[c].pop_front());
        end else begin
          void'(expected_entries[c].pop_front());
        end
        consume(entry);
      end

      // write responses
      if (bvalid && bready) begin
        automatic int c = int'(bid);
        automatic burst_c b = b_issued[c].pop_front();
        m_outstanding[c]--;
        if (b.error) begin
          if (!m_halted[c]) m_error_next[c] = 1;
          m_halted[c] = 1;
          err_seen++;
        end else if (b.record && !m_halted[c]) begin
          automatic frame_c frame = m_commit[c].pop_front();
          m_wr[c] = m_wr[c] + 1 == slots[c] ? 0 : m_wr[c] + 1;
          m_frame_next[c] = 1;
          m_commits[c]++;
          for (int i = 0; i < 32; i++) begin
            if (mem[frame.addr+longint'(i)] != frame.record[i]) begin
              fail($sformatf(
                   "carrier %0d slot %0d record byte %0d is %02x, model %02x",
                   c,
                   frame.slot,
                   i,
                   mem[frame.addr+longint'(i)],
                   frame.record[i]
                   ));
              break;
            end
          end
          foreach (frame.payload[i]) begin
            if (mem[frame.addr+32+longint'(i)] != frame.payload[i]) begin
              fail($sformatf(
                   "carrier %0d slot %0d llr byte %0d is %02x, model %02x",
                   c,
                   frame.slot,
                   i,
                   mem[frame.addr+32+longint'(i)],
                   frame.payload[i]
                   ));
              break;
            end
          end
        end
      end

      // commands as seen this cycle
      for (int c = 0; c < C; c++) begin
        if (regs_dma_start[c]) m_start_pend[c] = 1;
        if (regs_dma_restart[c] && m_halted[c]) m_restart_pend[c] = 1;
        if (regs_dma_clear) m_stat_dropped[c] = 0;
      end

      // address channel
      if (awvalid && awready) begin
        automatic int c = int'(awid);
        aw_count++;
        if (c >= carriers || m_bursts[c].size() == 0) begin
          fail($sformatf("unexpected burst id %0d addr %010x", c, awaddr));
        end else begin
          automatic burst_c b = m_bursts[c].pop_front();
          if (longint'(awaddr) != b.addr || int'(awlen) + 1 != b.beats || awcache != b.awcache ||
              awprot != b.awprot) begin
            fail($sformatf(
                 "carrier %0d burst %010x len %0d cache %0d prot %0d, model %010x len %0d cache %0d prot %0d",
                 c,
                 awaddr,
                 awlen + 1,
                 awcache,
                 awprot,
                 b.addr,
                 b.beats,
                 b.awcache,
                 b.awprot
                 ));
          end
          burst_count[c]++;
          b.error = c == err_carrier && b.record == err_record && err_nth == 0;
          if (c == err_carrier && b.record == err_record) err_nth--;
          w_queue.push_back(b);
          b_issued[c].push_back(b);
        end
      end

      // data channel
      if (wvalid && wready) begin
        if (w_queue.size() == 0) begin
          fail("w beat without address");
        end else begin
          automatic burst_c b = w_queue[0];
          automatic longint unsigned addr = b.addr + longint'(w_beat * 16);
          if (wdata !== b.data[w_beat] || wstrb !== b.strb[w_beat] || wlast !== (w_beat == b.beats - 1)) begin
            fail($sformatf(
                 "carrier %0d beat %0d at %010x: data %032x strb %04x last %b, model %032x %04x",
                 b.carrier,
                 w_beat,
                 addr,
                 wdata,
                 wstrb,
                 wlast,
                 b.data[w_beat],
                 b.strb[w_beat]
                 ));
          end
          for (int i = 0; i < 16; i++) if (wstrb[i]) mem[addr+longint'(i)] = wdata[i*8+:8];
          if (wlast) begin
            void'(w_queue.pop_front());
            w_beat = 0;
            b_due[b.carrier].push_back(cycle + longint'($urandom_range(b_lat_min, b_lat_max)));
          end else begin
            w_beat++;
          end
        end
      end

      // slave handshakes for the next cycle
      awready <= !stalled(
          aw_stall_period, aw_stall_len
      ) && int'($urandom_range(
          1, 100
      )) <= aw_ready_pct;
      wready <= !stalled(
          w_stall_period, w_stall_len
      ) && int'($urandom_range(
          1, 100
      )) <= w_ready_pct;
      if (!(bvalid && !bready)) begin
        int ids[$];
        bvalid <= 1'b0;
        ids.delete();
        for (int c = 0; c < C; c++) begin
          if (b_due[c].size() != 0 && b_due[c][0] <= cycle) ids.push_back(c);
        end
        if (ids.size() != 0) begin
          automatic int c = ids[$urandom_range(0, ids.size()-1)];
          void'(b_due[c].pop_front());
          bvalid <= 1'b1;
          bid <= NZC_AXI_ID_W'(c);
          bresp <= b_issued[c][0].error ? ($urandom_range(0, 1) != 0 ? 2'b10 : 2'b11) : 2'b00;
        end
      end

      if (random_clear) regs_dma_clear <= $urandom_range(0, 999) == 0;
      if (random_axi_cfg && $urandom_range(0, 499) == 0)
        regs_dma_axi_cfg <= nzc_axi_cfg_t'($urandom);
    end
  end

  // reset in mid-traffic: dut, slave, model and streams start over
  task automatic clear_state();
    for (int c = 0; c < C; c++) begin
      stream[c].delete();
      expected_entries[c].delete();
      m_bursts[c].delete();
      b_issued[c].delete();
      b_due[c].delete();
      m_commit[c].delete();
      m_cur[c] = FRAME_NONE;
      m_wait[c] = FRAME_NONE;
      m_alloc[c] = 0;
      m_wr[c] = 0;
      m_halted[c] = 0;
      m_start_pend[c] = 0;
      m_restart_pend[c] = 0;
      m_rec_dropped[c] = 0;
      m_stat_dropped[c] = 0;
      m_outstanding[c] = 0;
      m_frame_next[c] = 0;
      m_error_next[c] = 0;
      owned[c] = 0;
      jobs_done[c] = 0;
      jobs_total[c] = 0;
      last_engine[c] = -1;
      rd[c] = 0;
      drv_rd_idx[c] <= '0;
    end
    w_queue.delete();
    w_beat = 0;
    bvalid <= 1'b0;
    for (int e = 0; e < E; e++) drv_valid[e] <= 1'b0;
  endtask

  initial begin
    @(posedge rst_n);
    if (reset_at != 0) begin
      while (cycle < longint'(reset_at)) @(posedge clk);
      generation++;
      rst_n <= 1'b0;
      @(posedge clk);
      clear_state();
      repeat (3) begin
        @(posedge clk);
        if (awvalid || wvalid || bready || rready || dma_sched_room != '0)
          fail("dma active in reset");
        for (int c = 0; c < C; c++) begin
          if (dma_regs_stat[c] != '0 || dma_regs_frame[c] || dma_regs_error[c])
            fail("status not cleared by reset");
        end
      end
      for (int c = 0; c < carriers; c++) build_stream(c);
      rst_n <= 1'b1;
      reset_done = 1;
    end
  end

  // one process per engine and per carrier
  for (genvar e = 0; e < E; e++) begin : g_engine_run
    initial begin
      @(posedge rst_n);
      engine_run(e);
    end
  end

  for (genvar c = 0; c < C; c++) begin : g_carrier_run
    initial begin
      @(posedge rst_n);
      if (c < carriers) begin
        fork
          consumer_run(c);
          barrier_run(c);
        join_none
      end
    end
  end

  // scenarios
  task automatic configure();
    for (int c = 0; c < C; c++) begin
      frames[c] = 0;
      llr_per_entry[c] = 2;
      slots[c] = 8;
      stride[c] = 4;
      barrier_action[c] = "";
      barrier_job[c] = 0;
    end
    case (scenario)
      "r2_full": begin
        carriers = 2;
        frames[0] = 80;
        frames[1] = 80;
        frame_min = 1;
        frame_max = 12;
        job_max = 30;
        slots[0] = 4;
        slots[1] = 4;
        stride[0] = 1;
        stride[1] = 1;
        llr_per_entry[1] = 3;
        b_lat_min = 100;
        b_lat_max = 400;
        consumer_min = 50;
        consumer_max = 400;
        engine_rate = 15;
      end
      "r1_order": begin
        carriers = 4;
        fast_carrier = 0;
        frames[0] = 24;
        for (int c = 1; c < 4; c++) frames[c] = 6;
        frame_min = 80;
        frame_max = 500;
        llr_per_entry[0] = 3;
        llr_per_entry[2] = 1;
        llr_per_entry[3] = 0;
        job_max = 60;
        for (int c = 0; c < 4; c++) stride[c] = 8;
        aw_stall_period = 5000;
        aw_stall_len = 2500;
        w_stall_period = 3700;
        w_stall_len = 1800;
        aw_ready_pct = 80;
        w_ready_pct = 80;
        consumer_max = 50;
        watchdog = 2000000;
      end
      "err_payload", "err_record": begin
        carriers = 3;
        for (int c = 0; c < 3; c++) frames[c] = 16;
        frame_min = 20;
        frame_max = 150;
        llr_per_entry[1] = 3;
        err_carrier = 1;
        err_record = scenario == "err_record";
        err_nth = scenario == "err_record" ? 2 : 5;
        barrier_action[1] = "restart";
        b_lat_min = 5;
        b_lat_max = 80;
        aw_ready_pct = 70;
        w_ready_pct = 70;
      end
      "reset": begin
        carriers = 3;
        for (int c = 0; c < 3; c++) frames[c] = 8;
        frame_min = 20;
        frame_max = 150;
        llr_per_entry[2] = 3;
        reset_at = 1500;
        aw_ready_pct = 70;
        w_ready_pct = 70;
        b_lat_max = 60;
      end
      "start": begin
        carriers = 3;
        for (int c = 0; c < 3; c++) frames[c] = 14;
        frame_min = 10;
        frame_max = 120;
        barrier_action[2] = "start";
        slots[2] = 5;
        aw_ready_pct = 60;
        w_ready_pct = 60;
        b_lat_max = 40;
      end
      default: begin
        carriers = 8;
        for (int c = 0; c < 8; c++) begin
          frames[c] = 10;
          llr_per_entry[c] = c % 4;
          slots[c] = 3 + c;
        end
        // frames of up to 600 bytes in a 224-byte slot
        stride[5] = 1;
        llr_per_entry[5] = 3;
        frame_min = 1;
        frame_max = 200;
        job_max = 250;
        aw_ready_pct = 50;
        w_ready_pct = 50;
        b_lat_min = 0;
        b_lat_max = 120;
        consumer_max = 300;
        err_carrier = 6;
        err_nth = 1;
        barrier_action[6] = "restart";
        random_clear = 1;
        random_axi_cfg = 1;
        watchdog = 1000000;
      end
    endcase
  endtask

  initial begin
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    run_name = scenario;
    void'($value$plusargs("run=%s", run_name));
    configure();

    for (int e = 0; e < E; e++) begin
      drv_valid[e] = 1'b0;
      drv_out[e]   = '0;
    end
    regs_dma_clear = 1'b0;
    regs_dma_axi_cfg = '{awcache: 4'b0011, awprot: 3'b010};
    awready = 1'b0;
    wready = 1'b0;
    bvalid = 1'b0;
    bid = '0;
    bresp = '0;
    for (int c = 0; c < C; c++) begin
      regs_dma_ring[c] = '{
          base:
          NZC_AXI_ADDR_W
          '(
          64'h10_0000_0000 + longint'(c) * 64'h10_0000 + longint'($urandom_range(0, 15)) * 256
          ),
          slots: IDX_W'(slots[c]),
          stride: NZC_STRIDE_W'(stride[c])
      };
      drv_rd_idx[c] = '0;
      drv_start[c] = 1'b0;
      drv_restart[c] = 1'b0;
      rd[c] = 0;
      last_engine[c] = -1;
      m_alloc[c] = 0;
      m_wr[c] = 0;
      m_cur[c] = FRAME_NONE;
      m_wait[c] = FRAME_NONE;
      if (c < carriers) build_stream(c);
      // barrier halfway through the carrier's jobs
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;


    // wait for every entry, burst and response
    fork
      begin
        bit busy;
        do begin
          repeat (100) @(posedge clk);
          busy = 0;
          for (int c = 0; c < carriers; c++) begin
            if (expected_entries[c].size() != 0 || m_outstanding[c] != 0 || m_bursts[c].size() != 0)
              busy = 1;
            if (barrier_action[c] != "" && !barrier_done[c]) busy = 1;
          end
          if (reset_at != 0 && !reset_done) busy = 1;
        end while (busy);
        repeat (50) @(posedge clk);
      end
      begin
        repeat (watchdog) @(posedge clk);
        fail("watchdog");
        for (int c = 0; c < carriers; c++) begin
          $display(
              "carrier %0d: jobs %0d of %0d, entries left %0d, not taken %0d, outstanding %0d, barrier %0d done %0b",
              c, jobs_done[c], jobs_total[c], stream[c].size(), expected_entries[c].size(),
              m_outstanding[c], barrier_job[c], barrier_done[c]);
        end
      end
    join_any

    // outcome
    begin
      automatic int commits = 0;
      automatic int drops = 0;
      for (int c = 0; c < carriers; c++) begin
        commits += m_commits[c];
        drops += m_drops[c];
        $display("carrier %0d: jobs %0d commits %0d drops %0d restarts %0d wr %0d halted %0b", c,
                 jobs_total[c], m_commits[c], m_drops[c], m_applies[c], m_wr[c], m_halted[c]);
      end
      $display(
          "bursts %0d, error responses %0d, fast-carrier engine changes %0d, cycles without room %0d",
          aw_count, err_seen, alternations, room_low);
      if (commits == 0) fail("no frame committed");
      if (scenario == "r2_full" && drops == 0) fail("ring never full");
      if (err_carrier >= 0 && err_seen == 0) fail("no error response injected");
      if (err_carrier >= 0 && m_applies[err_carrier] == 0) fail("restart never took effect");
      if (scenario == "start" && m_applies[2] == 0) fail("start never took effect");
      if (fast_carrier >= 0 && alternations < 4) fail("fast carrier did not alternate engines");
      if (scenario == "r1_order" && room_low == 0) fail("fifo room never ran out");
      if (scenario == "random" && m_clipped == 0) fail("no frame was clipped at its slot end");
    end

    if (errors == 0) begin
      $display("NZC_RESULT PASS %s", run_name);
    end else begin
      $display("NZC_RESULT FAIL %s %0d errors", run_name, errors);
    end
    $finish;
  end

endmodule

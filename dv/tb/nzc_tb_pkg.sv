// verilator lint_off DECLFILENAME
package nzc_tb_pkg;

  import nzc_pkg::*;

  localparam logic [1:0] NZC_TB_OKAY = 2'b00;
  localparam logic [1:0] NZC_TB_SLVERR = 2'b10;
  localparam logic [1:0] NZC_TB_DECERR = 2'b11;
  localparam int unsigned NZC_TB_BEAT_BYTES = NZC_AXI_DATA_W / 8;

  // one verdict line per run
  class nzc_tb_report;
    static string run_name = "unnamed";
    static int unsigned error_count = 0;
    static int unsigned max_errors = 20;
    static string first_reason = "";
    static bit finished = 1'b0;
    static bit ending = 1'b0;
    static longint unsigned compared[string];

    // a bound checker counts what it compared, so a run can tell that checking took place
    static function void count(string source);
      if (!compared.exists(source)) compared[source] = 0;
      compared[source]++;
    endfunction

    static function longint unsigned count_of(string source);
      return compared.exists(source) ? compared[source] : 0;
    endfunction

    static function void error(string reason);
      error_count++;
      if (error_count == 1) first_reason = reason;
      $display("NZC_ERROR %0t %s", $time, reason);
      if (error_count >= max_errors) finish();
    endfunction

    static function void note(string text);
      $display("NZC_NOTE %0t %s", $time, text);
    endfunction

    static function void finish();
      if (finished) return;
      finished = 1'b1;
      if (error_count == 0) $display("NZC_RESULT PASS %s", run_name);
      else $display("NZC_RESULT FAIL %s %s (%0d errors)", run_name, first_reason, error_count);
      $finish;
    endfunction
  endclass

  // jobs between their start at an engine and the release of their carrier, for tests that time a reset
  class nzc_tb_probe;
    static int jobs_running = 0;

    // carriers a fault test takes out of the engine and buffer model comparison, and what it left out
    static bit engine_exempt[16];
    static bit buf_exempt[16];
    static longint unsigned exempt_mismatches = 0;

    // model descriptors of granted jobs, kept while a run logs its watched carriers
    static bit log_jobs = 1'b0;
    static nzc_job_t granted[$];

    // per carrier: samples the buffer took, those with a gap or epoch bit, and resume reports
    static longint unsigned buf_taken[16];
    static longint unsigned buf_breaks[16];
    static longint unsigned buf_reports[16];
  endclass

  // adc and link model
  class nzc_tb_adc;
    virtual nzc_tb_axis_if vif;
    int fd;
    bit binary;
    bit file_done;
    longint unsigned cycle;
    longint unsigned beats_sent;
    longint unsigned beats_lost;
    longint unsigned beats_before_ready;
    bit ready_seen;
    longint unsigned gap_cycles;
    longint unsigned gap_start[$];
    longint unsigned gap_length[$];
    int unsigned gap_permille;
    int unsigned gap_min;
    int unsigned gap_max;
    longint unsigned random_gap_end;

    function new(virtual nzc_tb_axis_if bus);
      vif = bus;
      fd = 0;
      binary = 1'b0;
      file_done = 1'b0;
      cycle = 0;
      beats_sent = 0;
      beats_lost = 0;
      beats_before_ready = 0;
      ready_seen = 1'b0;
      gap_cycles = 0;
      gap_permille = 0;
      gap_min = 1;
      gap_max = 1;
      random_gap_end = 0;
    endfunction

    function bit open(string path);
      binary = (path.len() > 4) && (path.substr(path.len() - 4, path.len() - 1) == ".bin");
      fd = $fopen(path, binary ? "rb" : "r");
      if (fd == 0) nzc_tb_report::error($sformatf("adc: cannot open %s", path));
      return fd != 0;
    endfunction

    // a gap loses the beat of that cycle, as a broken link would
    function void add_gap(longint unsigned start, longint unsigned length);
      gap_start.push_back(start);
      gap_length.push_back(length);
    endfunction

    function void random_gaps(int unsigned permille, int unsigned min_length,
                              int unsigned max_length);
      gap_permille = permille;
      gap_min = min_length;
      gap_max = max_length;
    endfunction

    function bit in_gap();
      foreach (gap_start[i]) begin
        if (cycle >= gap_start[i] && cycle < gap_start[i] + gap_length[i]) return 1'b1;
      end
      if (cycle < random_gap_end) return 1'b1;
      if (gap_permille != 0 && ($urandom % 1000) < gap_permille) begin
        longint unsigned length;
        length = 64'(gap_min + $urandom % (gap_max - gap_min + 1));
        random_gap_end = cycle + length;
        return 1'b1;
      end
      return 1'b0;
    endfunction

    function bit next_beat(output logic [63:0] beat);
      logic [63:0] raw;
      int count;
      beat = '0;
      if (fd == 0 || file_done) return 1'b0;
      if (binary) begin
        count = $fread(raw, fd);
        if (count != 8) begin
          file_done = 1'b1;
          return 1'b0;
        end
        beat = {<<8{raw}};
      end else begin
        count = $fscanf(fd, "%h\n", raw);
        if (count != 1) begin
          file_done = 1'b1;
          return 1'b0;
        end
        beat = raw;
      end
      return 1'b1;
    endfunction

    task run();
      logic [63:0] beat;
      bit have;
      bit gap;
      vif.tvalid <= 1'b0;
      vif.tdata  <= '0;
      // beats from the release of reset on, so the first ready cycle finds one waiting
      do @(posedge vif.clk); while (vif.rst_n !== 1'b1);

      // the link never stalls, so beats offered while tready is low are lost
      forever begin
        gap  = in_gap();
        have = next_beat(beat);
        if (!have) begin
          vif.tvalid <= 1'b0;
          vif.tdata  <= {$urandom, $urandom};
        end else if (gap) begin
          vif.tvalid <= 1'b0;
          vif.tdata  <= {$urandom, $urandom};
          beats_lost++;
          gap_cycles++;
        end else begin
          vif.tvalid <= 1'b1;
          vif.tdata  <= beat;
          beats_sent++;
        end
        @(posedge vif.clk);
        // the synchronized reset ends two cycles after rst_n rises, so the beats of those cycles are lost
        // by design and are kept apart from losses after the first ready cycle
        if (vif.rst_n !== 1'b1) ready_seen = 1'b0;
        else if (vif.tready) ready_seen = 1'b1;
        else if (vif.tvalid && ready_seen) beats_lost++;
        else if (vif.tvalid) beats_before_ready++;
        cycle++;
      end
    endtask
  endclass

  // one write burst as seen on the bus
  class nzc_tb_burst;
    int unsigned id;
    longint unsigned addr;
    int unsigned len;
    logic [1:0] resp;
    logic [3:0] cache;
    logic [2:0] prot;
    longint unsigned aw_cycle;
    longint unsigned ready_cycle;
    int unsigned index;
    logic [NZC_AXI_DATA_W-1:0] data[$];
    logic [NZC_AXI_STRB_W-1:0] strb[$];
  endclass

  // sparse memory slave for the write master
  class nzc_tb_axi_mem;
    virtual nzc_tb_axi_if vif;
    int unsigned num_ids;

    // memory and logs
    byte unsigned mem[longint unsigned];
    nzc_tb_burst log[$];
    nzc_tb_burst aw_queue[$];
    nzc_tb_burst b_queue[$];
    nzc_tb_burst b_current;
    int unsigned id_bursts[int unsigned];

    // stalls and delays
    int unsigned aw_ready_pct;
    int unsigned w_ready_pct;
    int unsigned aw_stall_period;
    int unsigned aw_stall_length;
    int unsigned w_stall_period;
    int unsigned w_stall_length;
    longint unsigned w_hold_start;
    longint unsigned w_hold_length;
    int unsigned b_delay_min;
    int unsigned b_delay_max;
    bit b_reorder;

    // error injection
    longint unsigned err_lo[$];
    longint unsigned err_hi[$];
    logic [1:0] err_range_resp[$];
    int err_count_id[$];
    int unsigned err_count_at[$];
    logic [1:0] err_count_resp[$];
    bit err_write_data;
    longint unsigned err_once_lo[$];
    longint unsigned err_once_hi[$];
    logic [1:0] err_once_resp[$];
    bit err_once_used[$];

    // expected attributes
    logic [3:0] exp_cache;
    logic [2:0] exp_prot;

    // statistics
    longint unsigned cycle;
    longint unsigned bursts;
    longint unsigned beats;
    longint unsigned error_responses;
    int unsigned max_outstanding;

    // cycles since rst_n rose, the block releases its own reset later
    int unsigned since_reset;
    int unsigned release_cycles;
    bit in_reset;

    // previous cycle for stability checks
    bit aw_wait_q;
    bit w_wait_q;
    logic [NZC_AXI_ID_W-1:0] awid_q;
    logic [NZC_AXI_ADDR_W-1:0] awaddr_q;
    logic [7:0] awlen_q;
    logic [NZC_AXI_DATA_W-1:0] wdata_q;
    logic [NZC_AXI_STRB_W-1:0] wstrb_q;
    logic wlast_q;

    function new(virtual nzc_tb_axi_if bus, int unsigned ids);
      vif = bus;
      num_ids = ids;
      aw_ready_pct = 100;
      w_ready_pct = 100;
      aw_stall_period = 0;
      aw_stall_length = 0;
      w_stall_period = 0;
      w_stall_length = 0;
      w_hold_start = 0;
      w_hold_length = 0;
      b_delay_min = 1;
      b_delay_max = 1;
      b_reorder = 1'b0;
      err_write_data = 1'b0;
      exp_cache = 4'h0;
      exp_prot = 3'h0;
      b_current = null;
      release_cycles = 4;
      in_reset = 1'b0;
      reset_state();
    endfunction

    function void reset_state();
      aw_queue.delete();
      b_queue.delete();
      b_current = null;
      aw_wait_q = 1'b0;
      w_wait_q = 1'b0;
      cycle = 0;
      since_reset = 0;
    endfunction

    function void add_error_range(longint unsigned lo, longint unsigned hi, logic [1:0] resp);
      err_lo.push_back(lo);
      err_hi.push_back(hi);
      err_range_resp.push_back(resp);
    endfunction

    // the first burst that overlaps the range, once
    function void add_error_once(longint unsigned lo, longint unsigned hi, logic [1:0] resp);
      err_once_lo.push_back(lo);
      err_once_hi.push_back(hi);
      err_once_resp.push_back(resp);
      err_once_used.push_back(1'b0);
    endfunction

    function bit error_once_used(int index);
      return index < err_once_used.size() && err_once_used[index];
    endfunction

    // bursts of one id with the address accepted and no response given
    function int unsigned outstanding_of(int unsigned id);
      int unsigned count;
      count = 0;
      foreach (aw_queue[i]) if (aw_queue[i].id == id) count++;
      foreach (b_queue[i]) if (b_queue[i].id == id) count++;
      if (b_current != null && b_current.id == id) count++;
      return count;
    endfunction

    // the at-th burst (from 0) of one id, or of every id when id is negative
    function void add_error_count(int id, int unsigned at, logic [1:0] resp);
      err_count_id.push_back(id);
      err_count_at.push_back(at);
      err_count_resp.push_back(resp);
    endfunction

    function logic [1:0] response_for(nzc_tb_burst burst);
      longint unsigned last;
      int unsigned bytes;
      bytes = (burst.len + 1) * NZC_TB_BEAT_BYTES;
      last  = burst.addr + 64'(bytes) - 1;
      foreach (err_once_lo[i]) begin
        if (!err_once_used[i] && burst.addr <= err_once_hi[i] && last >= err_once_lo[i]) begin
          err_once_used[i] = 1'b1;
          return err_once_resp[i];
        end
      end
      foreach (err_lo[i]) begin
        if (burst.addr <= err_hi[i] && last >= err_lo[i]) return err_range_resp[i];
      end
      foreach (err_count_id[i]) begin
        if (err_count_id[i] < 0 && bursts == longint'(err_count_at[i])) return err_count_resp[i];
        if (err_count_id[i] == int'(burst.id) && burst.index == err_count_at[i])
          return err_count_resp[i];
      end
      return NZC_TB_OKAY;
    endfunction

    function bit stalled(int unsigned period, int unsigned length);
      if (period == 0) return 1'b0;
      return (cycle % longint'(period)) < longint'(length);
    endfunction

    // one window of cycles, counted like the stalls
    function bit held(longint unsigned start, longint unsigned length);
      return cycle >= start && cycle < start + length;
    endfunction

    function bit chance(int unsigned pct);
      return ($urandom % 100) < pct;
    endfunction

    function byte unsigned peek(longint unsigned addr);
      if (mem.exists(addr)) return mem[addr];
      return 8'h00;
    endfunction

    function bit written(longint unsigned addr);
      return mem.exists(addr);
    endfunction

    // the test drops the image at a reset of the block, so later checks see only writes after it
    function void forget();
      mem.delete();
    endfunction

    // drops the bytes of one address range, so later checks see only writes after the call
    function void forget_range(longint unsigned low, longint unsigned high);
      longint unsigned addr;
      longint unsigned next_addr;
      bit more;
      addr = low;
      if (!mem.exists(addr) && mem.next(addr) == 0) return;
      while (addr <= high) begin
        next_addr = addr;
        more = mem.next(next_addr) != 0;
        mem.delete(addr);
        if (!more) break;
        addr = next_addr;
      end
    endfunction

    function int unsigned outstanding();
      return aw_queue.size() + b_queue.size() + (b_current != null);
    endfunction

    function void check_aw();
      nzc_tb_burst burst;
      longint unsigned offset;
      int unsigned bytes;
      burst = new();
      burst.id = 32'(vif.awid);
      burst.addr = 64'(vif.awaddr);
      burst.len = 32'(vif.awlen);
      burst.cache = vif.awcache;
      burst.prot = vif.awprot;
      burst.aw_cycle = cycle;
      if (!id_bursts.exists(burst.id)) id_bursts[burst.id] = 0;
      burst.index = id_bursts[burst.id];
      id_bursts[burst.id]++;

      if (vif.awburst != 2'b01)
        nzc_tb_report::error($sformatf("axi: awburst %0d is not INCR", vif.awburst));
      if (vif.awsize != 3'd4)
        nzc_tb_report::error($sformatf("axi: awsize %0d is not 16 bytes", vif.awsize));
      if (vif.awlen > 8'd15) nzc_tb_report::error($sformatf("axi: awlen %0d above 15", vif.awlen));
      if (vif.awlock != 1'b0) nzc_tb_report::error("axi: awlock set");
      if (vif.awqos != 4'h0) nzc_tb_report::error("axi: awqos not zero");
      if (vif.awcache != exp_cache || vif.awprot != exp_prot)
        nzc_tb_report::error($sformatf(
                             "axi: awcache %h awprot %h, expected %h %h",
                             vif.awcache,
                             vif.awprot,
                             exp_cache,
                             exp_prot
                             ));
      if (burst.id >= num_ids)
        nzc_tb_report::error($sformatf("axi: awid %0d out of range", burst.id));
      if (burst.addr % longint'(NZC_TB_BEAT_BYTES) != 0)
        nzc_tb_report::error($sformatf("axi: awaddr %h not beat aligned", burst.addr));
      bytes  = (burst.len + 1) * NZC_TB_BEAT_BYTES;
      offset = burst.addr % 4096;
      if (offset + 64'(bytes) > 4096)
        nzc_tb_report::error($sformatf(
                             "axi: burst at %h len %0d crosses 4 KB", burst.addr, burst.len));
      offset = burst.addr % 256;
      if (offset + 64'(bytes) > 256)
        nzc_tb_report::error($sformatf(
                             "axi: burst at %h len %0d crosses 256 bytes", burst.addr, burst.len));

      burst.resp = response_for(burst);
      bursts++;
      aw_queue.push_back(burst);
    endfunction

    function void take_w();
      nzc_tb_burst burst;
      int unsigned beat;
      int unsigned delay;
      logic [NZC_AXI_STRB_W-1:0] strb;
      if (aw_queue.size() == 0) begin
        nzc_tb_report::error("axi: W beat before its AW handshake");
        return;
      end
      burst = aw_queue[0];
      beat  = burst.data.size();
      strb  = vif.wstrb;
      burst.data.push_back(vif.wdata);
      burst.strb.push_back(strb);
      beats++;

      if (vif.wlast != (beat == burst.len))
        nzc_tb_report::error($sformatf(
                             "axi: wlast %0d on beat %0d of a %0d-beat burst at %h",
                             vif.wlast,
                             beat,
                             burst.len + 1,
                             burst.addr
                             ));
      if (strb == '0) nzc_tb_report::error($sformatf("axi: empty wstrb at %h", burst.addr));
      if (beat != burst.len && strb != '1)
        nzc_tb_report::error($sformatf(
                             "axi: partial wstrb %h inside a burst at %h", strb, burst.addr));
      if ((strb & (strb + 1'b1)) != '0)
        nzc_tb_report::error($sformatf("axi: wstrb %h not contiguous from byte 0", strb));

      if (burst.resp == NZC_TB_OKAY || err_write_data) begin
        for (int b = 0; b < NZC_TB_BEAT_BYTES; b++) begin
          if (strb[b]) mem[burst.addr+64'(beat*NZC_TB_BEAT_BYTES+32'(b))] = vif.wdata[8*b+:8];
        end
      end

      if (beat == burst.len) begin
        void'(aw_queue.pop_front());
        delay = b_delay_min + $urandom % (b_delay_max - b_delay_min + 1);
        burst.ready_cycle = cycle + 64'(delay);
        b_queue.push_back(burst);
        log.push_back(burst);
      end
    endfunction

    // oldest response of each id may go, in any order between ids when reordering
    function nzc_tb_burst pick_b();
      int candidates[$];
      bit seen[int unsigned];
      foreach (b_queue[i]) begin
        if (!seen.exists(b_queue[i].id)) begin
          seen[b_queue[i].id] = 1'b1;
          if (b_queue[i].ready_cycle <= cycle) candidates.push_back(i);
          if (!b_reorder) break;
        end
      end
      if (candidates.size() == 0) return null;
      begin
        int pick;
        nzc_tb_burst chosen;
        pick   = candidates[b_reorder?$urandom%candidates.size() : 0];
        chosen = b_queue[pick];
        b_queue.delete(pick);
        return chosen;
      end
    endfunction

    function void check_stable();
      if (aw_wait_q) begin
        if (!vif.awvalid) nzc_tb_report::error("axi: awvalid dropped before awready");
        else if (vif.awid != awid_q || vif.awaddr != awaddr_q || vif.awlen != awlen_q)
          nzc_tb_report::error("axi: AW changed while stalled");
      end
      if (w_wait_q) begin
        if (!vif.wvalid) nzc_tb_report::error("axi: wvalid dropped before wready");
        else if (vif.wdata != wdata_q || vif.wstrb != wstrb_q || vif.wlast != wlast_q)
          nzc_tb_report::error("axi: W changed while stalled");
      end
    endfunction

    task run();
      vif.awready <= 1'b0;
      vif.wready  <= 1'b0;
      vif.bvalid  <= 1'b0;
      vif.bid     <= '0;
      vif.bresp   <= '0;
      vif.arready <= 1'b0;
      vif.rvalid  <= 1'b0;
      vif.rid     <= '0;
      vif.rdata   <= '0;
      vif.rresp   <= '0;
      vif.rlast   <= 1'b0;
      forever begin
        @(posedge vif.clk);
        if (vif.rst_n !== 1'b1) begin
          // the first edge of a reset from time zero is the one that applies it
          if (in_reset && (vif.awvalid === 1'b1 || vif.wvalid === 1'b1))
            nzc_tb_report::error("axi: valid during reset");
          in_reset = 1'b1;
          reset_state();
          vif.awready <= 1'b0;
          vif.wready  <= 1'b0;
          vif.bvalid  <= 1'b0;
          continue;
        end

        in_reset = 1'b0;

        // handshakes of the cycle that just ended
        check_stable();
        if (vif.awvalid && vif.awready) check_aw();
        if (vif.wvalid && vif.wready) take_w();
        if (vif.bvalid && vif.bready) begin
          if (b_current.resp != NZC_TB_OKAY) error_responses++;
          b_current = null;
        end
        if (vif.arvalid !== 1'b0) nzc_tb_report::error("axi: read request issued");
        if (since_reset < release_cycles) since_reset++;
        else if (vif.rready !== 1'b1 || vif.bready !== 1'b1)
          nzc_tb_report::error("axi: rready or bready low out of reset");
        if (outstanding() > max_outstanding) max_outstanding = outstanding();

        aw_wait_q = vif.awvalid && !vif.awready;
        w_wait_q  = vif.wvalid && !vif.wready;
        awid_q    = vif.awid;
        awaddr_q  = vif.awaddr;
        awlen_q   = vif.awlen;
        wdata_q   = vif.wdata;
        wstrb_q   = vif.wstrb;
        wlast_q   = vif.wlast;
        cycle++;

        // next cycle
        vif.awready <= !stalled(aw_stall_period, aw_stall_length) && chance(aw_ready_pct);
        vif.wready  <= !stalled(w_stall_period, w_stall_length) && !held(w_hold_start, w_hold_length) &&
            chance(w_ready_pct);
        if (b_current == null) b_current = pick_b();
        vif.bvalid <= b_current != null;
        if (b_current != null) begin
          vif.bid   <= b_current.id[NZC_AXI_ID_W-1:0];
          vif.bresp <= b_current.resp;
        end
      end
    endtask
  endclass

  // apb4 requester
  class nzc_tb_apb;
    virtual nzc_tb_apb_if vif;
    int unsigned max_wait;
    longint unsigned accesses;
    longint unsigned errors;
    int unsigned longest_wait;
    bit busy;

    function new(virtual nzc_tb_apb_if bus);
      vif = bus;
      max_wait = 100000;
      accesses = 0;
      errors = 0;
      longest_wait = 0;
      busy = 1'b0;
    endfunction

    task idle();
      vif.psel    <= 1'b0;
      vif.penable <= 1'b0;
      vif.pwrite  <= 1'b0;
      vif.paddr   <= '0;
      vif.pwdata  <= '0;
      vif.pstrb   <= '0;
      vif.pprot   <= '0;
    endtask

    // starts in the cycle after the call's clock edge
    task access (input bit write, input logic [NZC_APB_ADDR_W-1:0] addr, input logic [31:0] wdata,
                 input logic [3:0] strb, output logic [31:0] rdata, output bit err);
      int unsigned waits;
      // processes of one test share the requester, one transfer at a time
      while (busy) @(posedge vif.clk);
      busy = 1'b1;
      vif.psel    <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite  <= write;
      vif.paddr   <= addr;
      vif.pwdata  <= write ? wdata : 32'h0;
      vif.pstrb   <= write ? strb : 4'h0;
      vif.pprot   <= 3'b000;
      @(posedge vif.clk);
      vif.penable <= 1'b1;
      waits = 0;
      forever begin
        @(posedge vif.clk);
        if (vif.pready === 1'b1) break;
        waits++;
        if (waits > max_wait) begin
          nzc_tb_report::error($sformatf("apb: no pready after %0d cycles at %h", waits, addr));
          break;
        end
      end
      rdata = vif.prdata;
      err   = vif.pslverr;
      if (err) errors++;
      if (waits > longest_wait) longest_wait = waits;
      accesses++;
      vif.psel    <= 1'b0;
      vif.penable <= 1'b0;
      busy = 1'b0;
    endtask

    task write(input logic [NZC_APB_ADDR_W-1:0] addr, input logic [31:0] data, output bit err);
      logic [31:0] unused;
      access (1'b1, addr, data, 4'hf, unused, err);
    endtask

    task read(input logic [NZC_APB_ADDR_W-1:0] addr, output logic [31:0] data, output bit err);
      access (1'b0, addr, 32'h0, 4'h0, data, err);
    endtask

    // write that software expects to succeed
    task write_ok(input logic [NZC_APB_ADDR_W-1:0] addr, input logic [31:0] data);
      bit err;
      write(addr, data, err);
      if (err) nzc_tb_report::error($sformatf("apb: PSLVERR on write of %h to %h", data, addr));
    endtask

    task read_ok(input logic [NZC_APB_ADDR_W-1:0] addr, output logic [31:0] data);
      bit err;
      read(addr, data, err);
      if (err) nzc_tb_report::error($sformatf("apb: PSLVERR on read of %h", addr));
    endtask
  endclass

endpackage

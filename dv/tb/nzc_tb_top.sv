module nzc_tb_top #(
    parameter bit NZC_HAS_EQ = 1'b1,
    parameter bit NZC_HAS_OQPSK = 1'b1
);
  import nzc_pkg::*;
  import nzc_tb_pkg::*;
  import nzc_model_pkg::*;

  localparam int unsigned NUM = NZC_MAX_CARRIERS;
  localparam time HALF_PERIOD = 1111ps;
  localparam int unsigned RESET_RELEASE_LIMIT = 4;
  localparam int unsigned RESET_SEARCH_LIMIT = 200000;

  logic clk;
  logic rst_n;
  logic progress;
  logic [63:0] cycle_limit;
  logic [63:0] idle_limit;
  longint unsigned cycle;

  // reset falls just after time zero, so asynchronously reset flops see an edge
  initial begin
    rst_n = 1'b1;
    #1ps rst_n = 1'b0;
  end

  initial begin
    clk         = 1'b0;
    cycle       = 0;
    reset_edges = 0;
    forever #(HALF_PERIOD) clk = ~clk;
  end
  always @(posedge clk) cycle <= cycle + 1;

  nzc_tb_axis_if axis (
      .clk  (clk),
      .rst_n(rst_n)
  );
  nzc_tb_axi_if axi (
      .clk  (clk),
      .rst_n(rst_n)
  );
  nzc_tb_apb_if apb (
      .clk  (clk),
      .rst_n(rst_n)
  );
  logic irq;

  nzc_top #(
      .NZC_NUM_CARRIERS(NUM),
      .NZC_HAS_EQ(NZC_HAS_EQ),
      .NZC_HAS_OQPSK(NZC_HAS_OQPSK)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tdata (axis.tdata),
      .s_axis_tvalid(axis.tvalid),
      .s_axis_tready(axis.tready),
      .m_axi_awid   (axi.awid),
      .m_axi_awaddr (axi.awaddr),
      .m_axi_awlen  (axi.awlen),
      .m_axi_awsize (axi.awsize),
      .m_axi_awburst(axi.awburst),
      .m_axi_awlock (axi.awlock),
      .m_axi_awcache(axi.awcache),
      .m_axi_awprot (axi.awprot),
      .m_axi_awqos  (axi.awqos),
      .m_axi_awvalid(axi.awvalid),
      .m_axi_awready(axi.awready),
      .m_axi_wdata  (axi.wdata),
      .m_axi_wstrb  (axi.wstrb),
      .m_axi_wlast  (axi.wlast),
      .m_axi_wvalid (axi.wvalid),
      .m_axi_wready (axi.wready),
      .m_axi_bid    (axi.bid),
      .m_axi_bresp  (axi.bresp),
      .m_axi_bvalid (axi.bvalid),
      .m_axi_bready (axi.bready),
      .m_axi_arid   (axi.arid),
      .m_axi_araddr (axi.araddr),
      .m_axi_arlen  (axi.arlen),
      .m_axi_arsize (axi.arsize),
      .m_axi_arburst(axi.arburst),
      .m_axi_arlock (axi.arlock),
      .m_axi_arcache(axi.arcache),
      .m_axi_arprot (axi.arprot),
      .m_axi_arqos  (axi.arqos),
      .m_axi_arvalid(axi.arvalid),
      .m_axi_arready(axi.arready),
      .m_axi_rid    (axi.rid),
      .m_axi_rdata  (axi.rdata),
      .m_axi_rresp  (axi.rresp),
      .m_axi_rlast  (axi.rlast),
      .m_axi_rvalid (axi.rvalid),
      .m_axi_rready (axi.rready),
      .psel         (apb.psel),
      .penable      (apb.penable),
      .pwrite       (apb.pwrite),
      .paddr        (apb.paddr),
      .pwdata       (apb.pwdata),
      .pstrb        (apb.pstrb),
      .pprot        (apb.pprot),
      .pready       (apb.pready),
      .prdata       (apb.prdata),
      .pslverr      (apb.pslverr),
      .irq          (irq)
  );

  nzc_tb_watchdog watchdog (
      .clk        (clk),
      .progress   (progress),
      .cycle_limit(cycle_limit),
      .idle_limit (idle_limit)
  );

  nzc_tb_adc adc;
  nzc_tb_axi_mem mem;
  nzc_tb_apb regs;

  string run_name;
  string test_name;
  string case_name;
  string root;
  string out_dir;
  int unsigned seed;
  longint unsigned run_cycles;
  longint unsigned drain_cycles;
  longint unsigned reset_at;
  int unsigned reset_length;
  int unsigned stimulus_cycles;

  // unit checkers that every stream run must have exercised
  string checkers[] = '{"ingest", "tuner", "buf", "sched", "engine", "dma"};

  // +gap_after_start=D,L puts a gap of L beats D beats after the first START of the run
  bit gap_after_start;
  int unsigned gap_after_delay;
  int unsigned gap_after_length;

  // reset behaviour seen at the ports
  bit tready_seen;
  int unsigned since_release;
  int unsigned reset_edges;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      // the first edge of a reset from time zero is the one that applies it
      since_release <= 0;
      tready_seen   <= 1'b0;
      reset_edges   <= reset_edges + 1;
      if (reset_edges != 0) begin
        if (axis.tready !== 1'b0) nzc_tb_report::error("reset: s_axis_tready high in reset");
        if (axi.awvalid !== 1'b0 || axi.wvalid !== 1'b0)
          nzc_tb_report::error("reset: AXI valid high in reset");
        if (apb.pready !== 1'b0) nzc_tb_report::error("reset: pready high in reset");
      end
    end else begin
      reset_edges   <= 0;
      since_release <= since_release + 1;
      if (axis.tready === 1'b1 && !tready_seen) begin
        // the first beat offered after the release is taken
        if (axis.tvalid !== 1'b1)
          nzc_tb_report::error("reset: no beat offered in the first ready cycle after reset");
        else nzc_tb_report::count("first_beat");
      end
      if (axis.tready === 1'b1) tready_seen <= 1'b1;
      else if (tready_seen) nzc_tb_report::error("ingest: s_axis_tready fell out of reset");
      else if (since_release > RESET_RELEASE_LIMIT)
        nzc_tb_report::error($sformatf(
                             "reset: s_axis_tready low %0d cycles after reset", since_release));
      if (axi.arvalid !== 1'b0) nzc_tb_report::error("axi: arvalid out of reset");
    end
  end

  // file index of the first beat taken after each reset, the origin of the block's timestamps
  longint unsigned origin_beat[$];
  bit origin_taken = 1'b0;

  always @(negedge clk) begin
    if (rst_n !== 1'b1) origin_taken = 1'b0;
    else if (!origin_taken && adc != null && axis.tready === 1'b1) begin
      origin_taken = 1'b1;
      origin_beat.push_back(adc.cycle);
    end
  end

  assign progress = axis.tvalid && axis.tready || axi.wvalid && axi.wready || apb.psel && apb.pready;

  function automatic string join_path(string a, string b);
    return {a, "/", b};
  endfunction

  // +name=a,b
  function automatic bit pair(string name, output int unsigned first, output int unsigned second);
    string text;
    first  = 0;
    second = 0;
    if (!$value$plusargs({name, "=%s"}, text)) return 1'b0;
    if ($sscanf(text, "%d,%d", first, second) != 2) begin
      nzc_tb_report::error($sformatf("plusarg +%s=%s is not a pair", name, text));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void read_knobs();
    string text;
    int unsigned first;
    int unsigned second;
    int unsigned third;
    if (!$value$plusargs("run=%s", run_name)) run_name = "top";
    if (!$value$plusargs("test=%s", test_name)) test_name = "stream";
    if (!$value$plusargs("case=%s", case_name)) case_name = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 20000;
    if (!$value$plusargs("drain=%d", drain_cycles)) drain_cycles = 20000;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("reset_len=%d", reset_length)) reset_length = 17;
    if (!$value$plusargs("stimulus_cycles=%d", stimulus_cycles)) stimulus_cycles = 0;
    if (!$value$plusargs("timeout=%d", cycle_limit))
      cycle_limit = run_cycles + drain_cycles + 200000;
    if (!$value$plusargs("idle=%d", idle_limit)) idle_limit = 0;
    nzc_tb_report::run_name = run_name;

    root = nzc_model_getenv("NZC_ROOT");
    if (root == "") root = "../../..";
    void'($value$plusargs("root=%s", root));
    out_dir = nzc_model_getenv("NZC_BUILD");
    if (out_dir == "") out_dir = ".";
    out_dir = join_path(out_dir, run_name);

    // bus behaviour
    if ($value$plusargs("aw_ready=%d", first)) mem.aw_ready_pct = first;
    if ($value$plusargs("w_ready=%d", first)) mem.w_ready_pct = first;
    if (pair("aw_stall", first, second)) begin
      mem.aw_stall_period = first;
      mem.aw_stall_length = second;
    end
    if (pair("w_stall", first, second)) begin
      mem.w_stall_period = first;
      mem.w_stall_length = second;
    end
    if (pair("w_hold", first, second)) begin
      mem.w_hold_start  = longint'(first);
      mem.w_hold_length = longint'(second);
    end
    if (pair("b_delay", first, second)) begin
      mem.b_delay_min = first;
      mem.b_delay_max = second;
    end
    if ($test$plusargs("b_reorder")) mem.b_reorder = 1'b1;
    if (pair("err_slverr", first, second)) mem.add_error_count(first, second, NZC_TB_SLVERR);
    if (pair("err_decerr", first, second)) mem.add_error_count(first, second, NZC_TB_DECERR);

    // stream gaps, one as +gap=cycle,beats or several as +gaps=cycle:beats,cycle:beats
    if (pair("gap", first, second)) adc.add_gap(longint'(first), longint'(second));
    if ($value$plusargs("gaps=%s", text)) begin
      string items[$];
      string fields[$];
      void'(split(text, ",", items));
      foreach (items[i]) begin
        if (split(items[i], ":", fields) != 2) nzc_tb_report::error($sformatf("gap %s is not cycle:beats", items[i]));
        else adc.add_gap(longint'(fields[0].atoi()), longint'(fields[1].atoi()));
      end
    end
    gap_after_start = pair("gap_after_start", gap_after_delay, gap_after_length);
    if ($value$plusargs(
            "gap_rate=%s", text
        ) && $sscanf(
            text, "%d,%d,%d", first, second, third
        ) == 3)
      adc.random_gaps(first, second, third);
  endfunction

  // stimulus from the generator, on the run's own seed
  function automatic bit generate_stimulus(output string beats, output string taps);
    string command;
    int status;
    beats = "";
    taps  = "";
    if (case_name == "") return 1'b1;
    command = $sformatf(
        "python3 %s/dv/gen/nzc_gen.py %s/dv/tests/cases/%s.json --seed %0d --out %s --run %s",
        root,
        root,
        case_name,
        seed,
        out_dir,
        run_name
    );
    if (stimulus_cycles != 0) command = $sformatf("%s --cycles %0d", command, stimulus_cycles);
    status = $system(command);
    if (status != 0) begin
      nzc_tb_report::error($sformatf("generator failed (%0d): %s", status, command));
      return 1'b0;
    end
    beats = join_path(out_dir, {run_name, ".beats.hex"});
    taps  = join_path(out_dir, {run_name, ".taps"});
    return 1'b1;
  endfunction

  // carrier settings from the generator
  typedef struct {
    bit active;
    int unsigned modulation;
    int unsigned nco_word;
    int unsigned hb_count;
    real samples_per_symbol;
    int unsigned bits_per_symbol;
    int unsigned payload_max;
    int unsigned tuner_los;
    int unsigned tuner_gain_shift;
  } carrier_cfg_t;

  carrier_cfg_t carrier[NUM];
  longint unsigned ring_base[NUM];
  int unsigned ring_slots[NUM];
  int unsigned ring_stride[NUM];
  int unsigned read_index[NUM];
  int unsigned committed[NUM];
  longint unsigned stream_cycles;

  // carriers software started, and the ring settings and consumption a test may change
  bit started[NUM];
  // stream beat at which the START write of each carrier completed
  longint unsigned start_beat[NUM];
  bit carriers_on[NUM];
  int unsigned ring_slots_set[NUM];
  bit ring_hold[NUM];
  bit frames_skip[NUM];
  bit disc_framed[NUM];

  function automatic int unsigned modulation_code(string name);
    case (name)
      "bpsk":  return 0;
      "qpsk":  return 1;
      "oqpsk": return 2;
      default: return 3;
    endcase
  endfunction

  function automatic bit read_config(string path);
    int fd;
    string line;
    string key;
    string value;
    int index;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      nzc_tb_report::error($sformatf("cannot open %s", path));
      return 1'b0;
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      if ($sscanf(line, "cycles %d", stream_cycles) == 1) continue;
      if ($sscanf(
              line, "carrier %d %s %s", index, key, value
          ) != 3 || index < 0 || index >= int'(NUM))
        continue;
      carrier[index].active = 1'b1;
      case (key)
        "modulation": carrier[index].modulation = modulation_code(value);
        "nco_word": void'($sscanf(value, "%h", carrier[index].nco_word));
        "hb_count": void'($sscanf(value, "%d", carrier[index].hb_count));
        "samples_per_symbol": void'($sscanf(value, "%f", carrier[index].samples_per_symbol));
        "bits_per_symbol": void'($sscanf(value, "%d", carrier[index].bits_per_symbol));
        "payload_max": void'($sscanf(value, "%d", carrier[index].payload_max));
        "cfg_tuner_los": void'($sscanf(value, "%h", carrier[index].tuner_los));
        "cfg_tuner_gain_shift": void'($sscanf(value, "%d", carrier[index].tuner_gain_shift));
        default: ;
      endcase
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  task automatic write_reg(string name, int c, logic [31:0] data);
    int addr;
    addr = nzc_tb_reg_addr(name, c);
    if (addr < 0) nzc_tb_report::error($sformatf("register %s is not in the header", name));
    else regs.write_ok(addr[NZC_APB_ADDR_W-1:0], data);
  endtask

  task automatic read_reg(string name, int c, output logic [31:0] data);
    int addr;
    data = '0;
    addr = nzc_tb_reg_addr(name, c);
    if (addr < 0) nzc_tb_report::error($sformatf("register %s is not in the header", name));
    else regs.read_ok(addr[NZC_APB_ADDR_W-1:0], data);
  endtask

  // symbol-domain words of the banks the engines read, into the shadow copy and the model
  localparam int unsigned CFG_BANKS = 5;
  localparam int unsigned CFG_WORDS[CFG_BANKS] = '{8, 2, NZC_HAS_EQ ? 3 : 0, 2, 6};

  task automatic write_context(int c);
    for (int b = 0; b < int'(CFG_BANKS); b++) begin
      for (int w = 0; w < int'(CFG_WORDS[b]); w++) begin
        longint value;
        value = nzc_tb_cfg_word(c, b, w);
        regs.write_ok(nzc_tb_ctx_addr(c, b, w, 0) [NZC_APB_ADDR_W-1:0], value[31:0]);
        regs.write_ok(nzc_tb_ctx_addr(c, b, w, 1) [NZC_APB_ADDR_W-1:0], value[63:32]);
        nzc_model_ctx_cfg(c, b, w, value);
      end
    end
  endtask

  // the shadow copy reads back what was written
  task automatic check_context(int c);
    for (int b = 0; b < int'(CFG_BANKS); b++) begin
      for (int w = 0; w < int'(CFG_WORDS[b]); w++) begin
        logic [31:0] low;
        logic [31:0] high;
        longint value;
        value = nzc_tb_cfg_word(c, b, w);
        regs.read_ok(nzc_tb_ctx_addr(c, b, w, 0) [NZC_APB_ADDR_W-1:0], low);
        regs.read_ok(nzc_tb_ctx_addr(c, b, w, 1) [NZC_APB_ADDR_W-1:0], high);
        if ({high, low} != value)
          nzc_tb_report::error($sformatf(
                               "regs: carrier %0d bank %0d word %0d reads %h, written %h",
                               c,
                               b,
                               w,
                               {
                                 high, low
                               },
                               value
                               ));
      end
    end
  endtask

  // +start_aligned=A,B times the START of B so that B's first job completes in the same cycle as a job
  // of A. The jobs of A are followed through their data ages, and the job boundary of A that B's first
  // sample meets is predicted at the nominal job span, so it can miss by a sample when A's timing loop
  // resumes one sample early in between.
  bit start_aligned;
  int unsigned aligned_first;
  int unsigned aligned_second;
  longint unsigned aligned_start_cycle;
  longint unsigned aligned_write_cycles;
  int unsigned aligned_jobs;
  logic [31:0] aligned_age_first;
  logic [31:0] aligned_age_last;

  task automatic watch_aligned();
    bit ready_q;
    ready_q = 1'b0;
    forever begin
      @(negedge clk);
      if (dut.buf_sched_ready[aligned_first] && !ready_q) begin
        if (aligned_jobs == 0) aligned_age_first = 32'(dut.buf_sched_age[aligned_first]);
        aligned_age_last = 32'(dut.buf_sched_age[aligned_first]);
        aligned_jobs++;
      end
      ready_q = dut.buf_sched_ready[aligned_first];
    end
  endtask

  // one tuner sample of A is 2^(k+1) cycles and two timestamp units a cycle
  task automatic wait_aligned_start(int c);
    int unsigned first;
    longint unsigned period;
    longint unsigned span;
    longint unsigned target;
    logic [31:0] ahead;
    first = aligned_first;
    if (carrier[c].hb_count != carrier[first].hb_count ||
        carrier[c].samples_per_symbol != carrier[first].samples_per_symbol) begin
      nzc_tb_report::error($sformatf("start_aligned: carriers %0d and %0d differ in k or samples per symbol",
                                     first, c));
      return;
    end
    if (!started[first]) begin
      nzc_tb_report::error($sformatf("start_aligned: carrier %0d starts before carrier %0d", c, first));
      return;
    end
    period = longint'(1) << (carrier[first].hb_count + 1);
    span = longint'($rtoi(256.0 * carrier[first].samples_per_symbol + 0.5));
    while (aligned_jobs == 0) @(negedge clk);

    // ages wrap at 2^32, so the distance is taken in 32 bits
    ahead = aligned_age_last - aligned_age_first;
    target = aligned_start_cycle + longint'(ahead >> 1);
    do target += span * period; while (target < cycle + aligned_write_cycles + 1);
    wait_cycle(target - aligned_write_cycles);
  endtask

  // sample-domain settings, ring, symbol-domain words and start
  task automatic start_carrier(int c);
    longint unsigned bytes;
    longint unsigned write_started;
    logic [31:0] step;
    bytes = 32 + longint'(carrier[c].payload_max) * carrier[c].bits_per_symbol;
    ring_stride[c] = int'((bytes + 255) / 256);
    ring_slots[c] = 256;
    if (ring_slots_set[c] != 0) ring_slots[c] = ring_slots_set[c];
    ring_base[c] = 64'h10_0000_0000 + longint'(c) * 64'h1000_0000;
    read_index[c] = 0;
    committed[c] = 0;
    step = 32'($rtoi(carrier[c].samples_per_symbol / 2.0 * 1073741824.0 + 0.5));
    write_reg("NZC_C_TUNER_FREQ", c, carrier[c].nco_word);
    write_reg("NZC_C_TUNER_CTRL", c, 32'(carrier[c].hb_count) | (32'(carrier[c].tuner_gain_shift) << 4) |
              (32'(nzc_tb_reg_reset("NZC_C_TUNER_CTRL")) & 32'hf00));
    // loss-of-signal settings only where the scenario measures it, so the other runs start their
    // carriers at the same beat as before the filter existed
    if (carrier[c].tuner_los != 0) begin
      write_reg("NZC_C_TUNER_LOS", c, carrier[c].tuner_los);
      for (int k = 0; k < 6; k++)
        write_reg($sformatf("NZC_C_TUNER_LOS_COEF%0d", k), c, 32'(nzc_tb_cfg_los_coef(c, k)));
    end
    write_reg("NZC_C_BUF_STEP", c, step);
    write_reg("NZC_C_DMA_BASE_LO", c, ring_base[c][31:0]);
    write_reg("NZC_C_DMA_BASE_HI", c, 32'(ring_base[c][39:32]));
    write_reg("NZC_C_DMA_RING", c, 32'(ring_slots[c]) | (32'(ring_stride[c]) << 16));
    write_context(c);
    check_context(c);
    if (start_aligned && c == int'(aligned_second)) wait_aligned_start(c);
    write_started = cycle;
    write_reg("NZC_C_CMD", c, 32'(NZC_CMD_START));
    started[c] = 1'b1;
    start_beat[c] = adc.cycle;
    if (gap_after_start) begin
      adc.add_gap(adc.cycle + longint'(gap_after_delay), longint'(gap_after_length));
      gap_after_start = 1'b0;
      nzc_tb_report::note($sformatf("stream gap of %0d beats at beat %0d, %0d beats after the START of carrier %0d",
                                    gap_after_length, adc.cycle + longint'(gap_after_delay), gap_after_delay, c));
    end

    // started on the grid of the first carrier of the pair
    if (start_aligned && c == int'(aligned_first)) begin
      aligned_start_cycle  = cycle;
      aligned_write_cycles = cycle - write_started;
    end
    if (start_aligned && c == int'(aligned_second))
      nzc_tb_report::note($sformatf(
                          "start_aligned: carrier %0d started %0d cycles after carrier %0d",
                          c,
                          cycle - aligned_start_cycle,
                          aligned_first
                          ));
  endtask

  // software side of the rings: consume every committed slot
  bit rings_paused;
  bit rings_busy;

  task automatic consume_rings();
    logic [31:0] status;
    forever begin
      repeat (2000) @(posedge clk);
      if (rings_paused) continue;
      rings_busy = 1'b1;
      for (int c = 0; c < int'(NUM); c++) begin
        if (!carrier[c].active || !started[c] || ring_hold[c]) continue;
        read_reg("NZC_C_STATUS", c, status);
        committed[c] += (int'(status[31:16]) - int'(read_index[c]) + int'(ring_slots[c])) % int'(ring_slots[c]);
        if (int'(status[31:16]) != int'(read_index[c])) begin
          read_index[c] = 32'(status[31:16]);
          write_reg("NZC_C_DMA_RD_IDX", c, 32'(read_index[c]));
        end
      end
      rings_busy = 1'b0;
    end
  endtask

  // committed slots of every ring, then the transmitted payload against the LLR signs
  function automatic void check_frames();
    string image;
    string command;
    int status;
    int unsigned min_frames;
    int unsigned min_other;
    int unsigned first_symbols;
    if (!$value$plusargs("min_frames=%d", min_frames)) min_frames = 0;
    if (min_frames == 0) return;
    image = write_rings();
    command = $sformatf(
        "python3 %s/dv/gen/nzc_frames.py %s --out %s --run %s --min-frames %0d",
        root,
        image,
        out_dir,
        run_name,
        min_frames
    );
    if ($value$plusargs("min_other=%d", min_other))
      command = $sformatf("%s --min-other %0d", command, min_other);
    if ($test$plusargs("require_drop")) command = {command, " --require-drop"};
    if ($test$plusargs("channel_errors")) command = {command, " --channel-errors"};

    // the first carrier of the ring image, as the script takes it
    if ($value$plusargs("first_frame=%d", first_symbols))
      for (int c = 0; c < int'(NUM); c++) begin
        if (!carrier[c].active || !started[c] || frames_skip[c]) continue;
        command = $sformatf("%s --first-within %0d --start-beat %0d", command, first_symbols,
                            start_beat[c]);
        break;
      end
    status = $system(command);
    if (status != 0)
      nzc_tb_report::error($sformatf("frames: payload check failed (%0d): %s", status, command));
    else nzc_tb_report::count("frames");
  endfunction

  // committed slots of every ring, as software would read them
  function automatic string write_rings();
    string image;
    int fd;
    image = join_path(out_dir, {run_name, ".rings"});
    fd = $fopen(image, "w");
    for (int c = 0; c < int'(NUM); c++) begin
      longint unsigned slot_bytes;
      if (!carrier[c].active || !started[c] || frames_skip[c]) continue;
      slot_bytes = longint'(ring_stride[c]) * 256;
      $fdisplay(fd, "carrier %0d slots %0d stride %0d committed %0d", c, ring_slots[c],
                ring_stride[c], mem_committed(c));
      for (int s = 0; s < int'(ring_slots[c]); s++) begin
        longint unsigned base;
        base = ring_base[c] + longint'(s) * slot_bytes;
        if (!mem.written(base)) continue;
        // once a ring has wrapped, the two slots from the write index on hold frames in flight
        if (committed[c] + 2 > ring_slots[c] &&
            (s - int'(committed[c] % ring_slots[c]) + int'(ring_slots[c])) % int'(ring_slots[c]) < 2)
          continue;
        $fdisplay(fd, "slot %0d %0d %s", c, s, slot_hex(base, slot_bytes));
      end
    end
    $fclose(fd);
    return image;
  endfunction

  // block timestamps as sample indices of the stimulus file. the block counts from the first beat it
  // took after its last reset and stamps the beat taken in cycle c at 2 (c + INGEST_LATENCY)
  localparam longint unsigned RECORD_TS_OFFSET = 16;
  localparam longint unsigned INGEST_LATENCY = 7;

  function automatic logic [63:0] stream_time(logic [63:0] stamp);
    if (origin_beat.size() == 0) return stamp;
    return stamp + 2 * origin_beat[$] - 2 * INGEST_LATENCY;
  endfunction

  function automatic logic [63:0] record_timestamp(longint unsigned base);
    logic [63:0] value;
    for (int b = 0; b < 8; b++) value[8*b+:8] = mem.peek(base + RECORD_TS_OFFSET + 64'(b));
    return stream_time(value);
  endfunction

  // slots the dma committed, from the write index the ring consumer last read
  function automatic int unsigned mem_committed(int c);
    return committed[c];
  endfunction

  // every register that holds a written or a fixed value reads its reset value; live status is skipped
  localparam int ACCESS_RO = 0;
  localparam int ACCESS_WO = 2;
  localparam int ACCESS_CMD = 5;

  task automatic check_reset_values();
    int carriers[2];
    int checked;
    int eq_words;
    int unmapped;
    carriers = '{0, int'(NUM) - 1};
    checked  = 0;
    eq_words = 0;
    unmapped = 0;
    for (int row = 0; row < nzc_tb_reg_count(); row++) begin
      string name;
      int addr;
      int access;
      int reset;
      int mask;
      int scope;
      name = nzc_tb_reg_name(row);
      foreach (carriers[i]) begin
        logic [31:0] data;
        scope = nzc_tb_reg_row(row, carriers[i], addr, access, reset, mask);
        if (scope == 0 && i != 0) continue;
        if (access == ACCESS_WO || access == ACCESS_CMD) continue;
        if (access == ACCESS_RO && name != "NZC_ID" && name != "NZC_VERSION") continue;

        // the equalizer bank is unmapped in builds without it
        if (nzc_tb_reg_needs_eq(row) != 0 && !NZC_HAS_EQ) begin
          bit err;
          regs.read(addr[NZC_APB_ADDR_W-1:0], data, err);
          unmapped++;
          if (!err)
            nzc_tb_report::error($sformatf(
                                 "regs: %s of carrier %0d is unmapped but read without PSLVERR",
                                 name,
                                 carriers[i]
                                 ));
          continue;
        end

        regs.read_ok(addr[NZC_APB_ADDR_W-1:0], data);
        checked++;
        if (nzc_tb_reg_needs_eq(row) != 0) eq_words++;
        if ((data & mask) != (reset & mask))
          nzc_tb_report::error($sformatf(
                               "regs: %s of carrier %0d reads %h after reset, expected %h",
                               name,
                               carriers[i],
                               data & mask,
                               reset & mask
                               ));
      end
    end
    nzc_tb_report::note($sformatf(
                        "regs: %0d reset values read, %0d of them equalizer words, %0d unmapped equalizer words refused",
                        checked,
                        eq_words,
                        unmapped
                        ));
    if (NZC_HAS_EQ && eq_words == 0) nzc_tb_report::error("regs: no equalizer word read after reset");
    nzc_tb_report::count("reset_values");
  endtask

  // an access in the first cycle after reset must complete like any other
  task automatic first_access();
    logic [31:0] data;
    bit err;
    wait (rst_n === 1'b1);
    regs.read(NZC_APB_ADDR_W'(nzc_tb_reg_addr("NZC_ID", 0)), data, err);
    if (err || data != 32'(nzc_tb_reg_reset("NZC_ID")))
      nzc_tb_report::error($sformatf("reset: first access after reset reads %h err %0d", data, err
                           ));
    else nzc_tb_report::count("first_access");
    nzc_tb_report::note($sformatf("first access after reset: %h err %0d", data, err));
  endtask

  function automatic int unsigned frames_committed();
    int unsigned total;
    total = 0;
    for (int c = 0; c < int'(NUM); c++) if (carrier[c].active) total += committed[c];
    return total;
  endfunction

  // reset of the block while a job runs, a burst is open and a response waits in the memory
  task automatic reset_in_traffic();
    int unsigned searched;
    longint unsigned bursts_at_reset;
    while (cycle < reset_at || frames_committed() == 0) @(posedge clk);
    rings_paused = 1'b1;
    wait (!rings_busy);

    // the state is read between clock edges, where it stands for the next edge
    searched = 0;
    forever begin
      @(negedge clk);
      if (nzc_tb_probe::jobs_running > 0 && mem.aw_queue.size() != 0 && mem.b_queue.size() != 0)
        break;
      if (searched == RESET_SEARCH_LIMIT) begin
        nzc_tb_report::error($sformatf(
                             "reset: no cycle with a job running, a burst open and a response waiting in %0d cycles",
                             searched
                             ));
        break;
      end
      searched++;
    end
    nzc_tb_report::note($sformatf(
                        "reset in traffic at cycle %0d: %0d frames committed, %0d jobs running, %0d bursts open, %0d responses waiting",
                        cycle,
                        frames_committed(),
                        nzc_tb_probe::jobs_running,
                        mem.aw_queue.size(),
                        mem.b_queue.size() + (mem.b_current != null)
                        ));
    nzc_tb_report::count("reset_in_traffic");

    rst_n <= 1'b0;
    nzc_model_reset();
    mem.forget();
    repeat (reset_length) @(posedge clk);
    @(negedge clk) rst_n <= 1'b1;
    @(posedge clk);
    first_access();
    bursts_at_reset = mem.bursts;

    check_reset_values();
    if (irq !== 1'b0) nzc_tb_report::error("reset: irq high with every cause at its reset value");
    if (nzc_tb_report::count_of("first_access") != 2)
      nzc_tb_report::error("reset: the access after the reset was not checked");
    if (nzc_tb_report::count_of("first_beat") != 2)
      nzc_tb_report::error("reset: the first beat after the reset was not checked");
    if (mem.bursts != bursts_at_reset)
      nzc_tb_report::error($sformatf(
                           "reset: %0d bursts after the reset before any carrier started",
                           mem.bursts - bursts_at_reset
                           ));

    for (int c = 0; c < int'(NUM); c++) if (carrier[c].active) start_carrier(c);
    rings_paused = 1'b0;
  endtask

  // ---------------------------------------------------------------------------------------------------
  // fault injection and reconfiguration in traffic

  localparam int unsigned BANK_MF = 0;
  localparam int unsigned BANK_TIMING = 1;
  localparam int unsigned BANK_CARRIER = 3;
  localparam int unsigned BANK_FRAME = 4;
  localparam int unsigned CTX_WORDS_PER_CARRIER = 64;
  localparam int unsigned CTX_STATE_OFFSET = 32;
  localparam int unsigned STATUS_RUNNING = 0;
  localparam int unsigned STATUS_PENDING = 1;
  localparam int unsigned STATUS_DMA_HALTED = 6;
  localparam int unsigned STATUS_CTX_ERROR = 7;
  localparam int unsigned IRQ_CTX_ERROR = 6;
  localparam int unsigned IRQ_DMA_ERROR = 7;
  localparam int unsigned IRQ_OVERFLOW = 8;
  localparam int unsigned FLAG_DISC = 0;
  localparam int unsigned FLAG_UNCHECKED = 3;
  localparam int unsigned FLAG_TRUNCATED = 4;
  localparam int unsigned FLAG_CTX_ERROR = 5;
  localparam int unsigned FLAG_OVERFLOW = 10;
  localparam int unsigned EVENT_LIMIT = 400000;
  localparam int unsigned STOP_SEGMENT = 96;
  localparam int unsigned STOP_GAP_BEATS = 4;
  localparam int unsigned STAT_ROUNDS = 16;

  typedef struct {
    string kind;
    int carrier;
    bit by_job;
    longint unsigned at;
    longint unsigned value;
    bit early;
  } event_t;

  event_t events[$];
  string reference_drop;
  string reference_add;
  logic [31:0] reference_compare;
  bit reference_wanted;

  // per carrier: jobs granted and released since reset, ownership as the context store keeps it
  int unsigned grants_of[NUM];
  int unsigned releases_of[NUM];
  bit owned[NUM];
  int unsigned ctx_reset_jobs[NUM];
  int unsigned overflow_jobs[NUM];
  int unsigned close_jobs[NUM];

  // expectations the events leave for the end of the run
  int unsigned expect_sbe[NUM];
  bit expect_dbe[NUM];
  bit expect_cause[NUM];
  bit expect_ctx_flag[NUM];
  bit expect_ctx_reset[NUM];
  bit expect_lost[NUM];
  bit expect_overflow[NUM];
  bit overflow_record[NUM];
  int unsigned overflow_slot[NUM];
  longint unsigned event_cycle[NUM];
  int writeback_bank[$];
  int writeback_addr[$];
  logic [71:0] writeback_code[$];

  // configuration staged for a carrier, which the model takes when the store flips its copy
  bit cfg_staged[NUM];
  longint staged_word[NUM][CFG_BANKS][16];
  bit staged_used[NUM][CFG_BANKS][16];
  bit flip_taken[NUM];
  bit flip_predicted[NUM];
  logic select_expected[NUM];
  int unsigned flips_predicted;

  // a double-bit error put in a shadow word, which reaches the model when the copy becomes active
  bit shadow_damaged[NUM];
  int shadow_damage_bank[NUM];
  int shadow_damage_word[NUM];
  longint shadow_damage_error[NUM];

  function automatic int split(string text, byte separator, ref string parts[$]);
    int start;
    parts.delete();
    start = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == separator) begin
        parts.push_back(text.substr(start, i - 1));
        start = i + 1;
      end
    end
    return parts.size();
  endfunction

  // +events=kind:carrier:at[:value][:early], at a cycle or, written jN, after the carrier's N-th job
  function automatic void read_event_knobs();
    string text;
    string items[$];
    string fields[$];
    int unsigned first;
    int unsigned second;
    logic [31:0] mask;
    for (int c = 0; c < int'(NUM); c++) carriers_on[c] = 1'b1;
    if ($value$plusargs("carriers_on=%h", mask))
      for (int c = 0; c < int'(NUM); c++) carriers_on[c] = mask[c];
    if ($value$plusargs("frames_skip=%h", mask))
      for (int c = 0; c < int'(NUM); c++) frames_skip[c] = mask[c];
    if ($value$plusargs("disc_framed=%h", mask))
      for (int c = 0; c < int'(NUM); c++) disc_framed[c] = mask[c];
    if (pair("ring", first, second) && first < NUM) ring_slots_set[first] = second;
    start_aligned = pair("start_aligned", aligned_first, aligned_second) && aligned_first < NUM &&
        aligned_second < NUM && aligned_first != aligned_second;
    if ($value$plusargs("events=%s", text)) begin
      void'(split(text, ",", items));
      foreach (items[i]) begin
        event_t item;
        if (split(items[i], ":", fields) < 3) begin
          nzc_tb_report::error($sformatf("event %s is not kind:carrier:at", items[i]));
          continue;
        end
        item.kind = fields[0];
        item.carrier = fields[1].atoi();
        item.by_job = fields[2].len() > 1 && fields[2][0] == "j";
        item.at = item.by_job ? fields[2].substr(1, fields[2].len() - 1).atoi() : fields[2].atoi();
        item.value = fields.size() > 3 ? fields[3].atohex() : 0;
        item.early = fields.size() > 4 && fields[4] == "early";
        if (item.carrier < 0 || item.carrier >= int'(NUM))
          nzc_tb_report::error($sformatf("event %s names no carrier", items[i]));
        else events.push_back(item);
      end
    end
    reference_wanted = $value$plusargs("reference_drop=%s", reference_drop);
    if (!$value$plusargs("reference_add=%s", reference_add)) reference_add = "";
    if (!$value$plusargs("reference_compare=%h", reference_compare)) reference_compare = '0;
  endfunction

  // grants and releases, seen between the clock edges, from the first reset on
  bit reset_seen = 1'b0;

  always @(negedge clk) begin
    if (rst_n !== 1'b1) begin
      reset_seen = 1'b1;
      for (int c = 0; c < int'(NUM); c++) begin
        ctx_reset_jobs[c] = 0;
        overflow_jobs[c] = 0;
        close_jobs[c] = 0;
        grants_of[c] = 0;
        releases_of[c] = 0;
        owned[c] = 1'b0;
        flip_taken[c] = 1'b0;
        flip_predicted[c] = 1'b0;
        select_expected[c] = 1'b0;
      end
    end else if (reset_seen) begin
      bit released[NUM];
      foreach (released[c]) released[c] = 1'b0;
      for (int e = 0; e < int'(NZC_NUM_ENGINES); e++)
      if (dut.engine_sched_release_valid[e]) begin
        released[dut.engine_sched_release_carrier[e]] = 1'b1;
        releases_of[dut.engine_sched_release_carrier[e]]++;
      end

      // the copy select of the last cycle against the flip the context store rule predicted
      for (int c = 0; c < int'(NUM); c++) begin
        if (flip_predicted[c]) begin
          if (events.size() != 0 && ctx_select(c) !== select_expected[c])
            nzc_tb_report::error($sformatf("ctx: carrier %0d did not flip where predicted", c));
          flip_predicted[c] = 1'b0;
        end else if (events.size() != 0 && ctx_select(c) !== select_expected[c])
          nzc_tb_report::error($sformatf("ctx: carrier %0d flipped where no flip was predicted", c));
        select_expected[c] = ctx_select(c);
      end

      // a flip request of a carrier not owned (or released now) flips at the end of this cycle
      for (int c = 0; c < int'(NUM); c++) begin
        if (!dut.regs_ctx_flip[c]) flip_taken[c] = 1'b0;
        else if (!flip_taken[c] && (!owned[c] || released[c]) && dut.ctx_all_ready) begin
          flip_taken[c] = 1'b1;
          flip_predicted[c] = 1'b1;
          flips_predicted++;
          select_expected[c] = !ctx_select(c);
          nzc_model_ctx_flip(c);
          if (cfg_staged[c]) begin
            for (int b = 0; b < int'(CFG_BANKS); b++)
            for (int w = 0; w < 16; w++)
            if (staged_used[c][b][w]) begin
              nzc_model_ctx_cfg(c, b, w, staged_word[c][b][w]);
              staged_used[c][b][w] = 1'b0;
            end
            cfg_staged[c] = 1'b0;
            nzc_tb_report::note($sformatf("model: carrier %0d takes its new configuration", c));
          end
          if (shadow_damaged[c]) begin
            nzc_model_ctx_damage(c, 0, shadow_damage_bank[c], shadow_damage_word[c], shadow_damage_error[c]);
            shadow_damaged[c] = 1'b0;
          end
        end
      end

      for (int c = 0; c < int'(NUM); c++) if (released[c]) owned[c] = 1'b0;
      if (dut.sched_all_grant_valid) begin
        owned[dut.sched_all_grant.carrier] = 1'b1;
        grants_of[dut.sched_all_grant.carrier]++;
      end

      // descriptors that carry the close, context-reset and overflow flags
      for (int e = 0; e < int'(NZC_NUM_ENGINES); e++) begin
        if (dut.buf_engine_job_valid[e]) begin
          if (dut.buf_engine_job[e].flags.close) close_jobs[dut.buf_engine_job[e].carrier]++;
          if (dut.buf_engine_job[e].flags.ctx_reset) ctx_reset_jobs[dut.buf_engine_job[e].carrier]++;
          if (dut.buf_engine_job[e].flags.overflow) begin
            overflow_jobs[dut.buf_engine_job[e].carrier]++;
            // a segment after an overflow starts whole, with its first job at sample H
            if (!dut.buf_engine_job[e].flags.disc ||
                dut.buf_engine_job[e].sample_number != NZC_SAMPLE_NUMBER_W'(NZC_HISTORY))
              nzc_tb_report::error($sformatf("buf: carrier %0d job %0d after an overflow has disc %0d, sample %0d",
                                             dut.buf_engine_job[e].carrier, dut.buf_engine_job[e].seq,
                                             dut.buf_engine_job[e].flags.disc,
                                             dut.buf_engine_job[e].sample_number));
          end
        end
      end
    end
  end

  // records against the discontinuities of their carrier, from the engine entries. a frame is pending from
  // its first LLR entry to its record, and records come in frame order. a disc job that is not an epoch (a
  // stream gap or dropped jobs) closes every pending frame at its closing step, before its first LLR entry;
  // the record of the newest one, the loaded frame whether open or held, carries DISC and, after dropped
  // jobs, OVERFLOW. the older one is the closing slot's, whose check is done, and a frame opened in a disc
  // job carries that job's DISC and OVERFLOW
  typedef struct {
    int unsigned job;
    bit disc;
    bit overflow;
  } pending_frame_t;

  nzc_job_flags_t job_flags[NUM][int unsigned];
  pending_frame_t pending[NUM][$];
  int unsigned current_job[NUM];
  bit job_seen[NUM];
  bit llr_seen[NUM];
  int unsigned closing_pending[NUM];
  int unsigned closing_records[NUM];
  bit record_watch[NUM];
  int unsigned disc_closes[NUM];

  function automatic bit job_disc(int c, int unsigned job);
    return job_flags[c].exists(job) && job_flags[c][job].disc && !job_flags[c][job].epoch;
  endfunction

  function automatic void close_step(int c);
    if (!record_watch[c] || !job_disc(c, current_job[c])) return;
    if (pending[c].size() != 0)
      nzc_tb_report::error($sformatf(
                           "record_disc: carrier %0d job %0d after a discontinuity left %0d frames without a record",
                           c, current_job[c], pending[c].size()));
    if (closing_pending[c] != 0) disc_closes[c]++;
    else if (disc_framed[c])
      nzc_tb_report::error($sformatf(
                           "record_disc: carrier %0d job %0d after a discontinuity found no open or held frame",
                           c, current_job[c]));
  endfunction

  function automatic void record_entry(int c, nzc_out_rec_lo_t record);
    pending_frame_t frame;
    bit loaded;
    nzc_job_flags_t flags;
    if (pending[c].size() == 0) return;
    frame = pending[c].pop_front();
    flags = job_flags[c].exists(current_job[c]) ? job_flags[c][current_job[c]] : '0;
    if (frame.disc && (!record.flags[FLAG_DISC] || (frame.overflow && !record.flags[FLAG_OVERFLOW])))
      nzc_tb_report::error($sformatf(
                           "record_disc: carrier %0d frame %0d opened in job %0d (disc, overflow %0d) has flags %04h",
                           c, record.frame_seq, frame.job, frame.overflow, record.flags));

    // the loaded frame is the newest pending one; a lone record whose check passed is the closing slot's
    loaded = pending[c].size() == 0 &&
        (closing_pending[c] == 1 ? record.flags[FLAG_UNCHECKED] || record.flags[FLAG_TRUNCATED] : 1'b1);
    if (!llr_seen[c] && job_disc(c, current_job[c]) && loaded) begin
      string cause;
      string expected;
      cause = flags.overflow ? "dropped jobs" : "a stream gap";
      expected = flags.overflow ? "DISC and OVERFLOW" : "DISC";
      if (!record.flags[FLAG_DISC] || (flags.overflow && !record.flags[FLAG_OVERFLOW]))
        nzc_tb_report::error($sformatf(
                             "record_disc: carrier %0d job %0d after %s closed frame %0d with flags %04h, %s expected",
                             c, current_job[c], cause, record.frame_seq, record.flags, expected));
      else nzc_tb_report::count("record_disc");
      nzc_tb_report::note($sformatf("record_disc: carrier %0d job %0d (overflow %0d) closed frame %0d, flags %04h",
                                    c, current_job[c], flags.overflow, record.frame_seq, record.flags));
    end
  endfunction

  function automatic void engine_entry(nzc_eng_out_t entry);
    int c;
    c = int'(entry.carrier);
    if (!job_seen[c] || entry.seq != current_job[c]) begin
      if (job_seen[c] && !llr_seen[c]) close_step(c);
      job_seen[c] = 1'b1;
      current_job[c] = 32'(entry.seq);
      llr_seen[c] = 1'b0;
      closing_pending[c] = pending[c].size();
      if (job_flags[c].exists(current_job[c]) && job_flags[c][current_job[c]].ctx_reset) record_watch[c] = 1'b0;
    end
    case (entry.kind)
      NZC_OUT_LLR: begin
        nzc_out_llr_t llr;
        llr = nzc_out_llr_t'(entry.data);
        if (!llr_seen[c]) close_step(c);
        llr_seen[c] = 1'b1;
        if (llr.frame_start) begin
          pending_frame_t frame;
          frame.job = current_job[c];
          frame.disc = job_flags[c].exists(frame.job) && job_flags[c][frame.job].disc;
          frame.overflow = job_flags[c].exists(frame.job) && job_flags[c][frame.job].overflow;
          pending[c].push_back(frame);
        end
      end
      NZC_OUT_REC_LO: begin
        nzc_out_rec_lo_t record;
        record = nzc_out_rec_lo_t'(entry.data);
        // a record built from a damaged state word need not match a frame, so the carrier is left alone
        if (record.flags[FLAG_CTX_ERROR]) record_watch[c] = 1'b0;
        if (record_watch[c]) record_entry(c, record);
      end
      NZC_OUT_JOB_END: if (!llr_seen[c]) begin
        close_step(c);
        llr_seen[c] = 1'b1;
      end
      default: ;
    endcase
  endfunction

  // a carrier named in +disc_framed had a frame open or held at every gap and overflow
  function automatic void check_disc_records();
    for (int c = 0; c < int'(NUM); c++)
    if (disc_framed[c] && disc_closes[c] == 0)
      nzc_tb_report::error($sformatf("record_disc: carrier %0d: no discontinuity closed a frame", c));
    else if (disc_closes[c] != 0)
      nzc_tb_report::note($sformatf("record_disc: carrier %0d: %0d discontinuities closed a frame", c,
                                    disc_closes[c]));
  endfunction

  always @(negedge clk) begin
    if (rst_n !== 1'b1) begin
      for (int c = 0; c < int'(NUM); c++) begin
        job_flags[c].delete();
        pending[c].delete();
        job_seen[c] = 1'b0;
        llr_seen[c] = 1'b0;
        record_watch[c] = 1'b1;
        disc_closes[c] = 0;
      end
    end else begin
      int older;
      for (int e = 0; e < int'(NZC_NUM_ENGINES); e++)
      if (dut.buf_engine_job_valid[e])
        job_flags[dut.buf_engine_job[e].carrier][32'(dut.buf_engine_job[e].seq)] = dut.buf_engine_job[e].flags;

      // one carrier on both engines in a cycle: the entry of the job already seen goes first
      older = 0;
      if (NZC_NUM_ENGINES > 1 && dut.engine_dma_valid[0] && dut.engine_dma_valid[1] &&
          dut.engine_dma_out[0].carrier == dut.engine_dma_out[1].carrier &&
          32'(dut.engine_dma_out[1].seq) == current_job[dut.engine_dma_out[1].carrier])
        older = 1;
      for (int i = 0; i < int'(NZC_NUM_ENGINES); i++) begin
        int e;
        e = (i + older) % int'(NZC_NUM_ENGINES);
        if (dut.engine_dma_valid[e]) engine_entry(dut.engine_dma_out[e]);
      end
    end
  end

  // the context store's internal state, which a synthesized copy of it does not keep by name
  function automatic logic ctx_select(int c);
`ifdef NZC_GATE_CTX
    if (events.size() != 0) nzc_tb_report::error("events need the RTL context store");
    return 1'b0;
`else
    return dut.u_ctx.select_q[c];
`endif
  endfunction

  // code words of the context banks the no-equalizer builds have, bits [38:0] and [71:39]
  function automatic logic [71:0] ctx_peek(int bank, int addr);
`ifdef NZC_GATE_CTX
    nzc_tb_report::error("context faults need the RTL context store");
    return '0;
`else
    logic [77:0] both;
    case (bank)
      0:
      both = {
        dut.u_ctx.g_bank[0].g_present.u_bank.u_ram.g_macro.g_row[0].g_col[1].g_tile.u_macro.mem[addr],
        dut.u_ctx.g_bank[0].g_present.u_bank.u_ram.g_macro.g_row[0].g_col[0].g_tile.u_macro.mem[addr]
      };
      1:
      both = {
        dut.u_ctx.g_bank[1].g_present.u_bank.u_ram.g_macro.g_row[0].g_col[1].g_tile.u_macro.mem[addr],
        dut.u_ctx.g_bank[1].g_present.u_bank.u_ram.g_macro.g_row[0].g_col[0].g_tile.u_macro.mem[addr]
      };
      3:
      both = {
        dut.u_ctx.g_bank[3].g_present.u_bank.u_ram.g_macro.g_row[0].g_col[1].g_tile.u_macro.mem[addr],
        dut.u_ctx.g_bank[3].g_present.u_bank.u_ram.g_macro.g_row[0].g_col[0].g_tile.u_macro.mem[addr]
      };
      default:
      both = {
        dut.u_ctx.g_bank[4].g_present.u_bank.u_ram.g_macro.g_row[0].g_col[1].g_tile.u_macro.mem[addr],
        dut.u_ctx.g_bank[4].g_present.u_bank.u_ram.g_macro.g_row[0].g_col[0].g_tile.u_macro.mem[addr]
      };
    endcase
    return both[71:0];
`endif
  endfunction

  task automatic ctx_poke(int bank, int addr, logic [71:0] code);
`ifdef NZC_GATE_CTX
    nzc_tb_report::error("context faults need the RTL context store");
`else
    case (bank)
      0: begin
        dut.u_ctx.g_bank[0].g_present.u_bank.u_ram.g_macro.g_row[0].g_col[0].g_tile.u_macro.mem[addr]
            = code[38:0];
        dut.u_ctx.g_bank[0].g_present.u_bank.u_ram.g_macro.g_row[0].g_col[1].g_tile.u_macro.mem[addr]
            = 39'(code[71:39]);
      end
      1: begin
        dut.u_ctx.g_bank[1].g_present.u_bank.u_ram.g_macro.g_row[0].g_col[0].g_tile.u_macro.mem[addr]
            = code[38:0];
        dut.u_ctx.g_bank[1].g_present.u_bank.u_ram.g_macro.g_row[0].g_col[1].g_tile.u_macro.mem[addr]
            = 39'(code[71:39]);
      end
      3: begin
        dut.u_ctx.g_bank[3].g_present.u_bank.u_ram.g_macro.g_row[0].g_col[0].g_tile.u_macro.mem[addr]
            = code[38:0];
        dut.u_ctx.g_bank[3].g_present.u_bank.u_ram.g_macro.g_row[0].g_col[1].g_tile.u_macro.mem[addr]
            = 39'(code[71:39]);
      end
      default: begin
        dut.u_ctx.g_bank[4].g_present.u_bank.u_ram.g_macro.g_row[0].g_col[0].g_tile.u_macro.mem[addr]
            = code[38:0];
        dut.u_ctx.g_bank[4].g_present.u_bank.u_ram.g_macro.g_row[0].g_col[1].g_tile.u_macro.mem[addr]
            = 39'(code[71:39]);
      end
    endcase
`endif
  endtask

  // flips code bits of one context word, between clock edges
  task automatic ctx_flip_bits(int bank, int addr, int first, int second, bit keep);
    logic [71:0] code;
    code = ctx_peek(bank, addr);
    if (keep) begin
      writeback_bank.push_back(bank);
      writeback_addr.push_back(addr);
      writeback_code.push_back(code);
    end
    code[first] = !code[first];
    if (second >= 0) code[second] = !code[second];
    ctx_poke(bank, addr, code);
  endtask

  // data bits that flipped code bits change; the check bits above 63 change none
  function automatic longint data_error(int first, int second);
    longint error;
    error = 0;
    if (first < 64) error[first] = 1'b1;
    if (second >= 0 && second < 64) error[second] = 1'b1;
    return error;
  endfunction

  function automatic int active_cfg_addr(int c, int word);
    return c * int'(CTX_WORDS_PER_CARRIER) + (ctx_select(c) ? 16 : 0) + word;
  endfunction

  function automatic int shadow_cfg_addr(int c, int word);
    return c * int'(CTX_WORDS_PER_CARRIER) + (ctx_select(c) ? 0 : 16) + word;
  endfunction

  function automatic int state_addr(int c, int word);
    return c * int'(CTX_WORDS_PER_CARRIER) + int'(CTX_STATE_OFFSET) + word;
  endfunction

  task automatic wait_cycle(longint unsigned at);
    while (cycle < at) @(posedge clk);
  endtask

  // the cycle after a release of the carrier, so the store holds its saved state and no load has begun
  task automatic wait_release(event_t item);
    int unsigned seen;
    if (item.by_job) begin
      while (releases_of[item.carrier] < item.at) @(negedge clk);
      if (releases_of[item.carrier] != item.at || owned[item.carrier])
        nzc_tb_report::error($sformatf("%s: carrier %0d passed job %0d before the injection", item.kind,
                                       item.carrier, item.at));
      return;
    end
    wait_cycle(item.at);
    seen = releases_of[item.carrier];
    while (releases_of[item.carrier] == seen || owned[item.carrier]) @(negedge clk);
  endtask

  task automatic wait_grant(event_t item);
    int unsigned seen;
    wait_cycle(item.at);
    seen = grants_of[item.carrier];
    while (grants_of[item.carrier] == seen) @(negedge clk);
  endtask

  task automatic read_status(int c, output logic [31:0] status);
    read_reg("NZC_C_STATUS", c, status);
  endtask

  // polls a status bit until it has the wanted level
  task automatic wait_status(int c, int unsigned bit_index, bit level, string what);
    logic [31:0] status;
    for (int i = 0; i < int'(EVENT_LIMIT / 100); i++) begin
      read_status(c, status);
      if (status[bit_index] == level) return;
      repeat (100) @(posedge clk);
    end
    nzc_tb_report::error($sformatf("carrier %0d: %s not seen within %0d cycles", c, what, EVENT_LIMIT));
  endtask

  task automatic expect_write(string name, int c, logic [31:0] data, bit refused, string what);
    bit err;
    regs.write(NZC_APB_ADDR_W'(nzc_tb_reg_addr(name, c)), data, err);
    if (err != refused)
      nzc_tb_report::error($sformatf("%s: %s of carrier %0d %s", what, name, c,
                                     refused ? "was taken" : "got PSLVERR"));
    else nzc_tb_report::count("pslverr_rules");
  endtask

  task automatic software_restart(int c);
    ring_hold[c] = 1'b1;
    wait (!rings_busy);
    write_reg("NZC_C_DMA_RD_IDX", c, 32'h0);
    start_carrier(c);
    wait_status(c, STATUS_CTX_ERROR, 1'b0, "CTX_ERROR cleared by START");
    wait_status(c, STATUS_RUNNING, 1'b1, "running after START");
  endtask

  // software's side of a START on a carrier that ran before. rd_idx is set to 0 once the carrier's close job
  // has ended and its bursts have drained, and is left there, because the ring restarts at slot 0 only at a
  // later frame start. The old image is dropped, so the frame check sees only frames of the new START
  task automatic restart_ring(int c);
    ring_hold[c] = 1'b1;
    wait (!rings_busy);
    while (owned[c] || mem.outstanding_of(c) != 0) @(posedge clk);
    mem.forget_range(ring_base[c], ring_base[c] + longint'(ring_slots[c]) * ring_stride[c] * 256 - 1);
    write_reg("NZC_C_DMA_RD_IDX", c, 32'h0);
  endtask

  // the close job a STOP leaves, granted and released
  task automatic wait_close(int c, int unsigned closes, string what);
    for (int i = 0; i < int'(EVENT_LIMIT) && (close_jobs[c] == closes || owned[c]); i++) @(negedge clk);
    if (close_jobs[c] != closes + 1 || owned[c])
      nzc_tb_report::error($sformatf("%s: carrier %0d got %0d close jobs after the STOP", what, c,
                                     close_jobs[c] - closes));
  endtask

  // BUF_DROPPED and BUF_HIGH_WATER of a stopped carrier against the model, and BUF_HIGH_WATER again after a
  // CLEAR, which restarts it from the carrier's occupancy
  task automatic check_buffer_stat(int c, string what);
    logic [31:0] dropped;
    logic [31:0] high_water;
    int model_dropped;
    int model_high_water;
    pause_rings();
    read_reg("NZC_C_BUF_DROPPED", c, dropped);
    read_reg("NZC_C_BUF_HIGH_WATER", c, high_water);
    void'(nzc_model_buf_stat(c, model_dropped, model_high_water));
    if (dropped != 32'(model_dropped) || high_water != 32'(model_high_water))
      nzc_tb_report::error($sformatf("%s: carrier %0d BUF_DROPPED %0d and BUF_HIGH_WATER %0d, model %0d and %0d",
                                     what, c, dropped, high_water, model_dropped, model_high_water));
    nzc_tb_report::note($sformatf("%s: carrier %0d BUF_DROPPED %0d, BUF_HIGH_WATER %0d, model %0d and %0d", what,
                                  c, dropped, high_water, model_dropped, model_high_water));
    write_reg("NZC_CLEAR", 0, 32'h1);
    repeat (4) @(posedge clk);
    read_reg("NZC_C_BUF_HIGH_WATER", c, high_water);
    void'(nzc_model_buf_stat(c, model_dropped, model_high_water));
    if (high_water != 32'(model_high_water))
      nzc_tb_report::error($sformatf("%s: carrier %0d BUF_HIGH_WATER %0d after CLEAR, model %0d", what, c,
                                     high_water, model_high_water));
    else nzc_tb_report::count("buf_stat");
    for (int k = 0; k < int'(NUM); k++) expect_sbe[k] = 0;
    resume_rings();
  endtask

  // one event of the run
  // cycles of the last completed write and of the last setup phase on the APB
  longint unsigned write_done_cycle;
  longint unsigned setup_cycle;

  always @(posedge clk) begin
    if (apb.psel && apb.penable && apb.pready && apb.pwrite) write_done_cycle <= cycle;
    if (apb.psel && !apb.penable) setup_cycle <= cycle;
  end

  // CLEAR with traffic running: the counter the event names is waited for until it is non-zero, and
  // is read in the transfer that follows the CLEAR. clear events of one run must not overlap in time,
  // because each clears the counter the other waits for
  function automatic string clear_counter_name(int unsigned index);
    case (index)
      0: return "NZC_C_JOBS";
      1: return "NZC_SCHED_LONGEST_WAIT";
      2: return "NZC_INGEST_GAP_COUNT";
      3: return "NZC_C_CTX_SBE";
      4: return "NZC_C_DMA_DROPPED";
      default: return "";
    endcase
  endfunction

  task automatic clear_counter(int c, int unsigned index);
    string name;
    string what;
    logic [31:0] previous;
    logic [31:0] cleared;
    name = clear_counter_name(index);
    if (name == "") begin
      nzc_tb_report::error($sformatf("clear: no counter %0d", index));
      return;
    end
    what = name.substr(0, 5) == "NZC_C_" ? $sformatf("%s of carrier %0d", name, c) : name;
    previous = 0;
    for (int i = 0; i < int'(EVENT_LIMIT / 100) && previous == 0; i++) begin
      repeat (100) @(posedge clk);
      read_reg(name, c, previous);
    end
    if (previous == 0) begin
      nzc_tb_report::error($sformatf("clear: %s stays 0", what));
      return;
    end
    pause_rings();
    read_reg(name, c, previous);
    write_reg("NZC_CLEAR", 0, 32'h1);
    read_reg(name, c, cleared);
    resume_rings();
    if (setup_cycle != write_done_cycle + 1)
      nzc_tb_report::error($sformatf("clear: %s read in cycle %0d, CLEAR completed in %0d", what,
                                     setup_cycle, write_done_cycle));
    if (cleared != 0)
      nzc_tb_report::error($sformatf("clear: %s reads %0d in the transfer after CLEAR, %0d before it",
                                     what, cleared, previous));
    else nzc_tb_report::count("clear");
    nzc_tb_report::note($sformatf("clear: %s was %0d", what, previous));
    for (int k = 0; k < int'(NUM); k++) expect_sbe[k] = 0;
  endtask

  task automatic run_event(event_t item);
    int c;
    logic [31:0] status;
    logic [31:0] value;
    c = item.carrier;
    case (item.kind)
      "sbe_state": begin
        wait_release(item);
        ctx_flip_bits(BANK_TIMING, state_addr(c, 0), 9, -1, 1'b0);
        expect_sbe[c]++;
      end
      "sbe_cfg": begin
        wait_release(item);
        ctx_flip_bits(BANK_MF, active_cfg_addr(c, 2), 20, -1, 1'b1);
        expect_sbe[c]++;
      end
      "dbe_state": begin
        wait_release(item);
        ctx_flip_bits(BANK_TIMING, state_addr(c, 0), 3, 40, 1'b0);
        nzc_model_ctx_damage(c, 1, BANK_TIMING, 0, data_error(3, 40));
        expect_dbe[c] = 1'b1;
        expect_cause[c] = 1'b1;
        expect_ctx_flag[c] = 1'b1;
        expect_ctx_reset[c] = 1'b1;
        expect_lost[c] = 1'b1;
        event_cycle[c] = cycle;
      end
      // value: bank in bits [11:8], state word in [7:0]; an error in a CARRIER state word restarts that stage
      // only and loses no context, so it sets no CTX_ERROR cause
      "dbe_word": begin
        int bank;
        int word;
        bank = int'(item.value >> 8);
        word = int'(item.value & 'hff);
        wait_release(item);
        ctx_flip_bits(bank, state_addr(c, word), 3, 40, 1'b0);
        nzc_model_ctx_damage(c, 1, bank, word, data_error(3, 40));
        expect_dbe[c] = 1'b1;
        expect_ctx_reset[c] = 1'b1;
        if (bank != int'(BANK_CARRIER)) begin
          expect_cause[c] = 1'b1;
          expect_lost[c]  = 1'b1;
        end
        // every run that damages a FRAME state word does it in frame lock, so a frame is open
        if (bank == int'(BANK_FRAME)) begin
          expect_ctx_flag[c] = 1'b1;
        end
        event_cycle[c] = cycle;
      end
      "dbe_cfg": begin
        wait_release(item);
        ctx_flip_bits(BANK_MF, active_cfg_addr(c, 2), 1, 33, 1'b0);
        nzc_model_ctx_damage(c, 0, BANK_MF, 2, data_error(1, 33));
        expect_dbe[c] = 1'b1;
        expect_cause[c] = 1'b1;
        expect_lost[c] = 1'b1;
        wait_status(c, STATUS_CTX_ERROR, 1'b1, "CTX_ERROR after a configuration error");
        read_status(c, status);
        if (status[STATUS_RUNNING] || status[STATUS_PENDING])
          nzc_tb_report::error($sformatf("carrier %0d: status %h after a configuration error", c, status));
        repeat (20000) @(posedge clk);
        software_restart(c);
        event_cycle[c] = cycle;
      end
      "dbe_cfg_pending": begin
        wait_grant(item);
        expect_write("NZC_C_CMD", c, 32'(NZC_CMD_UPDATE), 1'b0, "UPDATE in the carrier's own job");
        read_status(c, status);
        if (!status[STATUS_PENDING])
          nzc_tb_report::error($sformatf("carrier %0d: UPDATE not pending during its own job", c));
        expect_write("NZC_C_TUNER_FREQ", c, carrier[c].nco_word, 1'b1, "shadow write while pending");
        ctx_flip_bits(BANK_MF, shadow_cfg_addr(c, 2), 1, 33, 1'b0);
        shadow_damage_bank[c] = int'(BANK_MF);
        shadow_damage_word[c] = 2;
        shadow_damage_error[c] = data_error(1, 33);
        shadow_damaged[c] = 1'b1;
        expect_dbe[c] = 1'b1;
        expect_cause[c] = 1'b1;
        wait_status(c, STATUS_CTX_ERROR, 1'b1, "CTX_ERROR with UPDATE pending");
        read_status(c, status);
        if (status[STATUS_RUNNING] || status[STATUS_PENDING])
          nzc_tb_report::error($sformatf(
                               "carrier %0d: status %h, the pending command was not cancelled", c, status));
        expect_write("NZC_C_TUNER_FREQ", c, carrier[c].nco_word, 1'b0, "shadow write after the cancel");
        repeat (20000) @(posedge clk);
        software_restart(c);
        event_cycle[c] = cycle;
      end
      "ring_full": begin
        int unsigned dropped;
        int unsigned target;
        int unsigned held_at;
        int unsigned last_before;
        int unsigned first_after;
        wait_cycle(item.at);
        target = item.value == 0 ? 2 : int'(item.value);
        ring_hold[c] = 1'b1;
        wait (!rings_busy);
        // with rd held the ring fills at alloc = rd - 1, so the last slot taken before the drops is rd - 2
        held_at = read_index[c];
        last_before = (held_at + ring_slots[c] - 2) % ring_slots[c];
        first_after = (held_at + ring_slots[c] - 1) % ring_slots[c];
        dropped = 0;
        for (int i = 0; i < int'(EVENT_LIMIT / 100) && dropped < target; i++) begin
          repeat (100) @(posedge clk);
          read_reg("NZC_C_DMA_DROPPED", c, value);
          dropped = value;
        end
        if (dropped != target)
          nzc_tb_report::error($sformatf("carrier %0d: %0d frames dropped by the full ring, waited for %0d", c,
                                         dropped, target));
        // software empties the ring right after a drop, far from the next frame start
        read_status(c, status);
        committed[c] += (int'(status[31:16]) - int'(read_index[c]) + int'(ring_slots[c])) % int'(ring_slots[c]);
        read_index[c] = status[31:16];
        write_reg("NZC_C_DMA_RD_IDX", c, read_index[c]);
        check_drop_records(c, last_before, first_after, dropped);
        ring_hold[c] = 1'b0;
        event_cycle[c] = cycle;
      end
      "slverr_llr", "slverr_rec", "decerr_llr", "decerr_rec": begin
        int unsigned halted_at;
        int unsigned slot;
        longint unsigned base;
        longint unsigned errors;
        logic [31:0] dropped;
        logic [31:0] dropped_before;
        wait_cycle(item.at);
        read_reg("NZC_C_DMA_DROPPED", c, dropped_before);
        write_reg("NZC_C_IRQ_ENABLE", c, 32'(1) << IRQ_DMA_ERROR);
        read_status(c, status);
        slot = (int'(status[31:16]) + (item.value == 0 ? 3 : int'(item.value))) % ring_slots[c];
        base = ring_base[c] + longint'(slot) * ring_stride[c] * 256;
        if (item.kind.substr(7, 9) == "llr") base += 256;
        errors = mem.error_responses;
        mem.add_error_once(base, base + 31, item.kind.substr(0, 5) == "slverr" ? NZC_TB_SLVERR : NZC_TB_DECERR);
        for (int i = 0; i < int'(EVENT_LIMIT) && mem.error_responses == errors; i++) @(posedge clk);
        if (item.early) begin
          // restart at once, so the command waits for the carrier's outstanding responses
          nzc_tb_report::note($sformatf("carrier %0d: DMA_RESTART with %0d bursts outstanding", c,
                                        mem.outstanding_of(c)));
          write_reg("NZC_C_CMD", c, 32'(NZC_CMD_DMA_RESTART));
        end
        wait_status(c, STATUS_DMA_HALTED, 1'b1, "DMA halt after an error response");
        read_status(c, status);
        halted_at = status[31:16];
        read_reg("NZC_C_IRQ_RAW", c, value);
        if (!value[IRQ_DMA_ERROR]) nzc_tb_report::error($sformatf("carrier %0d: no DMA_ERROR cause", c));
        if (irq !== 1'b1) nzc_tb_report::error($sformatf("carrier %0d: irq low with DMA_ERROR enabled", c));
        if (!item.early) begin
          repeat (30000) @(posedge clk);
          read_status(c, status);
          if (status[31:16] != halted_at || !status[STATUS_DMA_HALTED])
            nzc_tb_report::error($sformatf("carrier %0d: status %h while halted at slot %0d", c, status,
                                           halted_at));
          while (mem.outstanding_of(c) != 0) @(posedge clk);
        end
        if (!item.early) write_reg("NZC_C_CMD", c, 32'(NZC_CMD_DMA_RESTART));
        write_reg("NZC_C_IRQ_RAW", c, 32'(1) << IRQ_DMA_ERROR);
        write_reg("NZC_C_IRQ_ENABLE", c, 32'h0);
        wait_status(c, STATUS_DMA_HALTED, 1'b0, "restart after DMA_RESTART");
        // frames dropped while halted, all since the last written record, which came before the halt
        read_reg("NZC_C_DMA_DROPPED", c, dropped);
        dropped -= dropped_before;
        if (dropped == 0 && !item.early)
          nzc_tb_report::error($sformatf("carrier %0d: no frame counted as dropped while halted", c));
        check_next_record(c, halted_at, dropped, "the first record after the restart");
        event_cycle[c] = cycle;
      end
      // value 1: the first record flagged DISC after the overflow must carry OVERFLOW as well
      "overflow": begin
        // the model cannot say which sample a full buffer drops, so this carrier is checked by the rules only
        nzc_tb_probe::buf_exempt[c] = 1'b1;
        nzc_tb_probe::engine_exempt[c] = 1'b1;
        expect_overflow[c] = 1'b1;
        overflow_record[c] = item.value == 1;
        wait_cycle(item.at);
        value = 0;
        for (int i = 0; i < int'(EVENT_LIMIT / 100) && value == 0; i++) begin
          repeat (100) @(posedge clk);
          read_reg("NZC_C_BUF_DROPPED", c, value);
        end
        if (value == 0) nzc_tb_report::error($sformatf("carrier %0d: no overflow", c));
        read_status(c, status);
        overflow_slot[c] = 32'(status[31:16]);
        event_cycle[c] = cycle;
      end
      "add": begin
        wait_cycle(item.at);
        if (started[c]) restart_ring(c);
        start_carrier(c);
        wait_status(c, STATUS_PENDING, 1'b0, "START completed");
      end
      // value: hb_count of a START that is stopped as soon as it has completed, before the tuner's first
      // sample, so the STOP finds no record and must leave exactly one job, a close job
      "start_stop": begin
        int unsigned hb_count;
        int unsigned grants;
        int unsigned closes;
        longint unsigned taken;
        wait_cycle(item.at);
        read_status(c, status);
        if (status[STATUS_RUNNING]) nzc_tb_report::error($sformatf("start_stop: carrier %0d is running", c));
        if (started[c]) restart_ring(c);
        grants = grants_of[c];
        closes = close_jobs[c];
        taken  = nzc_tb_probe::buf_taken[c];
        hb_count = carrier[c].hb_count;
        carrier[c].hb_count = int'(item.value);
        start_carrier(c);
        carrier[c].hb_count = hb_count;
        for (int i = 0; i < int'(EVENT_LIMIT); i++) begin
          read_status(c, status);
          if (!status[STATUS_PENDING]) break;
        end
        write_reg("NZC_C_CMD", c, 32'(NZC_CMD_STOP));
        if (nzc_tb_probe::buf_taken[c] != taken)
          nzc_tb_report::error($sformatf("start_stop: carrier %0d took %0d samples before the STOP", c,
                                         nzc_tb_probe::buf_taken[c] - taken));
        wait_close(c, closes, "start_stop");
        if (grants_of[c] != grants + 1)
          nzc_tb_report::error($sformatf("start_stop: carrier %0d was granted %0d jobs, one close job expected",
                                         c, grants_of[c] - grants));
        else nzc_tb_report::count("start_stop");
        event_cycle[c] = cycle;
      end
      // value: the number of rounds. In each, a stream gap is put at a grant of the carrier, and the carrier is stopped
      // STOP_SEGMENT samples into the segment the gap opened, before that job ends. STOP then removes the
      // short record, and the close job of the record before it must free the samples of both. The carrier
      // is started again for the next round, and for good after the last one. Its buffer statistics are
      // compared with the model every STAT_ROUNDS rounds and after the last one
      "stop_rounds": begin
        int unsigned grants;
        int unsigned closes;
        longint unsigned reports;
        longint unsigned breaks;
        longint unsigned taken;
        int unsigned missed;
        wait_cycle(item.at);
        missed = 0;
        for (int round = 0; round < int'(item.value); round++) begin
          if (round != 0) begin
            restart_ring(c);
            write_reg("NZC_C_CMD", c, 32'(NZC_CMD_START));
            wait_status(c, STATUS_PENDING, 1'b0, "START completed");
          end
          grants = grants_of[c];
          for (int i = 0; i < int'(EVENT_LIMIT) && grants_of[c] == grants; i++) @(negedge clk);
          reports = nzc_tb_probe::buf_reports[c];
          breaks  = nzc_tb_probe::buf_breaks[c];
          adc.add_gap(adc.cycle + 1, longint'(STOP_GAP_BEATS));
          for (int i = 0; i < int'(EVENT_LIMIT) && nzc_tb_probe::buf_breaks[c] == breaks; i++) @(posedge clk);
          taken = nzc_tb_probe::buf_taken[c];
          for (int i = 0; i < int'(EVENT_LIMIT) && nzc_tb_probe::buf_taken[c] < taken + longint'(STOP_SEGMENT); i++)
            @(posedge clk);
          closes = close_jobs[c];
          write_reg("NZC_C_CMD", c, 32'(NZC_CMD_STOP));
          if (nzc_tb_probe::buf_reports[c] != reports) missed++;
          wait_close(c, closes, "stop_rounds");
          if ((round + 1) % STAT_ROUNDS == 0 || round + 1 == int'(item.value))
            check_buffer_stat(c, $sformatf("stop_rounds: round %0d", round + 1));
        end
        if (missed != 0)
          nzc_tb_report::error($sformatf("stop_rounds: carrier %0d: the job had ended before the STOP in %0d of %0d rounds",
                                         c, missed, item.value));
        restart_ring(c);
        start_carrier(c);
        wait_status(c, STATUS_PENDING, 1'b0, "START completed");
        event_cycle[c] = cycle;
      end
      "remove": begin
        wait_cycle(item.at);
        write_reg("NZC_C_CMD", c, 32'(NZC_CMD_STOP));
        read_status(c, status);
        if (status[STATUS_RUNNING] || status[STATUS_PENDING])
          nzc_tb_report::error($sformatf("carrier %0d: status %h after STOP", c, status));
      end
      "remove_idle": begin
        // STOP between two jobs of the carrier
        wait_release(item);
        write_reg("NZC_C_CMD", c, 32'(NZC_CMD_STOP));
        read_status(c, status);
        if (status[STATUS_RUNNING] || status[STATUS_PENDING])
          nzc_tb_report::error($sformatf("carrier %0d: status %h after STOP", c, status));
      end
      "retune": begin
        wait_cycle(item.at);
        carrier[c].nco_word = int'(item.value);
        write_reg("NZC_C_TUNER_FREQ", c, carrier[c].nco_word);
        write_reg("NZC_C_CMD", c, 32'(NZC_CMD_RETUNE));
        wait_status(c, STATUS_PENDING, 1'b0, "RETUNE completed");
      end
      "retune_own": begin
        int unsigned wr_before;
        read_status(c, status);
        wait_grant(item);
        write_reg("NZC_C_CMD", c, 32'(NZC_CMD_RETUNE));
        read_status(c, status);
        wr_before = status[31:16];
        if (!status[STATUS_PENDING] || !owned[c])
          nzc_tb_report::error($sformatf("carrier %0d: RETUNE not pending during its own job", c));
        expect_write("NZC_C_CMD", c, 32'(NZC_CMD_STOP), 1'b1, "STOP while RETUNE is pending");
        wait_status(c, STATUS_PENDING, 1'b0, "RETUNE completed");
        check_closing_record(c, wr_before);
        event_cycle[c] = cycle;
      end
      "update_own": begin
        longint word;
        // a new llr scale, which the next job must take whole and the running one must not see
        word = nzc_tb_cfg_word(c, BANK_FRAME, 4);
        word[35:32] = 4'(item.value == 0 ? 3 : item.value);
        regs.write_ok(nzc_tb_ctx_addr(c, BANK_FRAME, 4, 1) [NZC_APB_ADDR_W-1:0], word[63:32]);
        staged_word[c][BANK_FRAME][4] = word;
        staged_used[c][BANK_FRAME][4] = 1'b1;
        cfg_staged[c] = 1'b1;
        wait_grant(item);
        write_reg("NZC_C_CMD", c, 32'(NZC_CMD_UPDATE));
        read_status(c, status);
        if (!status[STATUS_PENDING] || !owned[c])
          nzc_tb_report::error($sformatf("carrier %0d: UPDATE not pending during its own job", c));
        if (!cfg_staged[c])
          nzc_tb_report::error($sformatf("carrier %0d: flipped while its own job ran", c));
        expect_write("NZC_C_CMD", c, 32'(NZC_CMD_UPDATE), 1'b1, "UPDATE while UPDATE is pending");
        expect_write("NZC_C_TUNER_FREQ", c, carrier[c].nco_word, 1'b1, "shadow write while pending");
        wait_status(c, STATUS_PENDING, 1'b0, "UPDATE completed");
        if (cfg_staged[c]) nzc_tb_report::error($sformatf("carrier %0d: UPDATE completed without a flip", c));
        event_cycle[c] = cycle;
      end
      "clear": begin
        wait_cycle(item.at);
        clear_counter(c, int'(item.value));
      end
      default: nzc_tb_report::error($sformatf("unknown event %s", item.kind));
    endcase
    nzc_tb_report::note($sformatf("event %s on carrier %0d done at cycle %0d", item.kind, c, cycle));
    nzc_tb_report::count("events");
  endtask

  // a record's drop count, read from memory once the slot is committed
  task automatic check_next_record(int c, int unsigned slot, int unsigned dropped, string what);
    logic [31:0] status;
    longint unsigned base;
    logic [31:0] count;
    for (int i = 0; i < int'(EVENT_LIMIT / 100); i++) begin
      read_status(c, status);
      if (int'(status[31:16]) != int'(slot)) break;
      repeat (100) @(posedge clk);
    end
    if (int'(status[31:16]) == int'(slot)) begin
      nzc_tb_report::error($sformatf("carrier %0d: %s never committed", c, what));
      return;
    end
    base = ring_base[c] + longint'(slot) * ring_stride[c] * 256;
    for (int b = 0; b < 4; b++) count[8*b+:8] = mem.peek(base + 12 + 64'(b));
    if (count != dropped)
      nzc_tb_report::error($sformatf("carrier %0d: %s counts %0d dropped frames, %0d were dropped", c, what,
                                     count, dropped));
    else nzc_tb_report::count("drop_count");
  endtask

  // A frame dropped before the record of the frame ahead of it arrives is counted in that record, so the
  // drops of a full ring are split between the last slot filled before it and the first slot after it.
  task automatic check_drop_records(int c, int unsigned last_before, int unsigned first_after,
                                    int unsigned dropped);
    logic [31:0] status;
    logic [31:0] count[2];
    int unsigned slots[2];
    int unsigned committed_after;
    slots = '{last_before, first_after};
    committed_after = (first_after + 1) % ring_slots[c];
    for (int i = 0; i < int'(EVENT_LIMIT / 100); i++) begin
      read_status(c, status);
      if (int'(status[31:16]) == int'(committed_after)) break;
      repeat (100) @(posedge clk);
    end
    if (int'(status[31:16]) != int'(committed_after)) begin
      nzc_tb_report::error($sformatf("carrier %0d: the first record after the full ring never committed", c));
      return;
    end
    foreach (slots[k]) begin
      longint unsigned base;
      base = ring_base[c] + longint'(slots[k]) * ring_stride[c] * 256;
      for (int b = 0; b < 4; b++) count[k][8*b+:8] = mem.peek(base + 12 + 64'(b));
    end
    nzc_tb_report::note($sformatf("carrier %0d: drop counts %0d in slot %0d and %0d in slot %0d", c, count[0],
                                  last_before, count[1], first_after));
    if (count[0] + count[1] != dropped || count[1] == 0)
      nzc_tb_report::error($sformatf(
                           "carrier %0d: records around the full ring count %0d and %0d dropped frames, %0d were dropped",
                           c, count[0], count[1], dropped));
    else nzc_tb_report::count("drop_count");
  endtask

  // the held record and the open frame of the old configuration close flagged UNCHECKED or TRUNCATED
  task automatic check_closing_record(int c, int unsigned slot);
    logic [31:0] status;
    int unsigned flagged;
    for (int i = 0; i < int'(EVENT_LIMIT / 100); i++) begin
      read_status(c, status);
      if ((int'(status[31:16]) - int'(slot) + int'(ring_slots[c])) % int'(ring_slots[c]) >= 2) break;
      repeat (100) @(posedge clk);
    end
    flagged = 0;
    for (int k = 0; k < 2; k++) begin
      longint unsigned base;
      logic [15:0] flags;
      base = ring_base[c] + longint'((int'(slot) + k) % int'(ring_slots[c])) * ring_stride[c] * 256;
      flags = {mem.peek(base + 7), mem.peek(base + 6)};
      if (flags[FLAG_UNCHECKED] || flags[FLAG_TRUNCATED]) flagged++;
    end
    if (flagged == 0)
      nzc_tb_report::error($sformatf("carrier %0d: neither record after the command at slot %0d is flagged", c,
                                     slot));
    else nzc_tb_report::count("closing_record");
  endtask

  task automatic start_events();
    foreach (events[i]) begin
      automatic event_t item = events[i];
      fork
        run_event(item);
      join_none
    end
  endtask

  // counts, flags and write-backs the events left behind
  task automatic finish_events();
    logic [31:0] value;
    if (events.size() == 0) return;
    if (nzc_tb_report::count_of("events") != longint'(events.size()))
      nzc_tb_report::error($sformatf("%0d of %0d events completed", nzc_tb_report::count_of("events"),
                                     events.size()));
    for (int c = 0; c < int'(NUM); c++) begin
      if (!started[c]) continue;
      read_reg("NZC_C_CTX_SBE", c, value);
      if (value != expect_sbe[c])
        nzc_tb_report::error($sformatf("carrier %0d: CTX_SBE %0d, %0d errors injected", c, value, expect_sbe[c]));
      read_reg("NZC_C_CTX_DBE", c, value);
      if ((value != 0) != expect_dbe[c])
        nzc_tb_report::error($sformatf("carrier %0d: CTX_DBE %0d, expected %s", c, value,
                                       expect_dbe[c] ? "some" : "none"));
      read_reg("NZC_C_IRQ_RAW", c, value);
      if (value[IRQ_CTX_ERROR] != expect_cause[c])
        nzc_tb_report::error($sformatf("carrier %0d: IRQ_RAW %h, CTX_ERROR cause expected %0d", c, value,
                                       expect_cause[c]));
      read_status(c, value);
      if (expect_ctx_reset[c] && !expect_overflow[c] && (!value[STATUS_RUNNING] || value[STATUS_CTX_ERROR]))
        nzc_tb_report::error($sformatf("carrier %0d: status %h after a state error", c, value));
      if (expect_ctx_reset[c] && ctx_reset_jobs[c] == 0)
        nzc_tb_report::error($sformatf("carrier %0d: no job flagged ctx_reset after the state error", c));
      if (!expect_ctx_reset[c] && !expect_dbe[c] && ctx_reset_jobs[c] != 0)
        nzc_tb_report::error($sformatf("carrier %0d: %0d jobs flagged ctx_reset", c, ctx_reset_jobs[c]));
      if (expect_ctx_flag[c] && !record_flagged(c, FLAG_CTX_ERROR))
        nzc_tb_report::error($sformatf("carrier %0d: no record flagged CTX_ERROR", c));
      if (expect_lost[c] && nzc_model_engine_lost_jobs(c) == 0)
        nzc_tb_report::error($sformatf("carrier %0d: the engine model lost no job after the error", c));
      else if (nzc_model_engine_lost_jobs(c) != 0)
        nzc_tb_report::note($sformatf("carrier %0d: jobs with a lost context compared with the model: %0d", c,
                                      nzc_model_engine_lost_jobs(c)));
      if (!expect_overflow[c]) begin
        read_reg("NZC_C_BUF_DROPPED", c, value);
        if (value != 0) nzc_tb_report::error($sformatf("carrier %0d: %0d overflow events", c, value));
      end else begin
        read_reg("NZC_C_IRQ_RAW", c, value);
        if (!value[IRQ_OVERFLOW]) nzc_tb_report::error($sformatf("carrier %0d: no OVERFLOW cause", c));
        read_reg("NZC_C_BUF_DROPPED", c, value);
        if (value == 0 || overflow_jobs[c] == 0 ||
            (!overflow_record[c] && (!record_flagged(c, FLAG_OVERFLOW) || !record_flagged(c, FLAG_DISC))))
          nzc_tb_report::error($sformatf(
                               "carrier %0d: overflow events %0d, %0d jobs flagged, OVERFLOW record %0d",
                               c, value, overflow_jobs[c], record_flagged(c, FLAG_OVERFLOW)));
      end
      if (overflow_record[c]) check_overflow_record(c);
    end
    foreach (writeback_addr[i]) begin
      if (ctx_peek(writeback_bank[i], writeback_addr[i]) !== writeback_code[i])
        nzc_tb_report::error($sformatf("ctx: bank %0d word %0d not written back after a corrected error",
                                       writeback_bank[i], writeback_addr[i]));
      else nzc_tb_report::count("writeback");
    end
  endtask

  // records from the write index seen at the overflow on, in ring order
  function automatic void check_overflow_record(int c);
    for (int k = 0; k < int'(ring_slots[c]); k++) begin
      int unsigned slot;
      longint unsigned base;
      logic [15:0] flags;
      slot = (overflow_slot[c] + k) % ring_slots[c];
      base = ring_base[c] + longint'(slot) * ring_stride[c] * 256;
      if (!mem.written(base + 6)) break;
      flags = {mem.peek(base + 7), mem.peek(base + 6)};
      if (!flags[FLAG_DISC]) continue;
      if (!flags[FLAG_OVERFLOW])
        nzc_tb_report::error($sformatf(
                             "overflow: carrier %0d slot %0d, the first record flagged DISC after the overflow, has flags %04h without OVERFLOW",
                             c, slot, flags));
      else nzc_tb_report::count("overflow_record");
      return;
    end
    nzc_tb_report::error($sformatf("overflow: carrier %0d wrote no record flagged DISC from slot %0d on", c,
                                   overflow_slot[c]));
  endfunction

  // any committed or written record of the carrier with the flag
  function automatic bit record_flagged(int c, int unsigned flag);
    for (int s = 0; s < int'(ring_slots[c]); s++) begin
      longint unsigned base;
      logic [15:0] flags;
      base = ring_base[c] + longint'(s) * ring_stride[c] * 256;
      if (!mem.written(base + 6)) continue;
      flags = {mem.peek(base + 7), mem.peek(base + 6)};
      if (flags[flag]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // written bytes of one slot in hex, up to the first byte not written
  function automatic string slot_hex(longint unsigned base, longint unsigned slot_bytes);
    string line;
    logic [63:0] stamp;
    stamp = record_timestamp(base);
    line  = "";
    for (longint unsigned b = 0; b < slot_bytes; b++) begin
      byte unsigned value;
      if (!mem.written(base + b)) break;
      value = mem.peek(base + b);
      if (b >= RECORD_TS_OFFSET && b < RECORD_TS_OFFSET + 8)
        value = stamp[8*int'(b-RECORD_TS_OFFSET)+:8];
      line = {line, $sformatf("%02x", value)};
    end
    return line;
  endfunction

  // every written slot of every started carrier, record timestamps in the stream's time base
  function automatic void write_image(string path);
    int fd;
    fd = $fopen(path, "w");
    for (int c = 0; c < int'(NUM); c++) begin
      longint unsigned slot_bytes;
      if (!started[c]) continue;
      slot_bytes = longint'(ring_stride[c]) * 256;
      for (int s = 0; s < int'(ring_slots[c]); s++) begin
        longint unsigned base;
        base = ring_base[c] + longint'(s) * slot_bytes;
        if (!mem.written(base)) continue;
        $fdisplay(fd, "%0d %0d %s", c, s, slot_hex(base, slot_bytes));
      end
    end
    $fclose(fd);
  endfunction

  function automatic bit read_image(string path, ref string slots[string]);
    int fd;
    string line;
    int c;
    int s;
    string data;
    fd = $fopen(path, "r");
    if (fd == 0) return 1'b0;
    while ($fgets(line, fd) != 0) begin
      if ($sscanf(line, "%d %d %s", c, s, data) == 3) slots[$sformatf("%0d %0d", c, s)] = data;
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  // this simulation again as run <run><suffix>, without the plusargs named in drop and with those of add
  function automatic int rerun(string suffix, string drop, string add, string log);
    int fd;
    int ch;
    string arg;
    string args[$];
    string dropped[$];
    string added[$];
    string command;
    fd = $fopen("/proc/self/cmdline", "r");
    if (fd == 0) return -1;
    arg = "";
    forever begin
      ch = $fgetc(fd);
      if (ch == -1 || ch == 0) begin
        if (arg.len() != 0) args.push_back(arg);
        arg = "";
        if (ch == -1) break;
      end else arg = {arg, string'(byte'(ch))};
    end
    $fclose(fd);
    void'(split(drop, ",", dropped));
    dropped.push_back("reference_drop");
    dropped.push_back("reference_add");
    dropped.push_back("reference_compare");
    command = "";
    foreach (args[i]) begin
      bit skip;
      skip = 1'b0;
      foreach (dropped[d]) begin
        string name;
        name = {"+", dropped[d]};
        if (dropped[d].len() != 0 && args[i].len() >= name.len() &&
            args[i].substr(0, name.len() - 1) == name &&
            (args[i].len() == name.len() || args[i][name.len()] == "="))
          skip = 1'b1;
      end
      if (skip && i != 0) continue;
      if (args[i].len() > 5 && args[i].substr(0, 4) == "+run=") command = {command, " ", args[i], suffix};
      else command = {command, " ", args[i]};
    end
    void'(split(add, ",", added));
    foreach (added[i]) if (added[i].len() != 0) command = {command, " ", added[i]};
    command = {command, " > ", log, " 2>&1"};
    return $system(command.substr(1, command.len() - 1));
  endfunction

  function automatic bit log_passed(string path, string name);
    int fd;
    string line;
    string verdict;
    string seen;
    bit passed;
    passed = 1'b0;
    fd = $fopen(path, "r");
    if (fd == 0) return 1'b0;
    while ($fgets(line, fd) != 0) begin
      if ($sscanf(line, "NZC_RESULT %s %s", verdict, seen) == 2 && verdict == "PASS" && seen == name)
        passed = 1'b1;
    end
    $fclose(fd);
    return passed;
  endfunction

  // the same run without the change, whose ring images must equal this run's on the compared carriers
  function automatic void compare_reference();
    string mine_path;
    string theirs_path;
    string log_path;
    string mine[string];
    string theirs[string];
    int status;
    int unsigned compared;
    mine_path = join_path(out_dir, {run_name, ".image"});
    if ($test$plusargs("write_image")) write_image(mine_path);
    if (!reference_wanted) return;
    write_image(mine_path);
    log_path = join_path(out_dir, "reference.log");
    nzc_tb_report::note($sformatf("reference run without %s, with %s, log %s", reference_drop, reference_add,
                                  log_path));
    status = rerun("_reference", reference_drop, {reference_add, ",+write_image"}, log_path);
    // the images are compared even when the reference run failed a check of its own
    if (status != 0 || !log_passed(log_path, {run_name, "_reference"}))
      nzc_tb_report::error($sformatf("reference run failed (%0d), see %s", status, log_path));
    theirs_path = join_path(join_path(nzc_model_getenv("NZC_BUILD") == "" ? "." : nzc_model_getenv("NZC_BUILD"),
                                      {run_name, "_reference"}), {run_name, "_reference.image"});
    if (!read_image(mine_path, mine) || !read_image(theirs_path, theirs)) begin
      nzc_tb_report::error($sformatf("cannot read the images %s and %s", mine_path, theirs_path));
      return;
    end
    compared = 0;
    for (int c = 0; c < int'(NUM); c++) begin
      int unsigned slots;
      if (!reference_compare[c]) continue;
      slots = 0;
      foreach (theirs[key]) begin
        int kc;
        int ks;
        void'($sscanf(key, "%d %d", kc, ks));
        if (kc != c) continue;
        slots++;
        if (!mine.exists(key)) nzc_tb_report::error($sformatf("image: carrier %0d slot %0d missing", c, ks));
        else if (mine[key] != theirs[key])
          nzc_tb_report::error($sformatf("image: carrier %0d slot %0d differs from the reference run", c, ks));
      end
      foreach (mine[key]) begin
        int kc;
        int ks;
        void'($sscanf(key, "%d %d", kc, ks));
        if (kc == c && !theirs.exists(key))
          nzc_tb_report::error($sformatf("image: carrier %0d slot %0d not in the reference run", c, ks));
      end
      if (slots == 0) nzc_tb_report::error($sformatf("image: carrier %0d wrote nothing to compare", c));
      compared += slots;
    end
    nzc_tb_report::note($sformatf("image: %0d slots equal to the reference run", compared));
    nzc_tb_report::count("reference");
  endfunction

  // payload symbol errors of one carrier against the reference run, which has its equalizer off
  function automatic void check_equalizer();
    string command;
    string theirs_path;
    int unsigned carrier_index;
    int status;
    if (!reference_wanted || !$value$plusargs("eq_compare=%d", carrier_index)) return;
    theirs_path = join_path(join_path(nzc_model_getenv("NZC_BUILD") == "" ? "." : nzc_model_getenv("NZC_BUILD"),
                                      {run_name, "_reference"}), {run_name, "_reference.image"});
    command = $sformatf(
        "python3 %s/dv/gen/nzc_eq_compare.py %s %s --out %s --run %s --carrier %0d",
        root,
        join_path(out_dir, {run_name, ".image"}),
        theirs_path,
        out_dir,
        run_name,
        carrier_index
    );
    status = $system(command);
    if (status != 0)
      nzc_tb_report::error($sformatf("equalizer: comparison failed (%0d): %s", status, command));
    else nzc_tb_report::count("equalizer");
  endfunction

  // PSLVERR and pending rules of the commands, from the first cycle after each reset
  task automatic reset_pulse(int unsigned length);
    @(negedge clk) rst_n <= 1'b0;
    nzc_model_reset();
    repeat (length) @(posedge clk);
    @(negedge clk) rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic wait_not_pending(int c, string what);
    wait_status(c, STATUS_PENDING, 1'b0, what);
  endtask

  task automatic command_rules();
    logic [31:0] status;
    logic [31:0] data;
    bit err;
    bit oqpsk_refused;

    mem.exp_cache = 4'(nzc_tb_reg_reset("NZC_AXI_CFG") & 'hf);
    mem.exp_prot  = 3'((nzc_tb_reg_reset("NZC_AXI_CFG") >> 4) & 'h7);
    // first cycle after the power-on reset: STOP is taken
    expect_write("NZC_C_CMD", 0, 32'(NZC_CMD_STOP), 1'b0, "STOP in the first cycle after reset");
    read_status(0, status);
    if (status[STATUS_RUNNING] || status[STATUS_PENDING])
      nzc_tb_report::error($sformatf("STOP after reset leaves status %h", status));

    // RETUNE pends until the store has swept and flipped; everything else on the carrier is refused
    expect_write("NZC_C_CMD", 1, 32'(NZC_CMD_RETUNE), 1'b0, "RETUNE right after reset");
    read_status(1, status);
    if (!status[STATUS_PENDING]) nzc_tb_report::error("RETUNE right after reset is not pending");
    expect_write("NZC_C_CMD", 1, 32'(NZC_CMD_UPDATE), 1'b1, "UPDATE while RETUNE is pending");
    expect_write("NZC_C_CMD", 1, 32'(NZC_CMD_STOP), 1'b1, "STOP while RETUNE is pending");
    expect_write("NZC_C_CMD", 1, 32'(NZC_CMD_START), 1'b1, "START while RETUNE is pending");
    expect_write("NZC_C_CMD", 1, 32'(NZC_CMD_DMA_RESTART), 1'b1, "DMA_RESTART while RETUNE is pending");
    expect_write("NZC_C_TUNER_FREQ", 1, 32'h1234_5678, 1'b1, "shadow write while pending");
    regs.read(NZC_APB_ADDR_W'(nzc_tb_reg_addr("NZC_C_TUNER_FREQ", 1)), data, err);
    if (err || data != 32'h0) nzc_tb_report::error($sformatf("TUNER_FREQ reads %h err %0d while pending", data, err));
    expect_write("NZC_C_CMD", 2, 32'(NZC_CMD_START), 1'b1, "START with a ring of no slots");
    expect_write("NZC_C_CMD", 2, 32'h6, 1'b1, "command code 6");
    expect_write("NZC_C_CMD", 3, 32'(NZC_CMD_UPDATE), 1'b0, "UPDATE right after reset");
    wait_not_pending(1, "RETUNE after reset completed");
    wait_not_pending(3, "UPDATE after reset completed");
    expect_write("NZC_C_TUNER_FREQ", 1, 32'h1234_5678, 1'b0, "shadow write after the command");

    // a reset in the middle, then RETUNE, UPDATE and START each in the first cycle after a reset
    reset_pulse(5);
    expect_write("NZC_C_CMD", 4, 32'(NZC_CMD_RETUNE), 1'b0, "RETUNE in the first cycle after reset");
    expect_write("NZC_C_CMD", 4, 32'(NZC_CMD_RETUNE), 1'b1, "RETUNE while RETUNE is pending");
    wait_not_pending(4, "RETUNE after reset completed");
    reset_pulse(5);
    expect_write("NZC_C_CMD", 5, 32'(NZC_CMD_UPDATE), 1'b0, "UPDATE in the first cycle after reset");
    expect_write("NZC_C_CMD", 5, 32'(NZC_CMD_STOP), 1'b1, "STOP while UPDATE is pending");
    wait_not_pending(5, "UPDATE after reset completed");
    reset_pulse(5);
    expect_write("NZC_C_CMD", 6, 32'(NZC_CMD_START), 1'b1, "START in the first cycle after reset, no ring");
    reset_pulse(5);
    expect_write("NZC_C_CMD", 7, 32'(NZC_CMD_DMA_RESTART), 1'b0, "DMA_RESTART in the first cycle after reset");

    // a START that is taken, then STOP once it has completed
    write_reg("NZC_C_DMA_BASE_HI", 7, 32'h20);
    write_reg("NZC_C_DMA_RING", 7, 32'(4) | (32'(1) << 16));
    expect_write("NZC_C_CMD", 7, 32'(NZC_CMD_START), 1'b0, "START with a ring");
    expect_write("NZC_C_CMD", 7, 32'(NZC_CMD_STOP), 1'b1, "STOP while START is pending");
    wait_not_pending(7, "START completed");
    read_status(7, status);
    if (!status[STATUS_RUNNING]) nzc_tb_report::error($sformatf("carrier 7 not running after START: %h", status));
    expect_write("NZC_C_CMD", 7, 32'(NZC_CMD_STOP), 1'b0, "STOP of a running carrier");

    // OQPSK is refused by START, RETUNE and UPDATE in a build without it
    oqpsk_refused = !NZC_HAS_OQPSK;
    write_reg("NZC_C_DMA_BASE_HI", 8, 32'h30);
    write_reg("NZC_C_DMA_RING", 8, 32'(4) | (32'(1) << 16));
    regs.write_ok(NZC_APB_ADDR_W'(nzc_tb_mod_addr(8)), 32'(2));
    expect_write("NZC_C_CMD", 8, 32'(NZC_CMD_START), oqpsk_refused, "START of an OQPSK carrier");
    if (!oqpsk_refused) wait_not_pending(8, "START of an OQPSK carrier completed");
    expect_write("NZC_C_CMD", 8, 32'(NZC_CMD_RETUNE), oqpsk_refused, "RETUNE of an OQPSK carrier");
    if (!oqpsk_refused) wait_not_pending(8, "RETUNE of an OQPSK carrier completed");
    expect_write("NZC_C_CMD", 8, 32'(NZC_CMD_UPDATE), oqpsk_refused, "UPDATE of an OQPSK carrier");
    if (!oqpsk_refused) wait_not_pending(8, "UPDATE of an OQPSK carrier completed");
    read_status(8, status);
    if (status[STATUS_RUNNING] == oqpsk_refused || status[STATUS_PENDING])
      nzc_tb_report::error($sformatf("OQPSK carrier status %h in a build with NZC_HAS_OQPSK %0d", status,
                                     NZC_HAS_OQPSK));
    regs.write_ok(NZC_APB_ADDR_W'(nzc_tb_mod_addr(8)), 32'(1));
    if (!oqpsk_refused) expect_write("NZC_C_CMD", 8, 32'(NZC_CMD_STOP), 1'b0, "STOP of a running carrier");
    else expect_write("NZC_C_CMD", 8, 32'(NZC_CMD_START), 1'b0, "START of the carrier set back to QPSK");
    nzc_tb_report::note($sformatf("commands: %0d register rules checked", nzc_tb_report::count_of("pslverr_rules")));
  endtask

  // register reads between the ring consumer's passes, one reader at a time
  semaphore apb_lock = new(1);

  task automatic pause_rings();
    apb_lock.get(1);
    rings_paused = 1'b1;
    wait (!rings_busy);
  endtask

  function automatic void resume_rings();
    rings_paused = 1'b0;
    apb_lock.put(1);
  endfunction

  // full load: nothing dropped, nothing late, occupancy over a complete window
  localparam int unsigned OCCUPANCY_PERCENT = 90;
  localparam int unsigned STREAM_END_MARGIN = 64;
  longint unsigned beats_lost_at_start;
  logic [31:0] stream_gaps;
  logic [31:0] stream_causes;
  bit stream_read;

  task automatic read_before_stream_end();
    stream_read = 1'b0;
    if (stream_cycles <= STREAM_END_MARGIN) return;
    while (adc.cycle + STREAM_END_MARGIN < stream_cycles) @(posedge clk);
    pause_rings();
    read_reg("NZC_INGEST_GAP_COUNT", 0, stream_gaps);
    read_reg("NZC_IRQ_RAW", 0, stream_causes);
    resume_rings();
    stream_read = 1'b1;
  endtask

  task automatic check_load();
    logic [31:0] value;
    logic [31:0] window;
    logic [31:0] busy[NZC_NUM_ENGINES];
    logic [63:0] busy_sum;
    int unsigned high_water;
    int unsigned water_carrier;
    string engine_name[NZC_NUM_ENGINES];
    pause_rings();
    // beats offered in the release cycles of reset are the only ones allowed to be lost
    if (adc.beats_lost != beats_lost_at_start)
      nzc_tb_report::error($sformatf(
                           "load: %0d input beats lost after the first ready cycle",
                           adc.beats_lost - beats_lost_at_start
                           ));
    // the end of the stimulus is itself a stream gap, so these were read before it
    if (!stream_read) nzc_tb_report::error("load: gap count not read before the end of the stream");
    if (stream_gaps != 0) nzc_tb_report::error($sformatf("load: %0d stream gaps counted", stream_gaps));
    if (stream_causes != 0)
      nzc_tb_report::error($sformatf("load: global interrupt causes %h", stream_causes));
    read_reg("NZC_SCHED_LATE_GRANTS", 0, value);
    if (value != 0) nzc_tb_report::error($sformatf("load: %0d late grants", value));
    high_water = 0;
    water_carrier = 0;
    for (int c = 0; c < int'(NUM); c++) begin
      if (!carrier[c].active) continue;
      read_reg("NZC_C_BUF_DROPPED", c, value);
      if (value != 0)
        nzc_tb_report::error($sformatf("load: carrier %0d dropped %0d jobs by overflow", c, value));
      read_reg("NZC_C_DMA_DROPPED", c, value);
      if (value != 0)
        nzc_tb_report::error($sformatf("load: carrier %0d dropped %0d frames", c, value));
      read_reg("NZC_C_IRQ_RAW", c, value);
      if ((value & 32'(1 << 8)) != 0)
        nzc_tb_report::error($sformatf("load: carrier %0d OVERFLOW cause set", c));
      read_reg("NZC_C_BUF_HIGH_WATER", c, value);
      if (value > high_water) begin
        high_water = value;
        water_carrier = c;
      end
      read_reg("NZC_C_JOBS", c, value);
      if (value == 0 && $test$plusargs("all_granted"))
        nzc_tb_report::error($sformatf("load: carrier %0d was never granted", c));
    end
    read_reg("NZC_SCHED_LONGEST_WAIT", 0, value);
    nzc_tb_report::note($sformatf(
                        "load: longest wait %0d cycles, buffer high-water mark %0d samples (carrier %0d)",
                        value,
                        high_water,
                        water_carrier
                        ));
    read_reg("NZC_SCHED_LONG_JOBS", 0, value);
    nzc_tb_report::note($sformatf("load: %0d jobs past 576 cycles", value));

    engine_name = '{"NZC_SCHED_BUSY0", "NZC_SCHED_BUSY1"};
    read_reg("NZC_SCHED_WINDOW_COUNT", 0, window);
    if (window == 0) begin
      if ($test$plusargs("occupancy"))
        nzc_tb_report::error("load: no occupancy window completed");
      else nzc_tb_report::note("load: no occupancy window completed in this run");
    end else begin
      busy_sum = '0;
      for (int e = 0; e < int'(NZC_NUM_ENGINES); e++) begin
        read_reg(engine_name[e], 0, busy[e]);
        nzc_tb_report::note($sformatf(
                            "load: engine %0d busy %0d of %0d cycles, occupancy %0.3f%%",
                            e,
                            busy[e],
                            window,
                            100.0 * real'(busy[e]) / real'(window)
                            ));
        busy_sum += 64'(busy[e]);
      end

      // the budget bounds the pair, and engine 0 carries more because it is taken when both are free
      nzc_tb_report::note($sformatf("load: engines busy %0d of %0d cycles, occupancy %0.3f%%", busy_sum,
                                    64'(window) * NZC_NUM_ENGINES,
                                    100.0 * real'(busy_sum) / (real'(window) * NZC_NUM_ENGINES)));
      if (busy_sum * 100 > 64'(window) * NZC_NUM_ENGINES * OCCUPANCY_PERCENT)
        nzc_tb_report::error($sformatf("load: engine occupancy above %0d%%", OCCUPANCY_PERCENT));
      nzc_tb_report::count("occupancy");
    end
    nzc_tb_report::count("load");
    resume_rings();
  endtask

  // status and interrupt causes of the watched carriers, logged on every change against the stream beat
  localparam logic [31:0] WATCH_CAUSES = 32'h03e;
  localparam int unsigned WATCH_PERIOD = 256;

  int watch_fd;
  bit watched[NUM];

  function automatic bit parse_watch();
    string text;
    int index;
    if (!$value$plusargs("watch=%s", text)) return 1'b0;
    index = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == ",") begin
        if (index >= 0 && index < int'(NUM)) watched[index] = 1'b1;
        index = 0;
      end else index = index * 10 + int'(text[i]) - int'("0");
    end
    return 1'b1;
  endfunction

  task automatic watch_carriers();
    logic [31:0] status[NUM];
    logic [31:0] last[NUM];
    logic [31:0] raw;
    bit line_high;
    watch_fd = $fopen(join_path(out_dir, {run_name, ".events"}), "w");
    foreach (adc.gap_start[i]) $fdisplay(watch_fd, "gap %0d %0d", adc.gap_start[i], adc.gap_length[i]);
    nzc_tb_probe::log_jobs = 1'b1;
    pause_rings();
    for (int c = 0; c < int'(NUM); c++) begin
      last[c] = '1;
      if (watched[c]) write_reg("NZC_C_IRQ_ENABLE", c, WATCH_CAUSES);
    end
    resume_rings();
    forever begin
      repeat (WATCH_PERIOD) @(posedge clk);
      pause_rings();
      for (int c = 0; c < int'(NUM); c++) begin
        if (!watched[c]) continue;
        read_reg("NZC_C_STATUS", c, status[c]);
        read_reg("NZC_C_IRQ_RAW", c, raw);
        raw &= WATCH_CAUSES;
        line_high = irq;
        if (raw != 0) begin
          // an enabled cause must hold the interrupt line until it is cleared
          if (line_high !== 1'b1)
            nzc_tb_report::error($sformatf("events: carrier %0d cause %h set with irq low", c, raw));
          write_reg("NZC_C_IRQ_RAW", c, raw);
        end
        if (raw != 0 || status[c][15:0] != last[c][15:0])
          $fdisplay(watch_fd, "beat %0d carrier %0d status %08h irq %08h", adc.cycle, c, status[c], raw);
        last[c] = status[c];
      end
      resume_rings();

      // stamp of each job's position 0, in the time base of the frame records
      while (nzc_tb_probe::granted.size() != 0) begin
        nzc_job_t job;
        longint stamp;
        job = nzc_tb_probe::granted.pop_front();
        if (!watched[job.carrier] || job.flags.close) continue;
        stamp = longint'(stream_time(job.base_ts + ((64'(job.sample_number) +
            64'(nzc_tb_cfg_ts_offset(int'(job.carrier)))) << (job.hb_count + 2))));
        $fdisplay(watch_fd, "job carrier %0d seq %0d disc %0d stamp %0d", job.carrier, job.seq,
                  job.flags.disc, stamp);
      end
      $fflush(watch_fd);
    end
  endtask

  // loss of signal, reacquisition, phase steps and timing unlock against the scenario's events
  function automatic void check_events();
    string image;
    string command;
    string limits;
    int status;
    if (watch_fd == 0) return;
    $fflush(watch_fd);
    if (!$value$plusargs("event_limits=%s", limits)) limits = "";
    foreach (limits[i]) if (limits[i] == ",") limits[i] = " ";
    image = write_rings();
    command = $sformatf(
        "python3 %s/dv/gen/nzc_events.py %s --events %s --out %s --run %s %s",
        root,
        image,
        join_path(out_dir, {run_name, ".events"}),
        out_dir,
        run_name,
        limits
    );
    status = $system(command);
    if (status != 0)
      nzc_tb_report::error($sformatf("events: check failed (%0d): %s", status, command));
    else nzc_tb_report::count("events");
  endfunction

  // cover points a run names on its command line must have been hit
  function automatic void check_required();
    string text;
    string name;
    if (!$value$plusargs("require=%s", text)) return;
    text = {text, ","};
    name = "";
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] != ",") begin
        name = {name, string'(text[i])};
        continue;
      end
      if (name == "") continue;
      if (nzc_tb_report::count_of(name) == 0)
        nzc_tb_report::error($sformatf("cover: %s never hit", name));
      else nzc_tb_report::note($sformatf("cover: %s hit %0d times", name, nzc_tb_report::count_of(name)));
      name = "";
    end
  endfunction

  // hard decisions from the LLR signs against the transmitted labels, and the loss against theory
  function automatic void check_ser();
    string image;
    string command;
    string limit;
    int unsigned min_symbols;
    int status;
    if (!$value$plusargs("ser=%d", min_symbols)) return;
    if (!$value$plusargs("ser_limit=%s", limit)) limit = "0.3";
    image = write_rings();
    command = $sformatf(
        "python3 %s/dv/gen/nzc_theory.py rings %s --out %s --run %s --min-symbols %0d --limit-db %s",
        root,
        image,
        out_dir,
        run_name,
        min_symbols,
        limit
    );
    status = $system(command);
    if (status != 0)
      nzc_tb_report::error($sformatf("ser: symbol error rate check failed (%0d): %s", status, command));
    else nzc_tb_report::count("ser");
  endfunction

  // +clear_check: once the stream has drained, CLEAR is written and JOBS of the first started carrier is read
  // in the next transfer, whose setup cycle follows the write's PREADY cycle (Registers, Timing). Every other
  // statistics counter is read after it.
  localparam int unsigned CLEAR_STATS = 1;
  localparam string CARRIER_COUNTERS[5] = '{"NZC_C_JOBS", "NZC_C_BUF_DROPPED", "NZC_C_DMA_DROPPED",
                                            "NZC_C_CTX_SBE", "NZC_C_CTX_DBE"};
  localparam string GLOBAL_COUNTERS[12] = '{"NZC_INGEST_OVR_COUNT", "NZC_INGEST_GAP_COUNT",
                                            "NZC_SCHED_LONGEST_WAIT", "NZC_SCHED_LATE_GRANTS",
                                            "NZC_SCHED_LONG_JOBS", "NZC_SAT_INGEST", "NZC_SAT_TUNER",
                                            "NZC_SAT_MF", "NZC_SAT_TIMING", "NZC_SAT_EQ", "NZC_SAT_CARRIER",
                                            "NZC_SAT_FRAME"};

  task automatic check_clear();
    string names[$];
    int carriers[$];
    logic [31:0] counted[$];
    logic [31:0] value;
    int unsigned nonzero;
    for (int c = 0; c < int'(NUM); c++) begin
      if (!started[c]) continue;
      foreach (CARRIER_COUNTERS[i]) begin
        names.push_back(CARRIER_COUNTERS[i]);
        carriers.push_back(c);
      end
    end
    if (names.size() == 0) begin
      nzc_tb_report::error("clear: no carrier started");
      return;
    end
    foreach (GLOBAL_COUNTERS[i]) begin
      names.push_back(GLOBAL_COUNTERS[i]);
      carriers.push_back(0);
    end

    pause_rings();
    nonzero = 0;
    foreach (names[i]) begin
      read_reg(names[i], carriers[i], value);
      counted.push_back(value);
      if (value != 0) nonzero++;
    end
    write_reg("NZC_CLEAR", 0, 32'(CLEAR_STATS));
    foreach (names[i]) begin
      read_reg(names[i], carriers[i], value);
      nzc_tb_report::note($sformatf("clear: %s of carrier %0d reads %0d before CLEAR and %0d after it", names[i],
                                    carriers[i], counted[i], value));
      if (value == 0) continue;
      if (i == 0)
        nzc_tb_report::error($sformatf(
                             "clear: %s of carrier %0d reads %0d in the transfer right after the CLEAR write, expected 0",
                             names[i], carriers[i], value));
      else
        nzc_tb_report::error($sformatf("clear: %s of carrier %0d reads %0d after CLEAR, expected 0", names[i],
                                       carriers[i], value));
    end
    resume_rings();
    if (counted[0] == 0 || nonzero < 3)
      nzc_tb_report::error($sformatf("clear: %0d counters above 0 before CLEAR, %s of carrier %0d among them %0d",
                                     nonzero, names[0], carriers[0], counted[0] != 0));
    else nzc_tb_report::count("clear");
  endtask

  // frame lock of carrier 0 after START, counted in jobs of 256 symbols
  int unsigned lock_jobs;
  bit lock_seen;

  task automatic watch_lock();
    logic [31:0] status;
    logic [31:0] jobs;
    lock_seen = 1'b0;
    forever begin
      repeat (256) @(posedge clk);
      pause_rings();
      read_reg("NZC_C_STATUS", 0, status);
      read_reg("NZC_C_JOBS", 0, jobs);
      resume_rings();
      if (status[5]) begin
        lock_seen = 1'b1;
        lock_jobs = jobs;
        nzc_tb_report::note($sformatf("acquire: frame lock at cycle %0d with %0d jobs granted", cycle, jobs));
        break;
      end
    end
  endtask

  function automatic void check_lock();
    int unsigned limit;
    if (!$value$plusargs("acquire=%d", limit)) return;
    if (!lock_seen) nzc_tb_report::error("acquire: no frame lock");
    else if (lock_jobs > limit)
      nzc_tb_report::error($sformatf(
                           "acquire: frame lock after %0d jobs (%0d symbols), limit %0d jobs",
                           lock_jobs,
                           256 * lock_jobs,
                           limit
                           ));
    else nzc_tb_report::count("acquire");
  endfunction

  initial begin
    string beats;
    string taps;
    adc = new(axis);
    mem = new(axi, NUM);
    regs = new(apb);
    rings_paused = 1'b0;
    rings_busy = 1'b0;
    read_knobs();
    read_event_knobs();
    regs.idle();

    if (!generate_stimulus(beats, taps)) nzc_tb_report::finish();
    nzc_model_build(int'(NZC_HAS_EQ), int'(NZC_HAS_OQPSK));
    nzc_tb_cfg_build(int'(NZC_HAS_EQ));
    if (nzc_model_init(NUM, taps) == 0) begin
      nzc_tb_report::error($sformatf("model: cannot load tuner taps from %s", taps));
      nzc_tb_report::finish();
    end
    if (beats != "" && !adc.open(beats)) nzc_tb_report::finish();

    fork
      mem.run();
      adc.run();
    join_none

    // diagnostic only, no run uses it: assertions from the first cycle after reset
    if ($test$plusargs("sva_after_reset")) $assertoff(0, dut);
    repeat (8) @(posedge clk);
    @(negedge clk) rst_n <= 1'b1;
    @(posedge clk);
    if ($test$plusargs("sva_after_reset")) $asserton(0, dut);
    if (test_name != "commands") first_access();

    case (test_name)
      "reset": begin
        if (reset_at > cycle) begin
          repeat (int'(reset_at - cycle)) @(posedge clk);
          @(negedge clk) rst_n <= 1'b0;
          repeat (reset_length) @(posedge clk);
          @(negedge clk) rst_n <= 1'b1;
          @(posedge clk);
          first_access();
        end
        repeat (int'(run_cycles)) @(posedge clk);
        check_reset_values();
        if (irq !== 1'b0)
          nzc_tb_report::error("reset: irq high with every cause at its reset value");
        if (mem.bursts != 0)
          nzc_tb_report::error($sformatf("reset: %0d bursts with no carrier started", mem.bursts));
        if (nzc_tb_report::count_of("first_access") != (reset_at > 0 ? 2 : 1))
          nzc_tb_report::error("reset: an access after a reset was not checked");
        if (nzc_tb_report::count_of("first_beat") != (reset_at > 0 ? 2 : 1))
          nzc_tb_report::error("reset: the first beat after a reset was not checked");
      end
      "stream": begin
        logic [31:0] id;
        read_reg("NZC_ID", 0, id);
        if (id != 32'(nzc_tb_reg_reset("NZC_ID")))
          nzc_tb_report::error($sformatf("NZC_ID reads %h", id));
        mem.exp_cache = 4'(nzc_tb_reg_reset("NZC_AXI_CFG") & 'hf);
        mem.exp_prot  = 3'((nzc_tb_reg_reset("NZC_AXI_CFG") >> 4) & 'h7);
        if (case_name != "" && read_config(join_path(out_dir, {run_name, ".cfg"}))) begin
          if (nzc_tb_cfg_load(join_path(out_dir, {run_name, ".cfg"})) == 0)
            nzc_tb_report::error("cannot build the symbol-domain settings");
          if (start_aligned)
            fork
              watch_aligned();
            join_none
          for (int c = 0; c < int'(NUM); c++)
          if (carrier[c].active && carriers_on[c]) start_carrier(c);
        end
        beats_lost_at_start = adc.beats_lost;
        nzc_tb_report::note($sformatf("carriers started at stream beat %0d", adc.cycle));
        fork
          consume_rings();
        join_none
        if ($test$plusargs("load"))
          fork
            read_before_stream_end();
          join_none
        if ($test$plusargs("acquire"))
          fork
            watch_lock();
          join_none
        watch_fd = 0;
        if (parse_watch())
          fork
            watch_carriers();
          join_none
        if (reset_at != 0) reset_in_traffic();
        start_events();
        wait (adc.file_done);
        repeat (int'(drain_cycles)) @(posedge clk);
        finish_events();
        check_disc_records();
        foreach (checkers[i]) begin
          if (nzc_tb_report::count_of(checkers[i]) == 0)
            nzc_tb_report::error($sformatf("the %s checker compared nothing", checkers[i]));
        end
        if (nzc_model_engine_mismatches() != nzc_tb_probe::exempt_mismatches)
          nzc_tb_report::error($sformatf(
                               "engine: %0d mismatches with the engine model, last: %s",
                               nzc_model_engine_mismatches() - nzc_tb_probe::exempt_mismatches,
                               nzc_model_engine_last()
                               ));
        check_frames();
        compare_reference();
        check_equalizer();
        check_ser();
        check_lock();
        check_events();
        if ($test$plusargs("load")) check_load();
        check_required();
        if ($test$plusargs("clear_check")) check_clear();
      end
      "commands": command_rules();
      default: nzc_tb_report::error($sformatf("unknown test %s", test_name));
    endcase

    nzc_tb_report::note($sformatf(
                        "adc: %0d beats sent, %0d lost before the first ready cycle after a reset, %0d lost later, %0d gap cycles; axi: %0d bursts, %0d errors",
                        adc.beats_sent,
                        adc.beats_before_ready,
                        adc.beats_lost,
                        adc.gap_cycles,
                        mem.bursts,
                        mem.error_responses
                        ));
    nzc_tb_report::ending = 1'b1;
    repeat (4) @(posedge clk);
    nzc_tb_report::finish();
  end

endmodule

module tb_sched;
  import nzc_pkg::*;

  localparam int unsigned CARRIERS = 16;
  localparam int unsigned ENGINES = NZC_NUM_ENGINES;
  localparam int unsigned LEVELS = $clog2(CARRIERS);
  localparam int unsigned WINDOW_BASE = 10;
  localparam int unsigned HISTORY = 8;
  localparam longint unsigned WATCHDOG_CYCLES = 4_000_000;

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  string test;
  string run_name;
  int unsigned errors;
  longint unsigned max_cycles;

  logic [CARRIERS-1:0] ready;
  logic [CARRIERS-1:0][NZC_AGE_W-1:0] age;
  logic [NZC_TS_W-1:0] timestamp;
  logic [ENGINES-1:0] start;
  logic [ENGINES-1:0] busy;
  logic [ENGINES-1:0] release_valid;
  logic [ENGINES-1:0][NZC_CARRIER_W-1:0] release_carrier;
  logic [ENGINES-1:0] room;
  logic ctx_ready;
  nzc_sched_cfg_t cfg;
  logic clear;
  logic grant_valid;
  nzc_grant_t grant;
  nzc_sched_stat_t stat;
  logic [CARRIERS-1:0][NZC_COUNT_W-1:0] jobs;
  logic overrun;

  nzc_sched #(
      .NZC_NUM_CARRIERS    (CARRIERS),
      .NZC_WINDOW_BASE_LOG2(WINDOW_BASE)
  ) u_dut (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .buf_sched_ready             (ready),
      .buf_sched_age               (age),
      .ingest_all_timestamp        (timestamp),
      .engine_sched_start          (start),
      .engine_sched_busy           (busy),
      .engine_sched_release_valid  (release_valid),
      .engine_sched_release_carrier(release_carrier),
      .dma_sched_room              (room),
      .ctx_all_ready               (ctx_ready),
      .regs_sched_cfg              (cfg),
      .regs_sched_clear            (clear),
      .sched_all_grant_valid       (grant_valid),
      .sched_all_grant             (grant),
      .sched_regs_stat             (stat),
      .sched_regs_jobs             (jobs),
      .sched_regs_overrun          (overrun)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // buffer side: one job per carrier at a time
  longint unsigned next_data[CARRIERS];
  longint unsigned period[CARRIERS];
  int unsigned backlog[CARRIERS];
  int unsigned max_backlog[CARRIERS];
  bit in_flight[CARRIERS];
  longint unsigned ready_at[CARRIERS];
  bit active[CARRIERS];
  bit drop_ready[CARRIERS];

  // engines
  bit queued[ENGINES];
  longint unsigned queued_at[ENGINES];
  int unsigned queued_carrier[ENGINES];
  bit running[ENGINES];
  int unsigned running_carrier[ENGINES];
  longint unsigned end_at[ENGINES];
  int unsigned release_delay;
  int unsigned slot;
  int unsigned long_every;
  longint unsigned pending_release_at[ENGINES][$];
  int unsigned pending_release_carrier[ENGINES][$];

  // grant-order model, written from the specification
  bit snap_eligible[HISTORY][CARRIERS];
  logic [NZC_AGE_W-1:0] snap_key[HISTORY][CARRIERS];
  bit m_owned[CARRIERS];
  bit m_queued[ENGINES];
  bit m_grant_valid;
  int unsigned m_grant_engine;
  int unsigned m_grant_carrier;
  bit m_ready_prev[CARRIERS];
  longint unsigned m_rise[CARRIERS];
  longint unsigned m_jobs[CARRIERS];
  longint unsigned m_longest;
  longint unsigned m_late;
  longint unsigned m_long;
  int unsigned m_run[ENGINES];
  longint unsigned m_window_pos;
  longint unsigned m_busy_count[ENGINES];
  longint unsigned m_busy_pub[ENGINES];
  longint unsigned m_window_pub;
  bit m_overrun;
  bit m_wait_pending;
  longint unsigned m_wait;
  int unsigned grants_seen;
  int unsigned order_checks;
  int unsigned tie_grants;

  function automatic void fail(input string what);
    errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", cycle, what);
  endfunction

  function automatic void check_outputs();
    if (grant_valid !== m_grant_valid) begin
      fail($sformatf(
           "grant valid %0b, model %0b (model carrier %0d)",
           grant_valid,
           m_grant_valid,
           m_grant_carrier
           ));
    end else if (grant_valid && (grant.engine !== NZC_ENGINE_W'(m_grant_engine)
                                 || grant.carrier !== NZC_CARRIER_W'(m_grant_carrier))) begin
      fail($sformatf(
           "grant %0d/%0d, model %0d/%0d",
           grant.engine,
           grant.carrier,
           m_grant_engine,
           m_grant_carrier
           ));
    end
    if (overrun !== m_overrun) fail($sformatf("overrun %0b, model %0b", overrun, m_overrun));
    if (stat.longest_wait !== 32'(m_longest) || stat.late_grants !== 32'(m_late)
        || stat.long_jobs !== 32'(m_long) || stat.window_count !== 32'(m_window_pub)
        || stat.busy[0] !== 32'(m_busy_pub[0]) || stat.busy[1] !== 32'(m_busy_pub[1])) begin
      fail($sformatf(
           "stat %0d/%0d/%0d window %0d busy %0d/%0d, model %0d/%0d/%0d window %0d busy %0d/%0d",
           stat.longest_wait,
           stat.late_grants,
           stat.long_jobs,
           stat.window_count,
           stat.busy[0],
           stat.busy[1],
           m_longest,
           m_late,
           m_long,
           m_window_pub,
           m_busy_pub[0],
           m_busy_pub[1]
           ));
    end
    for (int unsigned c = 0; c < CARRIERS; c++) begin
      if (jobs[c] !== 32'(m_jobs[c]))
        fail($sformatf("jobs[%0d] %0d, model %0d", c, jobs[c], m_jobs[c]));
    end
  endfunction

  // cycle x of the model: inputs of x are in the signals
  function automatic void step_model();
    int winner;
    logic [NZC_AGE_W-1:0] best;
    bit fire;
    int engine;
    int unsigned now;
    int unsigned wait_cycles;
    bit late;
    bit long_job;
    int unsigned window_log2;
    longint unsigned window_last;

    now = timestamp[31:0];

    // oldest eligible job of the snapshot taken LEVELS + 1 cycles ago
    winner = -1;
    best = 0;
    for (int c = 0; c < CARRIERS; c++) begin
      if (snap_eligible[LEVELS][c] && (winner < 0 || snap_key[LEVELS][c] > best)) begin
        winner = c;
        best   = snap_key[LEVELS][c];
      end
    end
    engine = -1;
    for (int e = ENGINES - 1; e >= 0; e--) begin
      if (!m_queued[e] && room[e] && ctx_ready) engine = e;
    end
    fire = winner >= 0 && engine >= 0 && !m_owned[winner] && ready[winner];

    // wait statistics follow the grant by one cycle
    late = 0;
    if (m_wait_pending) begin
      if (m_wait > m_longest) m_longest = m_wait;
      if (m_wait > cfg.wait_bound) begin
        late = 1;
        if (m_late != 32'hffff_ffff) m_late++;
      end
    end
    m_wait_pending = m_grant_valid;
    if (m_grant_valid) begin
      wait_cycles = 32'(cycle - m_rise[m_grant_carrier]);
      m_wait = wait_cycles;
      if (m_jobs[m_grant_carrier] != 32'hffff_ffff) m_jobs[m_grant_carrier]++;
    end
    long_job = 0;
    for (int unsigned e = 0; e < ENGINES; e++) begin
      if (busy[e] && !start[e] && m_run[e] == NZC_JOB_CYCLES) begin
        long_job = 1;
        m_long++;
      end
      if (start[e]) m_run[e] = 1;
      else if (busy[e]) m_run[e]++;
      else m_run[e] = 0;
    end
    window_log2 = WINDOW_BASE + cfg.window_log2;
    if (window_log2 > 31) window_log2 = 31;
    window_last = (64'd1 << window_log2) - 1;
    if (m_window_pos >= window_last) begin
      m_window_pub = m_window_pos + 1;
      for (int unsigned e = 0; e < ENGINES; e++) begin
        m_busy_pub[e]   = m_busy_count[e] + busy[e];
        m_busy_count[e] = 0;
      end
      m_window_pos = 0;
    end else begin
      m_window_pos++;
      for (int unsigned e = 0; e < ENGINES; e++) m_busy_count[e] += busy[e];
    end
    if (clear) begin
      m_longest = 0;
      m_late = 0;
      m_long = 0;
      for (int unsigned c = 0; c < CARRIERS; c++) m_jobs[c] = 0;
      m_window_pos = 0;
      m_window_pub = 0;
      for (int unsigned e = 0; e < ENGINES; e++) begin
        m_busy_count[e] = 0;
        m_busy_pub[e]   = 0;
      end
    end
    m_overrun = late || long_job;

    // wait starts in the first cycle ready is high
    for (int unsigned c = 0; c < CARRIERS; c++) begin
      if (ready[c] && !m_ready_prev[c]) m_rise[c] = cycle;
      m_ready_prev[c] = ready[c];
    end

    // snapshot of this cycle, then ownership and queues
    for (int h = HISTORY - 1; h > 0; h--) begin
      snap_eligible[h] = snap_eligible[h-1];
      snap_key[h] = snap_key[h-1];
    end
    for (int unsigned c = 0; c < CARRIERS; c++) begin
      snap_eligible[0][c] = ready[c] && !m_owned[c];
      snap_key[0][c] = now - age[c];
    end
    for (int unsigned e = 0; e < ENGINES; e++) begin
      for (int unsigned c = 0; c < CARRIERS; c++) begin
        if (release_valid[e] && release_carrier[e] == NZC_CARRIER_W'(c)) m_owned[c] = 0;
      end
      if (start[e]) m_queued[e] = 0;
    end
    if (fire) begin
      m_owned[winner]  = 1;
      m_queued[engine] = 1;
    end
    m_grant_valid = fire;
    if (fire) begin
      m_grant_engine  = engine;
      m_grant_carrier = winner;
    end
  endfunction

  // the buffer offers the oldest unserved job of a carrier when it has none in flight
  function automatic void drive_buffer();
    for (int unsigned c = 0; c < CARRIERS; c++) begin
      if (!active[c]) continue;
      while (cycle >= next_data[c]) begin
        backlog[c]++;
        if (backlog[c] > max_backlog[c]) max_backlog[c] = backlog[c];
        next_data[c] += period[c];
      end
      if (!ready[c] && !drop_ready[c] && !in_flight[c] && backlog[c] > 0 && cycle >= ready_at[c]) begin
        longint unsigned data_cycle;
        ready[c] = 1'b1;
        if (test == "random" || test == "overrun") begin
          age[c] = timestamp[31:0] - 32'($urandom_range(0, 64));
        end else if (test == "ties") begin
          // coarse ages, so equal ages and the index order are common
          age[c] = timestamp[31:0] & ~32'h7ff;
        end else begin
          // data age of the oldest unserved job, from the periodic data completions
          data_cycle = next_data[c] - period[c] * backlog[c];
          age[c] = timestamp[31:0] - 32'(2 * (cycle - data_cycle));
        end
      end
    end
  endfunction

  function automatic void run_engines();
    for (int unsigned e = 0; e < ENGINES; e++) begin
      start[e] = 1'b0;
      release_valid[e] = 1'b0;
      release_carrier[e] = '0;
      if (pending_release_at[e].size() > 0 && pending_release_at[e][0] == cycle) begin
        void'(pending_release_at[e].pop_front());
        release_valid[e]   = 1'b1;
        release_carrier[e] = NZC_CARRIER_W'(pending_release_carrier[e].pop_front());
      end
      if (running[e] && cycle == end_at[e]) begin
        running[e] = 0;
        in_flight[running_carrier[e]] = 0;
        // the next job may be offered from the job end, ownership ends later
        ready_at[running_carrier[e]] = cycle + $urandom_range(1, 20);
        pending_release_at[e].push_back(cycle + release_delay);
        pending_release_carrier[e].push_back(running_carrier[e]);
      end
      // the descriptor reaches the engine one cycle after the grant
      if (!running[e] && queued[e] && cycle > queued_at[e]) begin
        int unsigned length;
        start[e] = 1'b1;
        running[e] = 1;
        running_carrier[e] = queued_carrier[e];
        queued[e] = 0;
        length = slot;
        if (long_every != 0 && $urandom_range(0, long_every - 1) == 0)
          length += $urandom_range(1, 200);
        end_at[e] = cycle + length;
      end
      busy[e] = running[e];
    end
  endfunction

  function automatic void take_grant();
    // ready falls in the cycle after the grant
    for (int unsigned c = 0; c < CARRIERS; c++) begin
      if (drop_ready[c]) ready[c] = 1'b0;
      drop_ready[c] = 0;
    end
    if (grant_valid) begin
      int unsigned c;
      c = grant.carrier;
      grants_seen++;
      if (!ready[c]) fail($sformatf("grant of carrier %0d without a ready job", c));
      drop_ready[c] = 1;
      in_flight[c]  = 1;
      backlog[c]--;
      queued[grant.engine] = 1;
      queued_at[grant.engine] = cycle;
      queued_carrier[grant.engine] = c;
      for (int unsigned other = 0; other < CARRIERS; other++) begin
        if (other != c && ready[other] && $signed(age[other] - age[c]) < 0) order_checks++;
        if (other != c && ready[other] && age[other] == age[c]) tie_grants++;
      end
    end
  endfunction

  function automatic void scenario();
    clear = 1'b0;
    case (test)
      "random", "ties": begin
        for (int unsigned e = 0; e < ENGINES; e++) begin
          if ($urandom_range(0, 99) == 0) room[e] = !room[e];
          if (!room[e] && $urandom_range(0, 199) == 0) room[e] = 1'b1;
        end
        if ($urandom_range(0, 999) == 0) ctx_ready = !ctx_ready;
        if (!ctx_ready && $urandom_range(0, 99) == 0) ctx_ready = 1'b1;
        if ($urandom_range(0, 49999) == 0) clear = 1'b1;
      end
      "overrun": begin
        if (cycle == 60_000) cfg.wait_bound = 32'd100;
        if (cycle == 150_000) clear = 1'b1;
      end
      default: ;
    endcase
  endfunction

  function automatic void setup();
    cfg.window_log2 = 0;
    cfg.wait_bound = 32'd10_000;
    room = '1;
    ctx_ready = 1'b1;
    slot = NZC_JOB_CYCLES;
    release_delay = 120;
    long_every = 0;
    max_cycles = 400_000;
    for (int unsigned c = 0; c < CARRIERS; c++) begin
      active[c] = 1;
      backlog[c] = 0;
      max_backlog[c] = 0;
      in_flight[c] = 0;
      drop_ready[c] = 0;
      ready_at[c] = 0;
      period[c] = 64'd4000 + 64'(c) * 211;
      next_data[c] = 64'(c) * 37 + 100;
      m_owned[c] = 0;
      m_ready_prev[c] = 0;
      m_rise[c] = 0;
      m_jobs[c] = 0;
      for (int h = 0; h < HISTORY; h++) begin
        snap_eligible[h][c] = 0;
        snap_key[h][c] = 0;
      end
    end
    for (int unsigned e = 0; e < ENGINES; e++) begin
      queued[e] = 0;
      running[e] = 0;
      m_queued[e] = 0;
      m_run[e] = 0;
      m_busy_count[e] = 0;
      m_busy_pub[e] = 0;
    end
    m_grant_valid = 0;
    m_longest = 0;
    m_late = 0;
    m_long = 0;
    m_window_pos = 0;
    m_window_pub = 0;
    m_overrun = 0;
    m_wait_pending = 0;
    case (test)
      "random", "ties": begin
        // random periods within the 90% budget
        for (int unsigned c = 0; c < CARRIERS; c++) period[c] = 64'($urandom_range(5200, 30000));
        long_every = 50;
      end
      "r8": begin
        // 7 carriers at 50 Msym/s and 9 at 1.111 Msym/s: 256 symbols a job
        for (int unsigned c = 0; c < CARRIERS; c++) begin
          period[c] = c < 7 ? 64'd2304 : 64'd103_680;
          next_data[c] = 64'($urandom_range(200, 3000)) +
              (c < 7 ? 0 : 64'($urandom_range(0, 100_000)));
        end
        max_cycles = 2_100_000;
        cfg.wait_bound = 32'd5184;
        cfg.window_log2 = 4'd10;
      end
      "occupancy": begin
        for (int unsigned c = 0; c < CARRIERS; c++) period[c] = 64'($urandom_range(3000, 30000));
        cfg.window_log2 = 4'd3;
        max_cycles = 200_000;
      end
      "overrun": begin
        long_every = 20;
        for (int unsigned c = 0; c < CARRIERS; c++) period[c] = 64'($urandom_range(4000, 6000));
        max_cycles = 200_000;
      end
      default: begin
        $display("NZC_RESULT FAIL %s unknown test %s", run_name, test);
        $finish;
      end
    endcase
  endfunction

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("run=%s", run_name)) run_name = test;
    errors = 0;
    cycle = 0;
    grants_seen = 0;
    order_checks = 0;
    tie_grants = 0;
    ready = '0;
    age = '0;
    start = '0;
    busy = '0;
    release_valid = '0;
    release_carrier = '0;
    clear = 1'b0;
    timestamp = 64'h0000_0003_ffff_0000;
    rst_n = 1'b0;
    setup();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // the first cycle out of reset is model cycle 0
    while (cycle < max_cycles && cycle < WATCHDOG_CYCLES) begin
      if (cycle != 0) @(negedge clk);
      check_outputs();
      take_grant();
      scenario();
      run_engines();
      drive_buffer();
      step_model();
      cycle++;
      @(posedge clk);
      timestamp <= timestamp + 2;
    end

    begin
      longint unsigned worst;
      worst = 0;
      for (int unsigned c = 0; c < CARRIERS; c++)
      if (max_backlog[c] > worst) worst = max_backlog[c];
      $display(
          "grants %0d, older jobs passed over at grant %0d, longest wait %0d, late %0d, long %0d, busy %0d/%0d of %0d, worst backlog %0d jobs",
          grants_seen, order_checks, stat.longest_wait, stat.late_grants, stat.long_jobs,
          stat.busy[0], stat.busy[1], stat.window_count, worst);
      for (int unsigned c = 0; c < CARRIERS; c++) begin
        if (test == "r8") begin
          $display("carrier %0d: jobs %0d, backlog max %0d", c, jobs[c], max_backlog[c]);
        end
      end
      case (test)
        "random": if (grants_seen < 200) fail("too few grants");
        "ties": begin
          $display("grants with a tie on age %0d", tie_grants);
          if (grants_seen < 200 || tie_grants < 20) fail("too few grants on tied ages");
        end
        "r8": begin
          for (int unsigned c = 0; c < CARRIERS; c++) begin
            // no starvation: every carrier keeps up with its own data
            if (max_backlog[c] > 4)
              fail($sformatf("carrier %0d fell %0d jobs behind", c, max_backlog[c]));
          end
          if (stat.late_grants != 0) fail("late grant at 90% load");
          if (stat.window_count == 0) fail("no occupancy window completed");
        end
        "occupancy": begin
          if (stat.window_count != 32'd1 << (WINDOW_BASE + 3)) fail("window length");
          if (stat.busy[0] == 0 || stat.busy[1] == 0) fail("no busy cycles counted");
        end
        "overrun": begin
          if (m_late == 0 && stat.late_grants == 0) begin
            // cleared at 150,000: the model tracks the count after the clear
          end
          if (stat.long_jobs == 0) fail("no long job counted after the clear");
          if (stat.late_grants == 0) fail("no late grant counted after the clear");
        end
        default:  ;
      endcase
    end
    if (cycle >= WATCHDOG_CYCLES) fail("watchdog");
    if (errors == 0) $display("NZC_RESULT PASS %s", run_name);
    else $display("NZC_RESULT FAIL %s %0d errors", run_name, errors);
    $finish;
  end

endmodule

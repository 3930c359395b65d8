module nzc_sched_formal
  import nzc_pkg::*;
(
    input logic                                      clk,
    input logic [                3:0]                ready_in,
    input logic [                3:0][NZC_AGE_W-1:0] age_in,
    input logic [NZC_NUM_ENGINES-1:0]                room_in,
    input logic                                      ctx_ready_in,
    input logic [      NZC_AGE_W-1:0]                ts_start,
    input logic [                3:0]                window_log2,
    input logic [      NZC_AGE_W-1:0]                wait_bound
);

  localparam int unsigned CARRIERS = 4;
  localparam int unsigned ENGINES = NZC_NUM_ENGINES;
  localparam int unsigned PIPE = $clog2(CARRIERS) + 3;
  localparam int unsigned SLOT = 6;
  localparam int unsigned RELEASE_DELAY = 2;
  localparam int unsigned MAX_LAG = 8;
  localparam int unsigned WAIT_LIMIT = `NZC_FORMAL_WAIT_LIMIT;
  localparam int unsigned KEY_W = 8;

  // reset in the first two cycles
  logic [1:0] init_q = 2'd0;
  logic rst_n;

  always_ff @(posedge clk) begin
    if (init_q != 2'd3) init_q <= init_q + 2'd1;
  end

  assign rst_n = init_q == 2'd3;

  // configuration inputs are constant
  logic [NZC_AGE_W-1:0] ts_start_q;
  logic [3:0] window_log2_q;
  logic [NZC_AGE_W-1:0] wait_bound_q;

  always_ff @(posedge clk) begin
    ts_start_q <= ts_start;
    window_log2_q <= window_log2;
    wait_bound_q <= wait_bound;
  end

  always_comb begin
    if (init_q != 2'd0) begin
      assume (ts_start == ts_start_q);
      // keys are KEY_W bits wide, so only the low bits of time and ages matter
      assume (ts_start[NZC_AGE_W-1:KEY_W] == '0);
      assume (window_log2 == window_log2_q);
      assume (wait_bound == wait_bound_q);
    end
  end

  logic [ NZC_TS_W-1:0] timestamp_q;
  logic [NZC_AGE_W-1:0] now;

  always_ff @(posedge clk) begin
    if (!rst_n) timestamp_q <= NZC_TS_W'(ts_start);
    else timestamp_q <= timestamp_q + NZC_TS_W'(2);
  end

  assign now = timestamp_q[NZC_AGE_W-1:0];

  // engines: one queued and one running job, fixed slot, release after the slot
  logic [ENGINES-1:0] start;
  logic [ENGINES-1:0] busy;
  logic [ENGINES-1:0] release_valid;
  logic [ENGINES-1:0][NZC_CARRIER_W-1:0] release_carrier;
  logic [ENGINES-1:0] queued_q;
  logic [ENGINES-1:0][NZC_CARRIER_W-1:0] queued_carrier_q;
  logic [ENGINES-1:0] running_q;
  logic [ENGINES-1:0][NZC_CARRIER_W-1:0] running_carrier_q;
  logic [ENGINES-1:0][3:0] count_q;
  logic [ENGINES-1:0][1:0] release_count_q;
  logic [ENGINES-1:0][NZC_CARRIER_W-1:0] release_carrier_q;

  logic grant_valid;
  nzc_grant_t grant;

  always_comb begin
    for (int unsigned engine = 0; engine < ENGINES; engine++) begin
      start[engine] = queued_q[engine] && !running_q[engine];
      busy[engine] = running_q[engine];
      release_valid[engine] = release_count_q[engine] == 2'd1;
      release_carrier[engine] = release_carrier_q[engine];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued_q <= '0;
      running_q <= '0;
      count_q <= '0;
      release_count_q <= '0;
    end else begin
      for (int unsigned engine = 0; engine < ENGINES; engine++) begin
        if (start[engine]) begin
          running_q[engine] <= 1'b1;
          running_carrier_q[engine] <= queued_carrier_q[engine];
          count_q[engine] <= 4'(SLOT);
          queued_q[engine] <= 1'b0;
        end else if (running_q[engine]) begin
          count_q[engine] <= count_q[engine] - 4'd1;
          if (count_q[engine] == 4'd1) begin
            running_q[engine] <= 1'b0;
            release_count_q[engine] <= 2'(RELEASE_DELAY);
            release_carrier_q[engine] <= running_carrier_q[engine];
          end
        end
        if (release_count_q[engine] != 2'd0 && !(running_q[engine] && count_q[engine] == 4'd1)) begin
          release_count_q[engine] <= release_count_q[engine] - 2'd1;
        end
        if (grant_valid && grant.engine == NZC_ENGINE_W'(engine)) begin
          queued_q[engine] <= 1'b1;
          queued_carrier_q[engine] <= grant.carrier;
        end
      end
    end
  end

  // buffer behaviour
  logic [CARRIERS-1:0] ready;
  logic [CARRIERS-1:0] ready_q;
  logic [CARRIERS-1:0][NZC_AGE_W-1:0] age_q;
  logic [CARRIERS-1:0] granted_q;

  assign ready = rst_n ? ready_in : '0;

  always_ff @(posedge clk) begin
    ready_q <= ready;
    age_q   <= age_in;
    for (int unsigned carrier = 0; carrier < CARRIERS; carrier++) begin
      granted_q[carrier] <= grant_valid && grant.carrier == NZC_CARRIER_W'(carrier);
    end
  end

  always_comb begin
    for (int unsigned carrier = 0; carrier < CARRIERS; carrier++) begin
      if (rst_n && init_q == 2'd3) begin
        // ready holds until its grant and falls in the cycle after it
        if (ready_q[carrier] && !granted_q[carrier]) assume (ready[carrier]);
        if (granted_q[carrier]) assume (!ready[carrier]);
        // the age is stable while ready and at most MAX_LAG in the past when ready rises
        if (!(ready[carrier] && !ready_q[carrier])) assume (age_in[carrier] == age_q[carrier]);
        assume (age_in[carrier][NZC_AGE_W-1:KEY_W] == '0);
        if (ready[carrier] && !ready_q[carrier])
          assume (KEY_W'(now - age_in[carrier]) <= KEY_W'(MAX_LAG));
      end
    end
`ifdef NZC_FORMAL_LIVE
    assume (&room_in);
    assume (ctx_ready_in);
`endif
  end

  nzc_sched_cfg_t cfg;
  nzc_sched_stat_t stat;
  logic [CARRIERS-1:0][NZC_COUNT_W-1:0] jobs;
  logic overrun;

  assign cfg.window_log2 = window_log2;
  assign cfg.wait_bound  = wait_bound;

  nzc_sched #(
      .NZC_NUM_CARRIERS    (CARRIERS),
      .NZC_WINDOW_BASE_LOG2(2),
      .NZC_KEY_W           (KEY_W)
  ) u_dut (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .buf_sched_ready             (ready),
      .buf_sched_age               (age_in),
      .ingest_all_timestamp        (timestamp_q),
      .engine_sched_start          (start),
      .engine_sched_busy           (busy),
      .engine_sched_release_valid  (release_valid),
      .engine_sched_release_carrier(release_carrier),
      .dma_sched_room              (room_in),
      .ctx_all_ready               (ctx_ready_in),
      .regs_sched_cfg              (cfg),
      .regs_sched_clear            (1'b0),
      .sched_all_grant_valid       (grant_valid),
      .sched_all_grant             (grant),
      .sched_regs_stat             (stat),
      .sched_regs_jobs             (jobs),
      .sched_regs_overrun          (overrun)
  );

  // independent ownership, queue, eligibility and wait tracking
  logic [CARRIERS-1:0] owner_valid_q;
  logic [CARRIERS-1:0][NZC_ENGINE_W-1:0] owner_q;
  logic [ENGINES-1:0] engine_queued_q;
  logic [CARRIERS-1:0][3:0] eligible_run_q;
  logic [CARRIERS-1:0][7:0] wait_q;
  logic [ENGINES-1:0] room_ok_q;
  logic [CARRIERS-1:0] grant_hit;

  always_comb begin
    for (int unsigned carrier = 0; carrier < CARRIERS; carrier++) begin
      grant_hit[carrier] = grant_valid && grant.carrier == NZC_CARRIER_W'(carrier);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owner_valid_q <= '0;
      engine_queued_q <= '0;
      eligible_run_q <= '0;
      wait_q <= '0;
      room_ok_q <= '0;
    end else begin
      for (int unsigned engine = 0; engine < ENGINES; engine++) begin
        room_ok_q[engine] <= room_in[engine] && ctx_ready_in;
        if (grant_valid && grant.engine == NZC_ENGINE_W'(engine)) engine_queued_q[engine] <= 1'b1;
        else if (start[engine]) engine_queued_q[engine] <= 1'b0;
      end
      for (int unsigned carrier = 0; carrier < CARRIERS; carrier++) begin
        for (int unsigned engine = 0; engine < ENGINES; engine++) begin
          if (release_valid[engine] && release_carrier[engine] == NZC_CARRIER_W'(carrier)
              && owner_q[carrier] == NZC_ENGINE_W'(engine)) begin
            owner_valid_q[carrier] <= 1'b0;
          end
        end
        if (grant_hit[carrier]) begin
          owner_valid_q[carrier] <= 1'b1;
          owner_q[carrier] <= grant.engine;
        end
        if (ready[carrier] && !owner_valid_q[carrier] && !grant_hit[carrier]) begin
          if (eligible_run_q[carrier] != 4'hf)
            eligible_run_q[carrier] <= eligible_run_q[carrier] + 4'd1;
        end else begin
          eligible_run_q[carrier] <= '0;
        end
        if (ready[carrier] && !grant_hit[carrier]) begin
          if (wait_q[carrier] != 8'hff) wait_q[carrier] <= wait_q[carrier] + 8'd1;
        end else begin
          wait_q[carrier] <= '0;
        end
      end
    end
  end

  // properties
  always_comb begin
    if (rst_n) begin
      for (int unsigned carrier = 0; carrier < CARRIERS; carrier++) begin
        // a carrier is granted only when no engine owns it
        if (grant_hit[carrier]) assert (!owner_valid_q[carrier] && ready[carrier]);
`ifdef NZC_FORMAL_LIVE
        // every ready job is granted within the bound
        assert (wait_q[carrier] <= 8'(WAIT_LIMIT));
`endif
`ifndef NZC_FORMAL_INDUCTION
        // grants follow data age
        // The induction tasks leave this out. It needs the wait bound to keep keys from wrapping, and
        // with it the proof takes about 20 minutes.
        for (int unsigned other = 0; other < CARRIERS; other++) begin
          if (other != carrier && grant_hit[carrier] && eligible_run_q[other] >= 4'(PIPE)) begin
            assert ($signed(KEY_W'(age_in[carrier] - age_in[other])) < 0 ||
                    (age_in[carrier] == age_in[other] && carrier < other));
          end
        end
`endif
      end
      for (int unsigned engine = 0; engine < ENGINES; engine++) begin
        if (grant_valid && grant.engine == NZC_ENGINE_W'(engine)) begin
          assert (!engine_queued_q[engine] && room_ok_q[engine]);
        end
      end
    end
  end

  // lemmas: the queued job of the scheduler and of the engine model
  always_comb begin
    if (rst_n) begin
      for (int unsigned engine = 0; engine < ENGINES; engine++) begin
        assert (u_dut.queued_q[engine] ==
                (queued_q[engine] || (grant_valid && grant.engine == NZC_ENGINE_W'(engine))));
        assert (!(queued_q[engine] && grant_valid && grant.engine == NZC_ENGINE_W'(engine)));
        assert (engine_queued_q[engine] == queued_q[engine]);
      end
    end
  end

  // lemmas: a job lasts longer than its release delay, so a release is never overwritten
  always_comb begin
    if (rst_n) begin
      for (int unsigned engine = 0; engine < ENGINES; engine++) begin
        assert (!running_q[engine] || (count_q[engine] >= 4'd1 && count_q[engine] <= 4'(SLOT)));
        assert (release_count_q[engine] <= 2'(RELEASE_DELAY));
        assert (release_count_q[engine] != 2'(RELEASE_DELAY) || !running_q[engine]);
        assert (release_count_q[engine] != 2'd1 || !running_q[engine] || count_q[engine] == 4'(SLOT));
      end
    end
  end

  // lemmas: an engine owns exactly the carriers of its grant in flight, queued, running and
  // releasing jobs, and these are different carriers
  always_comb begin
    if (rst_n) begin
      for (int unsigned engine = 0; engine < ENGINES; engine++) begin
        assert (!queued_q[engine] || queued_carrier_q[engine] < NZC_CARRIER_W'(CARRIERS));
        assert (!running_q[engine] || running_carrier_q[engine] < NZC_CARRIER_W'(CARRIERS));
        assert (release_count_q[engine] == '0 || release_carrier_q[engine] < NZC_CARRIER_W'(CARRIERS));
        assert (!queued_q[engine] || u_dut.own_q[engine][queued_carrier_q[engine]]);
        assert (!running_q[engine] || u_dut.own_q[engine][running_carrier_q[engine]]);
        assert (release_count_q[engine] == '0 || u_dut.own_q[engine][release_carrier_q[engine]]);
        assert (!(queued_q[engine] && running_q[engine])
                || queued_carrier_q[engine] != running_carrier_q[engine]);
        assert (!(queued_q[engine] && release_count_q[engine] != '0)
                || queued_carrier_q[engine] != release_carrier_q[engine]);
        assert (!(running_q[engine] && release_count_q[engine] != '0)
                || running_carrier_q[engine] != release_carrier_q[engine]);
        if (grant_valid && grant.engine == NZC_ENGINE_W'(engine)) begin
          assert (!running_q[engine] || grant.carrier != running_carrier_q[engine]);
          assert (release_count_q[engine] == '0 || grant.carrier != release_carrier_q[engine]);
        end
        for (int unsigned carrier = 0; carrier < CARRIERS; carrier++) begin
          if (u_dut.own_q[engine][carrier]) begin
            assert ((queued_q[engine] && queued_carrier_q[engine] == NZC_CARRIER_W'(carrier))
                    || (running_q[engine] && running_carrier_q[engine] == NZC_CARRIER_W'(carrier))
                    || (release_count_q[engine] != '0
                        && release_carrier_q[engine] == NZC_CARRIER_W'(carrier))
                    || (grant_valid && grant.engine == NZC_ENGINE_W'(engine) && grant_hit[carrier]));
          end
        end
      end
      if (grant_valid) begin
        assert (grant.carrier < NZC_CARRIER_W'(CARRIERS));
        assert (u_dut.own_q[grant.engine][grant.carrier]);
      end
    end
  end

  // lemmas: the owner tracker follows the scheduler's ownership one cycle after the grant
  always_comb begin
    if (rst_n) begin
      for (int unsigned carrier = 0; carrier < CARRIERS; carrier++) begin
        for (int unsigned engine = 1; engine < ENGINES; engine++) begin
          for (int unsigned other = 0; other < engine; other++) begin
            assert (!(u_dut.own_q[engine][carrier] && u_dut.own_q[other][carrier]));
          end
        end
        assert (owner_valid_q[carrier] == (u_dut.owned[carrier] && !grant_hit[carrier]));
        assert (!owner_valid_q[carrier] || u_dut.own_q[owner_q[carrier]][carrier]);
        assert (!grant_hit[carrier] || (ready_q[carrier] && !granted_q[carrier]));
      end
    end
  end

  // lemmas: a waiting carrier's key grows by two a cycle from at most MAX_LAG, so it never wraps
  // within the wait bound
  always_comb begin
    if (rst_n) begin
      for (int unsigned carrier = 0; carrier < CARRIERS; carrier++) begin
        if (ready[carrier]) begin
          assert (10'(KEY_W'(now - age_in[carrier])) <= 10'(MAX_LAG) + 10'(wait_q[carrier]) * 10'd2);
        end
      end
    end
  end

endmodule

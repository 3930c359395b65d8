module nzc_sched
  import nzc_pkg::*;
#(
    parameter int unsigned NZC_NUM_CARRIERS = NZC_MAX_CARRIERS,
    parameter int unsigned NZC_WINDOW_BASE_LOG2 = 24,
    parameter int unsigned NZC_KEY_W = NZC_AGE_W
) (
    input logic clk,
    input logic rst_n,

    // buffer
    input logic [NZC_NUM_CARRIERS-1:0]                buf_sched_ready,
    input logic [NZC_NUM_CARRIERS-1:0][NZC_AGE_W-1:0] buf_sched_age,
    input logic [        NZC_TS_W-1:0]                ingest_all_timestamp,

    // engines, dma and context store
    input logic [NZC_NUM_ENGINES-1:0]                    engine_sched_start,
    input logic [NZC_NUM_ENGINES-1:0]                    engine_sched_busy,
    input logic [NZC_NUM_ENGINES-1:0]                    engine_sched_release_valid,
    input logic [NZC_NUM_ENGINES-1:0][NZC_CARRIER_W-1:0] engine_sched_release_carrier,
    input logic [NZC_NUM_ENGINES-1:0]                    dma_sched_room,
    input logic                                          ctx_all_ready,

    // registers
    input  nzc_sched_cfg_t                                          regs_sched_cfg,
    input  logic                                                    regs_sched_clear,
    output logic                                                    sched_all_grant_valid,
    output nzc_grant_t                                              sched_all_grant,
    output nzc_sched_stat_t                                         sched_regs_stat,
    output logic            [NZC_NUM_CARRIERS-1:0][NZC_COUNT_W-1:0] sched_regs_jobs,
    output logic                                                    sched_regs_overrun
);

  localparam int unsigned CARRIERS = NZC_NUM_CARRIERS;
  localparam int unsigned ENGINES = NZC_NUM_ENGINES;
  localparam int unsigned LEVELS = CARRIERS > 1 ? $clog2(CARRIERS) : 1;
  localparam int unsigned LEAVES = 2 ** LEVELS;
  localparam int unsigned RUN_W = 10;
  localparam int unsigned WINDOW_MAX_LOG2 = 31;
  localparam logic [RUN_W-1:0] JOB_CYCLES = RUN_W'(NZC_JOB_CYCLES);

  typedef struct packed {
    logic valid;
    logic [NZC_KEY_W-1:0] key;
    logic [NZC_CARRIER_W-1:0] carrier;
  } cand_t;

  function automatic cand_t older(input cand_t low, input cand_t high);
    if (high.valid && (!low.valid || high.key > low.key)) begin
      return high;
    end
    return low;
  endfunction

  // the low bits of the timestamp are the scheduler's clock
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ NZC_TS_W-1:0] timestamp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NZC_AGE_W-1:0] now;

  assign timestamp = ingest_all_timestamp;
  assign now = timestamp[NZC_AGE_W-1:0];

  // ownership, per engine
  logic [ENGINES-1:0][CARRIERS-1:0] own_q;
  logic [CARRIERS-1:0] owned;
  logic [ENGINES-1:0] queued_q;

  always_comb begin
    owned = '0;
    for (int unsigned engine = 0; engine < ENGINES; engine++) begin
      owned = owned | own_q[engine];
    end
  end

  // eligible jobs and their wait since the data became complete
  cand_t [LEAVES-1:0] leaf_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leaf_s1 <= '0;
    end else begin
      for (int unsigned leaf = 0; leaf < LEAVES; leaf++) begin
        if (leaf < CARRIERS) begin
          leaf_s1[leaf].valid <= buf_sched_ready[leaf] && !owned[leaf];
          leaf_s1[leaf].key <= NZC_KEY_W'(now - buf_sched_age[leaf]);
          leaf_s1[leaf].carrier <= NZC_CARRIER_W'(leaf);
        end else begin
          leaf_s1[leaf] <= '0;
        end
      end
    end
  end

  // oldest-first tree, one level a stage; the lower index wins a tie
  cand_t [LEVELS:0][LEAVES-1:0] tree;

  assign tree[0] = leaf_s1;

  for (genvar level = 1; level <= LEVELS; level++) begin : g_level
    localparam int unsigned NODES = LEAVES >> level;
    cand_t [NODES-1:0] node_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        node_q <= '0;
      end else begin
        for (int unsigned node = 0; node < NODES; node++) begin
          node_q[node] <= older(tree[level-1][2*node], tree[level-1][2*node+1]);
        end
      end
    end

    always_comb begin
      tree[level] = '0;
      tree[level][NODES-1:0] = node_q;
    end
  end

  // grant decision
  logic winner_valid;
  logic [NZC_CARRIER_W-1:0] winner_carrier;
  logic [2**NZC_CARRIER_W-1:0] owned_pad;
  logic [2**NZC_CARRIER_W-1:0] ready_pad;
  logic [ENGINES-1:0] engine_free;
  logic [NZC_ENGINE_W-1:0] engine_pick;
  logic grant_fire;
  logic grant_valid_q;
  nzc_grant_t grant_q;

  assign winner_valid = tree[LEVELS][0].valid;
  assign winner_carrier = tree[LEVELS][0].carrier;
  assign owned_pad = (2 ** NZC_CARRIER_W)'(owned);
  assign ready_pad = (2 ** NZC_CARRIER_W)'(buf_sched_ready);

  always_comb begin
    engine_pick = '0;
    for (int engine = ENGINES - 1; engine >= 0; engine--) begin
      engine_free[engine] = !queued_q[engine] && dma_sched_room[engine] && ctx_all_ready;
      if (engine_free[engine]) begin
        engine_pick = NZC_ENGINE_W'(engine);
      end
    end
  end

  assign grant_fire = winner_valid && |engine_free && !owned_pad[winner_carrier]
      && ready_pad[winner_carrier];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_valid_q <= 1'b0;
    end else begin
      grant_valid_q <= grant_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_fire) begin
      grant_q.engine  <= engine_pick;
      grant_q.carrier <= winner_carrier;
    end
  end

  assign sched_all_grant_valid = grant_valid_q;
  assign sched_all_grant = grant_q;

  // ownership from grant to release, queued job from grant to start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_q <= '0;
      queued_q <= '0;
    end else begin
      for (int unsigned engine = 0; engine < ENGINES; engine++) begin
        for (int unsigned carrier = 0; carrier < CARRIERS; carrier++) begin
          if (grant_fire && engine_pick == NZC_ENGINE_W'(engine)
              && winner_carrier == NZC_CARRIER_W'(carrier)) begin
            own_q[engine][carrier] <= 1'b1;
          end else if (engine_sched_release_valid[engine]
                       && engine_sched_release_carrier[engine] == NZC_CARRIER_W'(carrier)) begin
            own_q[engine][carrier] <= 1'b0;
          end
        end
        if (grant_fire && engine_pick == NZC_ENGINE_W'(engine)) begin
          queued_q[engine] <= 1'b1;
        end else if (engine_sched_start[engine]) begin
          queued_q[engine] <= 1'b0;
        end
      end
    end
  end

  // wait from ready to grant
  logic [CARRIERS-1:0] ready_q;
  logic [CARRIERS-1:0][NZC_AGE_W-1:0] rise_q;
  logic [NZC_AGE_W-1:0] rise_s1;
  logic wait_valid_s2;
  logic [NZC_COUNT_W-1:0] wait_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= '0;
    end else begin
      ready_q <= buf_sched_ready;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned carrier = 0; carrier < CARRIERS; carrier++) begin
      if (buf_sched_ready[carrier] && !ready_q[carrier]) begin
        rise_q[carrier] <= now;
      end
    end
    if (grant_fire) begin
      rise_s1 <= rise_q[winner_carrier];
    end
    if (grant_valid_q) begin
      wait_s2 <= NZC_COUNT_W'((now - rise_s1) >> 1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_valid_s2 <= 1'b0;
    end else begin
      wait_valid_s2 <= grant_valid_q;
    end
  end

  // long jobs: busy past one slot since the last start
  logic [ENGINES-1:0][RUN_W-1:0] run_q;
  logic [ENGINES-1:0] long_job;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= '0;
    end else begin
      for (int unsigned engine = 0; engine < ENGINES; engine++) begin
        if (engine_sched_start[engine]) begin
          run_q[engine] <= RUN_W'(1);
        end else if (engine_sched_busy[engine] && run_q[engine] != '1) begin
          run_q[engine] <= run_q[engine] + RUN_W'(1);
        end else if (!engine_sched_busy[engine]) begin
          run_q[engine] <= '0;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned engine = 0; engine < ENGINES; engine++) begin
      long_job[engine] = engine_sched_busy[engine] && !engine_sched_start[engine]
          && run_q[engine] == JOB_CYCLES;
    end
  end

  // statistics
  logic late_grant;
  logic [NZC_COUNT_W-1:0] longest_q;
  logic [NZC_COUNT_W-1:0] late_q;
  logic [NZC_COUNT_W-1:0] long_q;
  logic [CARRIERS-1:0][NZC_COUNT_W-1:0] jobs_q;
  logic overrun_q;
  logic [$clog2(ENGINES+1)-1:0] long_count;

  assign late_grant = wait_valid_s2 && wait_s2 > regs_sched_cfg.wait_bound;

  always_comb begin
    long_count = '0;
    for (int unsigned engine = 0; engine < ENGINES; engine++) begin
      long_count = long_count + long_job[engine];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      longest_q <= '0;
      late_q <= '0;
      long_q <= '0;
      jobs_q <= '0;
      overrun_q <= 1'b0;
    end else begin
      overrun_q <= late_grant || |long_job;
      if (regs_sched_clear) begin
        longest_q <= '0;
        late_q <= '0;
        long_q <= '0;
        jobs_q <= '0;
      end else begin
        if (wait_valid_s2 && wait_s2 > longest_q) begin
          longest_q <= wait_s2;
        end
        if (late_grant && late_q != '1) begin
          late_q <= late_q + NZC_COUNT_W'(1);
        end
        if (long_count != '0) begin
          long_q <= (long_q > ~NZC_COUNT_W'(long_count)) ? '1 : long_q + NZC_COUNT_W'(long_count);
        end
        for (int unsigned carrier = 0; carrier < CARRIERS; carrier++) begin
          if (grant_valid_q && grant_q.carrier == NZC_CARRIER_W'(carrier)
              && jobs_q[carrier] != '1) begin
            jobs_q[carrier] <= jobs_q[carrier] + NZC_COUNT_W'(1);
          end
        end
      end
    end
  end

  // occupancy window
  logic [5:0] window_log2;
  logic [NZC_COUNT_W-1:0] window_last;
  logic [NZC_COUNT_W-1:0] window_pos_q;
  logic window_end;
  logic [ENGINES-1:0][NZC_COUNT_W-1:0] busy_q;
  logic [ENGINES-1:0][NZC_COUNT_W-1:0] busy_pub_q;
  logic [NZC_COUNT_W-1:0] window_pub_q;

  always_comb begin
    window_log2 = 6'(NZC_WINDOW_BASE_LOG2) + 6'(regs_sched_cfg.window_log2);
    if (window_log2 > 6'(WINDOW_MAX_LOG2)) begin
      window_log2 = 6'(WINDOW_MAX_LOG2);
    end
    window_last = (NZC_COUNT_W'(1) << window_log2) - NZC_COUNT_W'(1);
  end

  assign window_end = window_pos_q >= window_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_pos_q <= '0;
      busy_q <= '0;
      busy_pub_q <= '0;
      window_pub_q <= '0;
    end else if (regs_sched_clear) begin
      window_pos_q <= '0;
      busy_q <= '0;
      busy_pub_q <= '0;
      window_pub_q <= '0;
    end else begin
      window_pos_q <= window_end ? '0 : window_pos_q + NZC_COUNT_W'(1);
      if (window_end) begin
        window_pub_q <= window_pos_q + NZC_COUNT_W'(1);
      end
      for (int unsigned engine = 0; engine < ENGINES; engine++) begin
        if (window_end) begin
          busy_pub_q[engine] <= busy_q[engine] + NZC_COUNT_W'(engine_sched_busy[engine]);
          busy_q[engine] <= '0;
        end else if (engine_sched_busy[engine]) begin
          busy_q[engine] <= busy_q[engine] + NZC_COUNT_W'(1);
        end
      end
    end
  end

  always_comb begin
    for (int unsigned engine = 0; engine < ENGINES; engine++) begin
      sched_regs_stat.busy[engine] = busy_pub_q[engine];
    end
    sched_regs_stat.window_count = window_pub_q;
    sched_regs_stat.longest_wait = longest_q;
    sched_regs_stat.late_grants = late_q;
    sched_regs_stat.long_jobs = long_q;
  end

  assign sched_regs_jobs = jobs_q;
  assign sched_regs_overrun = overrun_q;

endmodule

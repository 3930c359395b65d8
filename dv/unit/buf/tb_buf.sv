module tb_buf;
  import nzc_pkg::*;
  import tb_buf_model_pkg::*;

  // lane model in C
  import "DPI-C" function void nzc_buf_dpi_reset();
  import "DPI-C" function int nzc_buf_dpi_cycle(
    input int side,
    input int carrier,
    input int enable,
    input int hb_count,
    input int unsigned step,
    input int epoch,
    input int valid,
    input int re,
    input int im,
    input int ovr,
    input int gap,
    input int sample_epoch,
    input int los,
    input longint unsigned timestamp
  );
  import "DPI-C" function void nzc_buf_dpi_ctx(
    input int side,
    input int carrier,
    input int seq
  );
  import "DPI-C" function int nzc_buf_dpi_offer(
    input int side,
    input int carrier,
    output int unsigned age
  );
  import "DPI-C" function int nzc_buf_dpi_grant(
    input int side,
    input int carrier,
    output int seq,
    output int flags,
    output int resume,
    output int unsigned sample_number,
    output longint unsigned base_ts,
    output int hb_count
  );
  import "DPI-C" function void nzc_buf_dpi_done(
    input int side,
    input int carrier,
    input int resume
  );
  import "DPI-C" function void nzc_buf_dpi_stat(
    input int side,
    input int carrier,
    output int unsigned dropped_jobs,
    output int occupancy
  );

  localparam int unsigned CARRIERS = 16;
  localparam int unsigned ENGINES = NZC_NUM_ENGINES;
  localparam int unsigned SIDES = 2;
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam logic [NZC_STEP_W-1:0] STEP_ONE = 32'h4000_0000;

  typedef enum {
    POLICY_OLDEST,
    POLICY_RANDOM
  } policy_e;

  typedef struct {
    bit valid;
    bit filled;
    nzc_job_t job;
    int unsigned threshold;
    int unsigned words;
    int unsigned issued;
    longint unsigned next_read;
    longint unsigned end_cycle;
  } engine_job_s;

  typedef struct {
    longint unsigned cycle;
    int unsigned carrier;
    int unsigned addr;
    int unsigned window_start;
    int unsigned threshold;
    bit check_all;
    int unsigned skip_word;
    int unsigned skip_prev;
  } read_s;

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  string test;
  string run_name;
  int unsigned errors;
  int unsigned max_cycles;
  int unsigned seed;

  // shared stimulus
  logic [CARRIERS-1:0] tuner_valid;
  nzc_tsmp_t [CARRIERS-1:0] tuner_sample;
  logic [CARRIERS-1:0] tuner_los;
  logic [NZC_TS_W-1:0] timestamp;
  nzc_buf_cfg_t [CARRIERS-1:0] cfg;
  logic [CARRIERS-1:0] epoch_pulse;
  logic [CARRIERS-1:0] ctx_reset;
  logic [CARRIERS-1:0][NZC_JOB_SEQ_W-1:0] ctx_seq;

  // per side
  logic [SIDES-1:0][CARRIERS-1:0] ready;
  logic [SIDES-1:0][CARRIERS-1:0][NZC_AGE_W-1:0] age;
  logic [SIDES-1:0] grant_valid;
  nzc_grant_t [SIDES-1:0] grant;
  logic [SIDES-1:0][ENGINES-1:0] job_valid;
  nzc_job_t [SIDES-1:0][ENGINES-1:0] job;
  logic [SIDES-1:0][ENGINES-1:0] rd_valid;
  nzc_buf_rd_t [SIDES-1:0][ENGINES-1:0] rd;
  logic [SIDES-1:0][ENGINES-1:0] rd_data_valid;
  logic [SIDES-1:0][ENGINES-1:0][NZC_BUF_DATA_W-1:0] rd_data;
  logic [SIDES-1:0][ENGINES-1:0] done_valid;
  nzc_buf_done_t [SIDES-1:0][ENGINES-1:0] done;
  nzc_buf_stat_t [SIDES-1:0][CARRIERS-1:0] stat;
  logic [SIDES-1:0][CARRIERS-1:0] overflow;

  for (genvar side = 0; side < SIDES; side++) begin : g_side
    nzc_buf #(
        .NZC_NUM_CARRIERS(CARRIERS)
    ) u_dut (
        .clk                  (clk),
        .rst_n                (rst_n),
        .tuner_buf_valid      (tuner_valid),
        .tuner_buf_sample     (tuner_sample),
        .tuner_buf_los        (tuner_los),
        .ingest_all_timestamp (timestamp),
        .regs_buf_cfg         (cfg),
        .regs_buf_epoch       (epoch_pulse),
        .ctx_buf_reset        (ctx_reset),
        .ctx_buf_reset_seq    (ctx_seq),
        .regs_buf_clear       (1'b0),
        .buf_sched_ready      (ready[side]),
        .buf_sched_age        (age[side]),
        .sched_all_grant_valid(grant_valid[side]),
        .sched_all_grant      (grant[side]),
        .buf_engine_job_valid (job_valid[side]),
        .buf_engine_job       (job[side]),
        .engine_buf_rd_valid  (rd_valid[side]),
        .engine_buf_rd        (rd[side]),
        .buf_engine_rd_valid  (rd_data_valid[side]),
        .buf_engine_rd_data   (rd_data[side]),
        .engine_buf_done_valid(done_valid[side]),
        .engine_buf_done      (done[side]),
        .buf_regs_stat        (stat[side]),
        .buf_regs_overflow    (overflow[side])
    );
  end

  // engine reads meeting a waiting word on one carrier's port
  int unsigned port_meets;

  for (genvar c = 0; c < CARRIERS; c++) begin : g_meet
    always @(posedge clk) begin
      if (rst_n && g_side[0].u_dut.g_lane[c].u_lane.pend_valid_q
          && g_side[0].u_dut.g_lane[c].u_lane.engine_lane_rd_valid_s1) begin
        port_meets++;
      end
    end
  end

  // models and testbench state
  buf_lane_model model[SIDES][CARRIERS];
  engine_job_s running[SIDES][ENGINES];
  engine_job_s queued[SIDES][ENGINES];
  nzc_job_t expected_job[SIDES][ENGINES];
  bit expect_job[SIDES][ENGINES];
  read_s reads[SIDES][ENGINES][$];
  nzc_job_t job_log[SIDES][CARRIERS][$];
  bit owned[SIDES][CARRIERS];
  longint unsigned release_at[SIDES][CARRIERS];
  bit blocked[SIDES][CARRIERS];
  int unsigned hold[SIDES];
  int unsigned hold_carrier0[SIDES];
  policy_e policy[SIDES];
  int unsigned grants[SIDES];

  // tuner models
  int unsigned hb[CARRIERS];
  longint unsigned next_sample[CARRIERS];
  int unsigned sample_count[CARRIERS];
  bit gap_next[CARRIERS];
  bit epoch_next[CARRIERS];
  bit los_level[CARRIERS];
  int unsigned ovr_burst[CARRIERS];
  bit random_reads;
  bit read_check_all;
  int unsigned read_checks;
  int unsigned window_checks;

  // test coverage
  int unsigned cover_gap_running;
  int unsigned cover_gap_pending;
  int ctx_lost_job;
  int ctx_lost_job_same;
  int unsigned ctx_lag;
  int unsigned cover_overflow_running;
  int unsigned cover_overflow_jobs;
  int unsigned cover_same_cycle;
  int unsigned cover_disc_jobs;
  int unsigned cover_close_jobs;
  int unsigned cover_ctx_jobs;
  bit overflow_hold_armed = 1;
  int unsigned cover_edge_flags;
  int unsigned cover_epoch_overflow;
  int unsigned cover_flagged_jobs;
  int unsigned cover_close_done;
  longint unsigned stop_at[CARRIERS];
  longint unsigned restart_at[CARRIERS];

  // epochs and overflow events not yet carried by the first job of a later segment
  longint unsigned epoch_due[SIDES][CARRIERS][$];
  longint unsigned overflow_due[SIDES][CARRIERS][$];
  int unsigned cover_carried;

  // start_gap: a stream gap a few samples after a START, RETUNE or overflow
  int unsigned gap_after[CARRIERS];
  int unsigned gap_count[CARRIERS];
  int unsigned gaps_left[CARRIERS];
  int unsigned gap_round[CARRIERS];
  bit overflow_gap_armed[CARRIERS];
  longint unsigned burst_at[CARRIERS];
  int unsigned cover_bursts;
  int unsigned cover_start_gaps;
  int unsigned cover_overflow_gaps;

  // C model: descriptors of last cycle's grants, granted jobs and last cycle's resume reports
  nzc_job_t c_expected_job[SIDES][ENGINES];
  nzc_job_t c_job_log[SIDES][CARRIERS][$];
  bit c_done_valid[SIDES][CARRIERS];
  int unsigned c_done_resume[SIDES][CARRIERS];

  // removal tests: scenario step per carrier, the cycle it was reached and the timestamps at which the
  // checked segments begin
  int unsigned phase[CARRIERS];
  longint unsigned phase_at[CARRIERS];
  longint unsigned own_ts[CARRIERS];
  longint unsigned successor_ts[CARRIERS];
  bit reached[CARRIERS];

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  function automatic logic [31:0] sample_value(input int unsigned carrier, input int unsigned n);
    logic [31:0] x;
    x = 32'(carrier) * 32'h9e37_79b9 ^ 32'(n) * 32'h85eb_ca6b;
    x = x ^ (x >> 15);
    x = x * 32'hc2b2_ae35;
    return x ^ (x >> 13);
  endfunction

  function automatic int unsigned advance_of(input nzc_job_t j, input int unsigned threshold);
    logic [31:0] h;
    h = sample_value(32'(j.carrier) + 99, j.sample_number);
    return threshold - 60 + int'(h % 9);
  endfunction

  function automatic void fail(input string what);
    errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", cycle, what);
  endfunction

  // tuner control helpers
  function automatic void start_carrier(input int unsigned c, input int unsigned k,
                                        input logic [NZC_STEP_W-1:0] step,
                                        input int unsigned delay);
    cfg[c].enable = 1'b1;
    cfg[c].hb_count = NZC_HB_W'(k);
    cfg[c].step = step;
    hb[c] = k;
    epoch_pulse[c] = 1'b1;
    epoch_next[c] = 1'b1;
    next_sample[c] = cycle + delay;
    for (int unsigned side = 0; side < SIDES; side++) epoch_due[side][c].push_back(timestamp);
  endfunction

  function automatic void stop_carrier(input int unsigned c);
    cfg[c].enable = 1'b0;
  endfunction

  // flag the sample at the window end (even jobs) or just after it (odd jobs)
  function automatic void mark_window_edge(input int unsigned c);
    int unsigned last_index;
    int unsigned parity;
    if (model[0][c].chain != STATE_HAVE || model[0][c].segs.size() == 0) return;
    last_index = (model[0][c].window_start() + model[0][c].head_threshold() - 1) % NZC_BUF_SAMPLES;
    parity = model[0][c].jobs % 2;
    if (model[0][c].widx == (last_index + parity) % NZC_BUF_SAMPLES) begin
      if ((model[0][c].jobs / 2) % 2 == 0) tuner_sample[c].ovr = 1'b1;
      else tuner_los[c] = 1'b1;
      cover_edge_flags++;
    end
  endfunction

  // tuner outputs for this cycle
  function automatic void drive_tuners();
    for (int unsigned c = 0; c < CARRIERS; c++) begin
      tuner_valid[c] = 1'b0;
      tuner_sample[c] = '0;
      tuner_los[c] = los_level[c];
      if (cfg[c].enable && cycle == next_sample[c]) begin
        tuner_valid[c] = 1'b1;
        tuner_sample[c].smp = sample_value(c, sample_count[c]);
        tuner_sample[c].gap = gap_next[c];
        tuner_sample[c].epoch = epoch_next[c];
        tuner_sample[c].ovr = ovr_burst[c] != 0;
        if (ovr_burst[c] != 0) ovr_burst[c]--;
        if (test == "flags") mark_window_edge(c);
        gap_next[c]   = 1'b0;
        epoch_next[c] = 1'b0;
        sample_count[c]++;
        next_sample[c] = cycle + (64'd1 << (hb[c] + 1));
      end
    end
  endfunction

  // every epoch and overflow event goes on the first job of the first segment taken after it that
  // gives a job, whatever records were removed in between
  function automatic void check_carried(input int unsigned side, input nzc_job_t j);
    int unsigned c;
    c = int'(j.carrier);
    if (j.flags.close || !j.flags.disc) return;
    while (epoch_due[side][c].size() > 0 && epoch_due[side][c][0] <= j.base_ts) begin
      void'(epoch_due[side][c].pop_front());
      cover_carried++;
      if (!j.flags.epoch) begin
        fail($sformatf("side %0d carrier %0d job %0d: first job after an epoch without flags.epoch",
                       side, c, j.seq));
      end
    end
    while (overflow_due[side][c].size() > 0 && overflow_due[side][c][0] <= j.base_ts) begin
      void'(overflow_due[side][c].pop_front());
      cover_carried++;
      if (!j.flags.overflow) begin
        fail($sformatf(
             "side %0d carrier %0d job %0d: first job after an overflow without flags.overflow",
             side, c, j.seq));
      end
    end
  endfunction

  // output checks against the models, before this cycle's inputs
  function automatic void check_outputs();
    for (int unsigned side = 0; side < SIDES; side++) begin
      for (int unsigned c = 0; c < CARRIERS; c++) begin
        if (ready[side][c] !== 1'(model[side][c].ready)) begin
          fail($sformatf(
               "side %0d carrier %0d ready %0b, model %0b",
               side,
               c,
               ready[side][c],
               model[side][c].ready
               ));
        end else if (ready[side][c] && age[side][c] !== model[side][c].age) begin
          fail($sformatf(
               "side %0d carrier %0d age %h, model %h", side, c, age[side][c], model[side][c].age));
        end
        if (overflow[side][c] === 1'b1) overflow_due[side][c].push_back(timestamp);
        if (stat[side][c].dropped_jobs !== model[side][c].dropped
            || stat[side][c].high_water !== 13'(model[side][c].high_water)
            || overflow[side][c] !== 1'(model[side][c].overflow_pulse)) begin
          fail($sformatf(
               "side %0d carrier %0d stat %0d/%0d/%0b, model %0d/%0d/%0b",
               side,
               c,
               stat[side][c].dropped_jobs,
               stat[side][c].high_water,
               overflow[side][c],
               model[side][c].dropped,
               model[side][c].high_water,
               model[side][c].overflow_pulse
               ));
        end
      end
      for (int unsigned e = 0; e < ENGINES; e++) begin
        if (job_valid[side][e] !== 1'(expect_job[side][e])) begin
          fail($sformatf("side %0d engine %0d job valid %0b", side, e, job_valid[side][e]));
        end else if (expect_job[side][e]) begin
          if (job[side][e] !== expected_job[side][e]) begin
            fail(
                $sformatf(
                "side %0d engine %0d job %p, model %p", side, e, job[side][e], expected_job[side][e]
                ));
          end
          if (job[side][e] !== c_expected_job[side][e]) begin
            fail($sformatf(
                 "side %0d engine %0d job %p, C model %p",
                 side,
                 e,
                 job[side][e],
                 c_expected_job[side][e]
                 ));
          end
          job_log[side][job[side][e].carrier].push_back(job[side][e]);
          check_carried(side, job[side][e]);
          if (job[side][e].flags.disc) cover_disc_jobs++;
          if (job[side][e].flags.close) cover_close_jobs++;
          if (job[side][e].flags.ctx_reset) cover_ctx_jobs++;
          if (job[side][e].flags.overflow) cover_overflow_jobs++;
          if (job[side][e].flags.overflow && job[side][e].flags.epoch) cover_epoch_overflow++;
          if (job[side][e].flags.ovr || job[side][e].flags.los) cover_flagged_jobs++;
          queued[side][e].job = job[side][e];
          queued[side][e].filled = 1'b1;
        end
        expect_job[side][e] = 1'b0;
      end
    end
  endfunction

  // read data three cycles after the request
  function automatic void check_reads();
    for (int unsigned side = 0; side < SIDES; side++) begin
      for (int unsigned e = 0; e < ENGINES; e++) begin
        bit due;
        due = reads[side][e].size() > 0 && reads[side][e][0].cycle + 3 == cycle;
        if (rd_data_valid[side][e] !== 1'(due)) begin
          fail($sformatf(
               "side %0d engine %0d read valid %0b, expected %0b",
               side,
               e,
               rd_data_valid[side][e],
               due
               ));
        end
        if (due) begin
          read_s r;
          r = reads[side][e].pop_front();
          for (int unsigned j = 0; j < 8; j++) begin
            int unsigned index;
            int unsigned offset;
            index  = r.addr * 8 + j;
            offset = (index + NZC_BUF_SAMPLES - r.window_start) % NZC_BUF_SAMPLES;
            if (r.check_all ? model[side][r.carrier].written[index] && r.addr != r.skip_word
                              && r.addr != r.skip_prev : offset < r.threshold) begin
              read_checks++;
              if (rd_data[side][e][32*j+:32] !== model[side][r.carrier].value[index]) begin
                fail($sformatf(
                     "side %0d carrier %0d index %0d read %h, expected %h",
                     side,
                     r.carrier,
                     index,
                     rd_data[side][e][32*j+:32],
                     model[side][r.carrier].value[index]
                     ));
              end
            end
          end
        end
      end
    end
  endfunction

  // engines: one queued and one running job each
  function automatic void run_engines();
    for (int unsigned side = 0; side < SIDES; side++) begin
      for (int unsigned c = 0; c < CARRIERS; c++) begin
        if (owned[side][c] && release_at[side][c] == cycle) owned[side][c] = 0;
      end
      for (int unsigned e = 0; e < ENGINES; e++) begin
        rd_valid[side][e] = 1'b0;
        rd[side][e] = '0;
        done_valid[side][e] = 1'b0;
        done[side][e] = '0;
        if (running[side][e].valid && running[side][e].end_cycle == cycle) begin
          nzc_job_t j;
          j = running[side][e].job;
          // a close job reports its own resume index, which the lane ignores
          done_valid[side][e] = 1'b1;
          done[side][e].carrier = j.carrier;
          done[side][e].resume = j.flags.close ? j.resume
              : NZC_BUF_IDX_W'(j.resume + advance_of(j, running[side][e].threshold));
          if (j.flags.close) cover_close_done++;
          release_at[side][j.carrier] = cycle + 8;
          running[side][e].valid = 0;
        end
        if (!running[side][e].valid && queued[side][e].valid && queued[side][e].filled) begin
          int unsigned extra;
          running[side][e] = queued[side][e];
          queued[side][e].valid = 0;
          queued[side][e].filled = 0;
          extra = hold[side];
          if (running[side][e].job.carrier == 0) extra += hold_carrier0[side];
          running[side][e].end_cycle = cycle + (running[side][e].job.flags.close ? 64 : 576) + extra;
          running[side][e].next_read = cycle + 2;
          running[side][e].issued = 0;
          running[side][e].words = running[side][e].job.flags.close ? 0
              : ((32'(running[side][e].job.resume) + NZC_BUF_SAMPLES - 48) % 8
                 + running[side][e].threshold + 7) / 8;
        end
        if (random_reads) begin
          if (cycle % 4 == 0 && $urandom_range(0, 3) != 0) begin
            read_s r;
            rd_valid[side][e] = 1'b1;
            r.carrier = 2 * $urandom_range(0, CARRIERS / 2 - 1) + e;
            r.addr = $urandom_range(0, NZC_BUF_WORDS - 1);
            r.cycle = cycle;
            r.check_all = 1;
            r.skip_word = model[side][r.carrier].widx / 8;
            r.skip_prev = (model[side][r.carrier].widx + NZC_BUF_SAMPLES - 2) % NZC_BUF_SAMPLES / 8;
            rd[side][e].carrier = NZC_CARRIER_W'(r.carrier);
            rd[side][e].addr = NZC_BUF_ADDR_W'(r.addr);
            reads[side][e].push_back(r);
          end
        end else if (running[side][e].valid && running[side][e].issued < running[side][e].words
                     && cycle >= running[side][e].next_read) begin
          read_s r;
          int unsigned ws;
          ws = (32'(running[side][e].job.resume) + NZC_BUF_SAMPLES - 48) % NZC_BUF_SAMPLES;
          r.cycle = cycle;
          r.carrier = running[side][e].job.carrier;
          r.addr = (ws / 8 + running[side][e].issued) % NZC_BUF_WORDS;
          r.window_start = ws;
          r.threshold = running[side][e].threshold;
          r.check_all = 0;
          rd_valid[side][e] = 1'b1;
          rd[side][e].carrier = running[side][e].job.carrier;
          rd[side][e].addr = NZC_BUF_ADDR_W'(r.addr);
          reads[side][e].push_back(r);
          running[side][e].issued++;
          running[side][e].next_read = cycle + 4;
          window_checks++;
        end
      end
    end
  endfunction

  // grants: one a cycle, to an engine with no queued job
  function automatic void run_scheduler();
    for (int unsigned side = 0; side < SIDES; side++) begin
      int best;
      int free_engine;
      int unsigned best_wait;
      int unsigned count;
      grant_valid[side] = 1'b0;
      grant[side] = '0;
      free_engine = -1;
      for (int e = ENGINES - 1; e >= 0; e--) begin
        if (!queued[side][e].valid) free_engine = e;
      end
      best = -1;
      best_wait = 0;
      count = 0;
      for (int c = 0; c < CARRIERS; c++) begin
        if (ready[side][c] && !owned[side][c] && !blocked[side][c]) begin
          int unsigned wait_time;
          wait_time = 32'(timestamp) - age[side][c];
          count++;
          if (policy[side] == POLICY_OLDEST) begin
            if (best < 0 || wait_time > best_wait) begin
              best = c;
              best_wait = wait_time;
            end
          end else if (best < 0 || $urandom_range(0, count - 1) == 0) begin
            best = c;
          end
        end
      end
      if (free_engine >= 0 && best >= 0 && !random_reads) begin
        grant_valid[side] = 1'b1;
        grant[side].engine = NZC_ENGINE_W'(free_engine);
        grant[side].carrier = NZC_CARRIER_W'(best);
        owned[side][best] = 1;
        release_at[side][best] = 0;
        queued[side][free_engine].valid = 1;
        queued[side][free_engine].filled = 0;
        queued[side][free_engine].threshold = model[side][best].head_threshold();
        expected_job[side][free_engine] = model[side][best].descriptor();
        expected_job[side][free_engine].carrier = NZC_CARRIER_W'(best);
        expect_job[side][free_engine] = 1'b1;
        grants[side]++;
      end
    end
  endfunction

  function automatic void step_models();
    for (int unsigned side = 0; side < SIDES; side++) begin
      for (int unsigned c = 0; c < CARRIERS; c++) begin
        lane_in_s in;
        in.valid = tuner_valid[c];
        in.sample = tuner_sample[c];
        in.los = tuner_los[c];
        in.ts = timestamp;
        in.cfg = cfg[c];
        in.epoch_pulse = epoch_pulse[c];
        in.grant = grant_valid[side] && grant[side].carrier == NZC_CARRIER_W'(c);
        in.done_valid = 0;
        in.done_resume = 0;
        for (int unsigned e = 0; e < ENGINES; e++) begin
          if (done_valid[side][e] && done[side][e].carrier == NZC_CARRIER_W'(c)) begin
            in.done_valid  = 1;
            in.done_resume = done[side][e].resume;
          end
        end
        model[side][c].step(in);
      end
    end
  endfunction

  function automatic void grant_c_model(input int unsigned side);
    int unsigned c;
    int unsigned e;
    int seq;
    int flags;
    int resume;
    int unsigned sample_number;
    longint unsigned base_ts;
    int hb_count;
    nzc_job_t j;
    c = int'(grant[side].carrier);
    e = int'(grant[side].engine);
    if (nzc_buf_dpi_grant(side, c, seq, flags, resume, sample_number, base_ts, hb_count) < 0) begin
      fail($sformatf("side %0d: grant of carrier %0d, which the C model has no job for", side, c));
    end
    j = '0;
    j.carrier = NZC_CARRIER_W'(c);
    j.seq = NZC_JOB_SEQ_W'(seq);
    j.flags = nzc_job_flags_t'(flags[$bits(nzc_job_flags_t)-1:0]);
    j.resume = NZC_BUF_IDX_W'(resume);
    j.sample_number = sample_number;
    j.base_ts = base_ts;
    j.hb_count = NZC_HB_W'(hb_count);
    c_expected_job[side][e] = j;
    c_job_log[side][c].push_back(j);
  endfunction

  // the C model takes the inputs of a cycle, its context reports and grant, then the resume reports of the
  // cycle before, which the lane registers at its input. ready may lag the model's offer but never lead it
  function automatic void step_c_models();
    for (int unsigned side = 0; side < SIDES; side++) begin
      for (int unsigned c = 0; c < CARRIERS; c++) begin
        void'(nzc_buf_dpi_cycle(
            side,
            c,
            int'(cfg[c].enable),
            int'(cfg[c].hb_count),
            cfg[c].step,
            int'(epoch_pulse[c]),
            int'(tuner_valid[c]),
            int'(tuner_sample[c].smp.re),
            int'(tuner_sample[c].smp.im),
            int'(tuner_sample[c].ovr),
            int'(tuner_sample[c].gap),
            int'(tuner_sample[c].epoch),
            int'(tuner_los[c]),
            timestamp
        ));
        if (ctx_reset[c]) nzc_buf_dpi_ctx(side, c, int'(ctx_seq[c]));
      end
      if (grant_valid[side]) grant_c_model(side);
      for (int unsigned c = 0; c < CARRIERS; c++) begin
        if (c_done_valid[side][c]) nzc_buf_dpi_done(side, c, int'(c_done_resume[side][c]));
        c_done_valid[side][c] = 0;
      end
      for (int unsigned e = 0; e < ENGINES; e++) begin
        if (done_valid[side][e]) begin
          c_done_valid[side][done[side][e].carrier]  = 1;
          c_done_resume[side][done[side][e].carrier] = int'(done[side][e].resume);
        end
      end

      for (int unsigned c = 0; c < CARRIERS; c++) begin
        int offered;
        int unsigned model_age;
        bit granted;
        offered = nzc_buf_dpi_offer(side, c, model_age);
        granted = grant_valid[side] && grant[side].carrier == NZC_CARRIER_W'(c);
        if (ready[side][c] && !granted) begin
          if (offered == 0) begin
            fail($sformatf("side %0d carrier %0d ready without a C model job", side, c));
          end else if (offered == 1 && age[side][c] !== model_age) begin
            fail($sformatf(
                 "side %0d carrier %0d age %h, C model %h", side, c, age[side][c], model_age));
          end
        end
      end
    end
  endfunction

  // the latest job of c granted on either side, so the report never comes after its flagged job
  function automatic int unsigned lead_job(input int unsigned c);
    int unsigned seq0;
    int unsigned seq1;
    seq0 = model[0][c].seq;
    seq1 = model[1][c].seq;
    return ((seq0 + 256 - seq1) % 256 < 128 ? seq0 + 255 : seq1 + 255) % 256;
  endfunction

  // context reports reach the models before the grants of their cycle
  function automatic void apply_reports();
    for (int unsigned side = 0; side < SIDES; side++) begin
      for (int unsigned c = 0; c < CARRIERS; c++) begin
        if (ctx_reset[c]) model[side][c].ctx_report(ctx_seq[c]);
      end
    end
  endfunction

  function automatic void hold_grants(input int unsigned c, input bit held);
    for (int unsigned side = 0; side < SIDES; side++) blocked[side][c] = held;
  endfunction

  function automatic void next_phase(input int unsigned c);
    phase[c]++;
    phase_at[c] = cycle;
  endfunction

  // c holds exactly records records, and its last is open with exactly length samples
  function automatic bit short_last(input int unsigned c, input int unsigned records,
                                    input int unsigned length);
    return model[0][c].segs.size() == records && !model[0][c].segs[$].closed
        && model[0][c].segs[$].length == length;
  endfunction

  // a record begun after an overflow is removed by a STOP while short, and so is the record begun at
  // the next START. The first removal gives the head its close bit and the second finds it set
  function automatic void stop_remove_step(input int unsigned c);
    case (phase[c])
      0, 2:
      if (short_last(c, 2, 20)) begin
        if (phase[c] == 2) reached[c] = model[0][c].segs[0].close;
        stop_carrier(c);
        next_phase(c);
      end
      1, 3:
      if (cycle == phase_at[c] + 200) begin
        start_carrier(c, hb[c], cfg[c].step, 37);
        if (phase[c] == 3) successor_ts[c] = timestamp;
        next_phase(c);
      end
      default: ;
    endcase
  endfunction

  // the head is followed by a long record and by a short one begun after an overflow. A STOP removes
  // the short one and sets the close bit of the long one, which a second STOP with no sample written
  // since keeps
  function automatic void stop_keep_step(input int unsigned c);
    case (phase[c])
      0:
      if (model[0][c].segs.size() == 1 && model[0][c].segs[0].length == 2000) begin
        start_carrier(c, hb[c], cfg[c].step, 1 << (hb[c] + 1));
        own_ts[c] = timestamp;
        next_phase(c);
      end
      1:
      if (short_last(c, 3, 20)) begin
        stop_carrier(c);
        next_phase(c);
      end
      2:
      if (cycle == phase_at[c] + 100) begin
        start_carrier(c, hb[c], cfg[c].step, 2000);
        next_phase(c);
      end
      3:
      if (cycle == phase_at[c] + 300) begin
        reached[c] = model[0][c].segs.size() == 2 && model[0][c].segs[1].close;
        stop_carrier(c);
        next_phase(c);
      end
      4:
      if (cycle == phase_at[c] + 100) begin
        start_carrier(c, hb[c], cfg[c].step, 37);
        successor_ts[c] = timestamp;
        next_phase(c);
      end
      default: ;
    endcase
  endfunction

  // a record begun after an overflow becomes the head while short and is stopped, so its close job is
  // granted before it gave a data job. carrier 0 starts again after that grant, carrier 1 before it,
  // while its grants are held
  function automatic void close_grant_step(input int unsigned c);
    case (phase[c])
      0:
      if (model[0][c].segs.size() == 1 && model[0][c].segs[0].overflow
          && !model[0][c].segs[0].closed && model[0][c].segs[0].length >= 20) begin
        stop_carrier(c);
        if (c == 1) hold_grants(c, 1);
        next_phase(c);
      end
      1:
      if (c == 0 ? model[0][c].close_jobs != 0 : cycle == phase_at[c] + 200) begin
        if (c == 1) begin
          start_carrier(c, hb[c], cfg[c].step, 37);
          successor_ts[c] = timestamp;
        end
        next_phase(c);
      end
      2:
      if (c == 0 && cycle == phase_at[c] + 200) begin
        start_carrier(c, hb[c], cfg[c].step, 37);
        successor_ts[c] = timestamp;
        next_phase(c);
      end else if (c == 1 && short_last(c, 2, 100)) begin
        hold_grants(c, 0);
        next_phase(c);
      end
      default: ;
    endcase
  endfunction

  // test scenarios: per-cycle stimulus decisions
  function automatic void scenario();
    epoch_pulse = '0;
    ctx_reset   = '0;
    ctx_seq     = '0;
    case (test)
      "disc": begin
        if (cycle % 9973 == 5000) begin
          for (int unsigned c = 0; c < CARRIERS; c++) gap_next[c] = 1'b1;
        end
        if ($urandom_range(0, 4999) == 0) begin
          int unsigned c;
          c = $urandom_range(0, CARRIERS - 1);
          if (cfg[c].enable) begin
            if ($urandom_range(0, 2) == 0) stop_carrier(c);
            else start_carrier(c, hb[c], cfg[c].step, 37);
          end else begin
            start_carrier(c, hb[c], cfg[c].step, 41);
          end
        end
        if ($urandom_range(0, 2999) == 0) begin
          int unsigned c;
          c = $urandom_range(0, CARRIERS - 1);
          // one report per lost job, as the context store sends them
          if (!model[0][c].ctx_pending && !model[1][c].ctx_pending) begin
            ctx_reset[c] = 1'b1;
            ctx_seq[c] = NZC_JOB_SEQ_W'(lead_job(c));
          end
        end
        if ($urandom_range(0, 999) == 0) ovr_burst[$urandom_range(0, CARRIERS-1)] = 20;
        if ($urandom_range(0, 1999) == 0) begin
          int unsigned c;
          c = $urandom_range(0, CARRIERS - 1);
          los_level[c] = !los_level[c];
        end
      end
      "gap_running": begin
        if (running[0][0].valid && running[0][0].job.carrier == 0 && cycle > 20000
            && cover_gap_running == 0 && cycle + 300 < running[0][0].end_cycle) begin
          gap_next[0] = 1'b1;
          cover_gap_running++;
        end
      end
      "ctx_seq": begin
        // side 1 holds carrier 0 back; the report names the job side 0 granted last, which side 1
        // has not granted yet
        blocked[1][0] = cycle >= 20000 && cycle < 26000;
        if (cycle >= 23000 && ctx_lost_job < 0 && blocked[1][0]
            && model[0][0].seq != model[1][0].seq) begin
          ctx_lost_job = int'(lead_job(0));
          ctx_lag = (model[0][0].seq + 256 - model[1][0].seq) % 256;
          ctx_reset[0] = 1'b1;
          ctx_seq[0] = NZC_JOB_SEQ_W'(ctx_lost_job);
        end
        // a report on carrier 1 naming its running job on both sides
        if (cycle >= 30000 && ctx_lost_job_same < 0 && model[0][1].seq == model[1][1].seq
            && model[0][1].seq != 0) begin
          ctx_reset[1] = 1'b1;
          ctx_seq[1] = NZC_JOB_SEQ_W'(lead_job(1));
          ctx_lost_job_same = int'(lead_job(1));
        end
      end
      "gap_pending": begin
        // side 1 holds grants of carrier 0, so the gap lands between threshold and grant
        blocked[1][0] = cycle >= 20000 && cycle < 26000;
        if (cycle == 23000) begin
          gap_next[0] = 1'b1;
          if (ready[1][0]) cover_gap_pending++;
        end
      end
      "overflow_idle": begin
        blocked[0][0] = cycle >= 5000 && cycle < 30000;
        blocked[1][0] = cycle >= 5000 && cycle < 30000;
        // a retune while full: its first sample is dropped, the epoch must survive
        if (cycle == 25000) start_carrier(0, hb[0], cfg[0].step, 37);
      end
      "overflow_running": begin
        // hold the first job of carrier 0 that starts after cycle 8000
        hold_carrier0[0] = (cycle >= 8000 && cover_overflow_jobs == 0 && overflow_hold_armed) ? 25000 : 0;
        hold_carrier0[1] = hold_carrier0[0];
        for (int e = 0; e < ENGINES; e++) begin
          if (running[0][e].valid && running[0][e].job.carrier == 0
              && running[0][e].end_cycle > cycle + 1000) begin
            overflow_hold_armed = 0;
          end
        end
        for (int e = 0; e < ENGINES; e++) begin
          if (running[0][e].valid && running[0][e].job.carrier == 0 && overflow[0][0]) begin
            cover_overflow_running++;
          end
        end
      end
      "stop_running": begin
        // carrier 0 stopped in mid-job and restarted after its close job, carrier 1 restarted before
        // its close job is granted, carrier 2 stopped right after a release
        for (int unsigned c = 0; c < 2; c++) begin
          if (stop_at[c] == 0 && cycle > 20000 + 4000 * c) begin
            for (int e = 0; e < ENGINES; e++) begin
              if (running[0][e].valid && !running[0][e].job.flags.close
                  && running[0][e].job.carrier == NZC_CARRIER_W'(c)
                  && cycle + 300 < running[0][e].end_cycle) begin
                stop_carrier(c);
                stop_at[c] = cycle;
                restart_at[c] = cycle + (c == 0 ? 3000 : 100);
              end
            end
          end
          if (stop_at[c] != 0 && cycle == restart_at[c]) start_carrier(c, hb[c], cfg[c].step, 37);
        end
        if (stop_at[2] == 0 && cycle > 30000 && release_at[0][2] == cycle) begin
          stop_carrier(2);
          stop_at[2] = cycle;
        end
      end
      "start_gap": begin
        for (int unsigned c = 0; c < CARRIERS; c++) begin
          int unsigned limit;
          limit = hb[c] == 1 ? 590 : 200;
          // START, STOP and START again, then RETUNE, each followed by gaps before the first job
          // carriers 4 and 5 restart in a burst of epochs whose head removal meets a new segment
          if (cycle == 64000 + 211 * c && (c == 4 || c == 5) && model[0][c].segs.size() == 0) begin
            burst_at[c] = cycle;
          end
          if (burst_at[c] != 0 && cycle == burst_at[c]) start_carrier(c, hb[c], cfg[c].step, 1);
          if (burst_at[c] != 0 && cycle == burst_at[c] + 2) begin
            start_carrier(c, hb[c], cfg[c].step, c == 4 ? 1 : 3);
          end
          if (burst_at[c] != 0 && cycle == burst_at[c] + 4 && c == 4) begin
            start_carrier(c, hb[c], cfg[c].step, 1);
            cover_bursts++;
          end
          if (burst_at[c] != 0 && cycle == burst_at[c] + 2 && c == 5) cover_bursts++;
          if (cycle == 40 + 211 * c || (cycle == 64000 + 211 * c && burst_at[c] == 0)
              || cycle == 120000 + 211 * c) begin
            start_carrier(c, hb[c], cfg[c].step, 30 + c);
            gap_count[c] = sample_count[c];
            gap_after[c] = 1 + (c * 73 + gap_round[c] * 151) % limit;
            gaps_left[c] = 1 + (c + gap_round[c]) % 3;
            gap_round[c]++;
          end
          if (cycle == 60000 + 211 * c) stop_carrier(c);
          if (gaps_left[c] != 0 && sample_count[c] - gap_count[c] == gap_after[c]) begin
            gap_next[c] = 1'b1;
            gaps_left[c]--;
            gap_count[c] = sample_count[c];
            gap_after[c] = 1 + (c + gaps_left[c] * 5) % 8;
            cover_start_gaps++;
          end
        end
        // carriers 0 and 1 overflow, and their first segment after it ends early, in a gap on
        // carrier 0 and a STOP on carrier 1, which starts again later
        for (int unsigned c = 0; c < 2; c++) begin
          blocked[0][c] = cycle >= 150000 && cycle < 170000;
          blocked[1][c] = blocked[0][c];
          if (cycle == 150000) overflow_gap_armed[c] = 1'b1;
          if (overflow_gap_armed[c] && model[0][c].segs.size() > 1 && model[0][c].segs[$].overflow
              && !model[0][c].segs[$].closed && model[0][c].segs[$].length == 1 + 49 * c) begin
            if (c == 0) gap_next[c] = 1'b1;
            else stop_carrier(c);
            overflow_gap_armed[c] = 1'b0;
            cover_overflow_gaps++;
          end
        end
        if (cycle == 178000) start_carrier(1, hb[1], cfg[1].step, 30);
      end
      "stop_remove", "stop_keep", "close_grant": begin
        // grants held from the START to the first overflow, so the next record begins with the flag
        for (int unsigned c = 0; c < 2; c++) begin
          if (cycle == 40 + 50 * c) begin
            start_carrier(c, hb[c], cfg[c].step, 30);
            hold_grants(c, 1);
          end
          if (model[0][c].overflow_pulse) hold_grants(c, 0);
          if (test == "stop_remove") stop_remove_step(c);
          else if (test == "stop_keep") stop_keep_step(c);
          else close_grant_step(c);
        end
      end
      "start_prime": begin
        if (cycle >= 40 && cycle < 40 + CARRIERS * 97 && (cycle - 40) % 97 == 0) begin
          int unsigned c;
          c = (cycle - 40) / 97;
          start_carrier(c, 2 + c % 3, STEP_ONE + 32'(c) * 32'h0400_0000, 30 + c);
        end
        if (cycle == 30000) start_carrier(3, 2, STEP_ONE + 32'h2000_0000, 33);
        if (cycle == 45000) stop_carrier(5);
        if (cycle == 47000) start_carrier(5, 1, STEP_ONE, 35);
      end
      default: ;
    endcase
  endfunction

  function automatic void check_same_cycle();
    int unsigned words;
    words = 0;
    for (int unsigned c = 0; c < CARRIERS; c++) begin
      if (tuner_valid[c] && model[0][c].widx % 8 == 7) words++;
    end
    if (words > 1) cover_same_cycle++;
  endfunction

  function automatic void setup();
    int unsigned step_value;
    for (int unsigned side = 0; side < SIDES; side++) begin
      hold[side] = 0;
      hold_carrier0[side] = 0;
      policy[side] = side == 0 ? POLICY_OLDEST : POLICY_RANDOM;
      grants[side] = 0;
      for (int unsigned c = 0; c < CARRIERS; c++) begin
        model[side][c] = new();
        owned[side][c] = 0;
        release_at[side][c] = 0;
        blocked[side][c] = 0;
      end
      for (int unsigned c = 0; c < CARRIERS; c++) c_done_valid[side][c] = 0;
      for (int unsigned e = 0; e < ENGINES; e++) begin
        running[side][e].valid = 0;
        queued[side][e].valid = 0;
        queued[side][e].filled = 0;
        expect_job[side][e] = 0;
        c_expected_job[side][e] = '0;
      end
    end
    cfg = '0;
    for (int unsigned c = 0; c < CARRIERS; c++) begin
      hb[c] = 1;
      next_sample[c] = 0;
      sample_count[c] = 0;
      gap_next[c] = 0;
      epoch_next[c] = 0;
      los_level[c] = 0;
      ovr_burst[c] = 0;
    end
    random_reads = 0;
    max_cycles   = 120_000;
    if (!$value$plusargs("step=%d", step_value)) step_value = STEP_ONE;

    // the mix loads two engines to about 90% at s = 1
    case (test)
      "form", "flags", "disc", "gap_running", "gap_pending", "ctx_seq", "overflow_idle",
          "overflow_running", "stop_running": begin
        for (int unsigned c = 0; c < CARRIERS; c++) begin
          int unsigned k;
          k = c < 2 ? 1 : c < 6 ? 2 : c < 12 ? 3 : 6;
          if (test != "form" && test != "flags") k = c < 2 ? 1 : c < 6 ? 3 : 4;
          cfg[c].enable = 1'b1;
          cfg[c].hb_count = NZC_HB_W'(k);
          cfg[c].step = step_value;
          hb[c] = k;
          next_sample[c] = 10 + c * 3;
        end
        if (test == "form") begin
          hold[1] = 40;
          max_cycles = 200_000;
        end
        if (test == "overflow_idle" || test == "overflow_running") policy[1] = POLICY_OLDEST;
        if (test == "disc" || test == "gap_running" || test == "stop_running") begin
          // slower engines on side 1; random order could starve a fast carrier into overflow
          hold[1]   = 300;
          policy[1] = POLICY_OLDEST;
        end
      end
      "start_gap": begin
        for (int unsigned c = 0; c < CARRIERS; c++) begin
          hb[c] = c < 2 ? 1 : c < 6 ? 3 : 4;
          cfg[c].hb_count = NZC_HB_W'(hb[c]);
          cfg[c].step = step_value;
        end
        policy[1]  = POLICY_OLDEST;
        max_cycles = 200_000;
      end
      "fill90": begin
        for (int unsigned c = 0; c < CARRIERS; c++) begin
          cfg[c].enable = 1'b1;
          cfg[c].hb_count = 2;
          cfg[c].step = 32'h5000_0000;
          hb[c] = 2;
          next_sample[c] = 16;
        end
        policy[1]  = POLICY_OLDEST;
        max_cycles = 200_000;
      end
      "start_prime": begin
        max_cycles = 80_000;
      end
      "stop_remove", "stop_keep", "close_grant": begin
        for (int unsigned c = 0; c < 2; c++) begin
          hb[c] = 1 + c;
          cfg[c].hb_count = NZC_HB_W'(hb[c]);
          cfg[c].step = test == "close_grant" ? 32'h8000_0000 : STEP_ONE;
        end
        policy[1]  = POLICY_OLDEST;
        max_cycles = 100_000;
      end
      "read_rate": begin
        for (int unsigned c = 0; c < CARRIERS; c++) begin
          cfg[c].enable = 1'b1;
          cfg[c].hb_count = 1;
          cfg[c].step = STEP_ONE;
          hb[c] = 1;
          next_sample[c] = 8 + c % 4;
        end
        random_reads = 1;
        max_cycles   = 40_000;
      end
      default: begin
        $display("NZC_RESULT FAIL %s unknown test %s", run_name, test);
        $finish;
      end
    endcase
  endfunction

  function automatic string flag_names(input nzc_job_flags_t flags);
    string text;
    text = "";
    if (flags.close) text = {text, " close"};
    if (flags.disc) text = {text, " disc"};
    if (flags.epoch) text = {text, " epoch"};
    if (flags.ctx_reset) text = {text, " ctx_reset"};
    if (flags.overflow) text = {text, " overflow"};
    if (flags.ovr) text = {text, " ovr"};
    if (flags.los) text = {text, " los"};
    return text == "" ? " none" : text;
  endfunction

  // the first data job of c on each side whose segment began at or after ts, with its flags against the
  // C model; returns the model's job of side 0
  function automatic nzc_job_t first_job(input int unsigned c, input longint unsigned ts,
                                         input string what);
    nzc_job_t model_job;
    model_job = '0;
    for (int unsigned side = 0; side < SIDES; side++) begin
      int found;
      string seen;
      string expected;
      found = -1;
      for (int n = 0; n < c_job_log[side][c].size(); n++) begin
        if (!c_job_log[side][c][n].flags.close && c_job_log[side][c][n].flags.disc
            && c_job_log[side][c][n].base_ts >= ts) begin
          found = n;
          break;
        end
      end
      if (found < 0 || found >= job_log[side][c].size()) begin
        fail($sformatf("side %0d carrier %0d: no first job of %s", side, c, what));
        continue;
      end
      seen = flag_names(job_log[side][c][found].flags);
      expected = flag_names(c_job_log[side][c][found].flags);
      $display("side %0d carrier %0d: first job of %s is job %0d, flags%s, C model%s", side, c,
               what, found, seen, expected);
      if (job_log[side][c][found].flags !== c_job_log[side][c][found].flags) begin
        fail($sformatf(
             "side %0d carrier %0d: first job of %s has flags%s, C model%s",
             side,
             c,
             what,
             seen,
             expected
             ));
      end
      if (side == 0) model_job = c_job_log[side][c][found];
    end
    return model_job;
  endfunction

  // the scenario of c ran all its steps, and the first job after the removal carries the overflow flag
  // handed on to it
  function automatic void check_successor(input int unsigned c, input int unsigned steps,
                                          input string what);
    nzc_job_t successor;
    if (phase[c] != steps) fail($sformatf("carrier %0d: scenario ended at step %0d", c, phase[c]));
    successor = first_job(c, successor_ts[c], what);
    if (!successor.flags.overflow) begin
      fail($sformatf("carrier %0d: the C model hands no overflow to %s", c, what));
    end
  endfunction

  function automatic void finish_checks();
    int unsigned jobs;
    int unsigned min_jobs;
    jobs = 0;
    min_jobs = 1_000_000;
    for (int unsigned c = 0; c < CARRIERS; c++) begin
      int unsigned common;
      jobs += job_log[0][c].size();
      if (cfg[c].enable && job_log[0][c].size() < min_jobs) min_jobs = job_log[0][c].size();

      // grant timing must not change a carrier's job sequence
      common = job_log[0][c].size() < job_log[1][c].size() ? job_log[0][c].size()
                                                              : job_log[1][c].size();
      for (int unsigned n = 0; n < common; n++) begin
        nzc_job_t job_a;
        nzc_job_t job_b;
        job_a = job_log[0][c][n];
        job_b = job_log[1][c][n];
        if (job_a !== job_b) begin
          fail($sformatf(
               "carrier %0d job %0d differs between grant orders: %p / %p",
               c,
               n,
               job_log[0][c][n],
               job_log[1][c][n]
               ));
          break;
        end
      end
      if (test != "read_rate" && common < job_log[0][c].size() / 2) begin
        fail($sformatf(
             "carrier %0d: side 1 ran %0d jobs, side 0 %0d",
             c,
             job_log[1][c].size(),
             job_log[0][c].size()
             ));
      end
    end
    $display(
        "jobs %0d (fewest per active carrier %0d), grants %0d/%0d, window words %0d, samples checked %0d",
        jobs, min_jobs, grants[0], grants[1], window_checks, read_checks);
    $display(
        "coverage: disc %0d close %0d ctx %0d overflow %0d gap_running %0d gap_pending %0d overflow_running %0d same_cycle %0d",
        cover_disc_jobs, cover_close_jobs, cover_ctx_jobs, cover_overflow_jobs, cover_gap_running,
        cover_gap_pending, cover_overflow_running, cover_same_cycle);
    for (int unsigned c = 0; c < CARRIERS; c++) begin
      int unsigned c_dropped;
      int c_occupancy;
      for (int side = SIDES - 1; side >= 0; side--) begin
        nzc_buf_dpi_stat(side, c, c_dropped, c_occupancy);
        if (stat[side][c].dropped_jobs !== c_dropped) begin
          fail($sformatf(
               "side %0d carrier %0d: %0d overflow events, C model %0d",
               side,
               c,
               stat[side][c].dropped_jobs,
               c_dropped
               ));
        end
        if (model[side][c].occ != c_occupancy) begin
          fail($sformatf(
               "side %0d carrier %0d: occupancy %0d, C model %0d",
               side,
               c,
               model[side][c].occ,
               c_occupancy
               ));
        end
      end
      if (stat[0][c].dropped_jobs != 0 || c < 2) begin
        $display("carrier %0d: dropped %0d, high water %0d, occupancy %0d (C model %0d)", c,
                 stat[0][c].dropped_jobs, stat[0][c].high_water, model[0][c].occ, c_occupancy);
      end
    end

    if (test != "read_rate" && read_checks == 0) fail("no window sample checked");
    case (test)
      "form": begin
        // carriers 12 and up are slow (k = 6) and run one or two jobs
        for (int unsigned c = 0; c < CARRIERS; c++) begin
          if (job_log[0][c].size() < (c < 12 ? 4 : 1))
            fail($sformatf("carrier %0d ran too few jobs", c));
        end
      end
      "disc": begin
        if (cover_close_jobs == 0 || cover_ctx_jobs == 0 || cover_disc_jobs < 20) begin
          fail("disc scenario did not reach close, ctx_reset and disc jobs");
        end
      end
      "gap_running": if (cover_gap_running == 0) fail("gap never hit a running job");
      "ctx_seq": begin
        // the flag lands on the job after the lost one on both sides, whatever the grant timing
        if (ctx_lost_job < 0 || ctx_lag == 0) fail("no report while side 1 lagged");
        else $display("report names job %0d of carrier 0, side 1 %0d jobs behind", ctx_lost_job,
                      ctx_lag);
        for (int unsigned side = 0; side < SIDES; side++) begin
          for (int unsigned c = 0; c < 2; c++) begin
            int expected;
            int flagged;
            expected = c == 0 ? ctx_lost_job + 1 : ctx_lost_job_same + 1;
            flagged = 0;
            for (int n = 0; n < job_log[side][c].size(); n++) begin
              if (job_log[side][c][n].flags.ctx_reset) begin
                flagged++;
                if (n != expected || job_log[side][c][n].seq != NZC_JOB_SEQ_W'(expected)) begin
                  fail($sformatf("side %0d carrier %0d: job %0d flagged, expected job %0d", side, c,
                                 n, expected));
                end
              end
            end
            if (expected < 1 || flagged != 1 || job_log[side][c].size() <= expected) begin
              fail($sformatf("side %0d carrier %0d: %0d jobs flagged, job %0d of %0d", side, c,
                             flagged, expected, job_log[side][c].size()));
            end
          end
        end
      end
      "flags": begin
        // flags exactly at the window end count, one sample later they do not
        $display("edge flags %0d, flagged jobs %0d", cover_edge_flags, cover_flagged_jobs);
        if (cover_edge_flags < 40 || cover_flagged_jobs < 20) fail("too few window-edge flags");
      end
      "gap_pending":
      if (cover_gap_pending == 0) fail("gap did not fall between threshold and grant");
      "overflow_idle": begin
        if (stat[0][0].dropped_jobs == 0 || cover_overflow_jobs == 0) fail("no overflow seen");
        if (cover_epoch_overflow == 0) fail("no job after a dropped epoch sample");
      end
      "overflow_running": begin
        if (cover_overflow_running == 0 || cover_overflow_jobs == 0) begin
          fail("no overflow during a running job");
        end
      end
      "fill90": begin
        if (cover_same_cycle == 0) fail("buffers never filled in the same cycle");
        for (int unsigned c = 0; c < CARRIERS; c++) begin
          if (stat[0][c].dropped_jobs != 0) fail($sformatf("carrier %0d dropped at 90%% load", c));
        end
        if (min_jobs < 20) fail("too few jobs per carrier");
      end
      "stop_running": begin
        $display("stops at %0d %0d %0d, close reports %0d", stop_at[0], stop_at[1], stop_at[2],
                 cover_close_done);
        for (int unsigned c = 0; c < 3; c++) begin
          int closed;
          int after;
          closed = -1;
          after = 0;
          for (int n = 0; n < job_log[0][c].size(); n++) begin
            if (job_log[0][c][n].flags.close) closed = n;
            else if (closed >= 0) after++;
          end
          if (stop_at[c] == 0 || closed < 0) fail($sformatf("carrier %0d: no stop with a close job", c));
          else if (c < 2 && after < 2) fail($sformatf("carrier %0d: %0d jobs after the restart", c, after));
        end
        if (cover_close_done < 6) fail("too few close job reports");
      end
      "start_gap": begin
        $display("gaps after an epoch %0d, ends after an overflow %0d, epoch bursts %0d, events carried %0d",
                 cover_start_gaps, cover_overflow_gaps, cover_bursts, cover_carried);
        if (cover_start_gaps < 80 || cover_overflow_gaps != 2 || cover_bursts != 2) begin
          fail("too few gaps placed");
        end
        if (cover_carried < 80) fail("too few events carried");
        for (int unsigned c = 0; c < 2; c++) begin
          if (stat[0][c].dropped_jobs == 0) fail($sformatf("carrier %0d did not overflow", c));
        end
        if (min_jobs < 3) fail("too few jobs per carrier");
      end
      "start_prime": if (min_jobs < 2) fail("too few jobs after START");
      "stop_remove": begin
        for (int unsigned c = 0; c < 2; c++) begin
          check_successor(c, 4, "the segment after two STOP removals");
          if (!reached[c]) fail($sformatf("carrier %0d: the second STOP found no close bit", c));
        end
      end
      "stop_keep": begin
        for (int unsigned c = 0; c < 2; c++) begin
          nzc_job_t kept;
          check_successor(c, 5, "the segment after the kept record");
          if (!reached[c]) begin
            fail($sformatf("carrier %0d: the second STOP found no closing record", c));
          end
          kept = first_job(c, own_ts[c], "the record kept at the second STOP");
          if (kept.base_ts >= successor_ts[c] || !kept.flags.epoch) begin
            fail($sformatf("carrier %0d: the C model gives no job of the kept record", c));
          end
        end
      end
      "close_grant": begin
        for (int unsigned c = 0; c < 2; c++) begin
          check_successor(c, 3, "the segment after the granted close");
        end
      end
      "read_rate": begin
        $display("reads meeting a waiting word %0d", port_meets);
        if (read_checks < 10000) fail("too few reads checked");
        if (port_meets < 100) fail("reads never met a waiting word");
      end
      default: ;
    endcase
  endfunction

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "form";
    if (!$value$plusargs("run=%s", run_name)) run_name = test;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    errors = 0;
    cycle = 0;
    read_checks = 0;
    window_checks = 0;
    cover_gap_running = 0;
    cover_gap_pending = 0;
    ctx_lost_job = -1;
    ctx_lost_job_same = -1;
    ctx_lag = 0;
    cover_overflow_running = 0;
    cover_overflow_jobs = 0;
    cover_same_cycle = 0;
    cover_disc_jobs = 0;
    cover_close_jobs = 0;
    cover_ctx_jobs = 0;
    cover_edge_flags = 0;
    port_meets = 0;
    cover_epoch_overflow = 0;
    cover_flagged_jobs = 0;
    cover_close_done = 0;
    cover_carried = 0;
    cover_start_gaps = 0;
    cover_overflow_gaps = 0;
    for (int unsigned c = 0; c < CARRIERS; c++) begin
      stop_at[c] = 0;
      restart_at[c] = 0;
      gap_after[c] = 0;
      gap_count[c] = 0;
      gaps_left[c] = 0;
      gap_round[c] = 0;
      overflow_gap_armed[c] = 0;
      burst_at[c] = 0;
      phase[c] = 0;
      phase_at[c] = 0;
      own_ts[c] = 0;
      successor_ts[c] = 0;
      reached[c] = 0;
    end
    cover_bursts = 0;
    tuner_valid = '0;
    tuner_sample = '0;
    tuner_los = '0;
    epoch_pulse = '0;
    ctx_reset = '0;
    grant_valid = '0;
    grant = '0;
    rd_valid = '0;
    rd = '0;
    done_valid = '0;
    done = '0;
    timestamp = 64'h0000_0001_ffff_0000;
    rst_n = 1'b0;
    nzc_buf_dpi_reset();
    setup();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    while (cycle < max_cycles && cycle < WATCHDOG_CYCLES) begin
      @(negedge clk);
      check_outputs();
      check_reads();
      scenario();
      apply_reports();
      drive_tuners();
      check_same_cycle();
      run_engines();
      run_scheduler();
      step_models();
      step_c_models();
      cycle++;
      @(posedge clk);
      timestamp <= timestamp + 2;
    end

    finish_checks();
    if (cycle >= WATCHDOG_CYCLES) fail("watchdog");
    if (errors == 0) $display("NZC_RESULT PASS %s", run_name);
    else $display("NZC_RESULT FAIL %s %0d errors", run_name, errors);
    $finish;
  end

endmodule

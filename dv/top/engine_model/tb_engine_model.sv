module tb_engine_model
  import nzc_pkg::*;
#(
    parameter bit NZC_HAS_EQ = 1'b1
);

  import "DPI-C" function string em_getenv(input string name);
  import "DPI-C" function void em_build(
    input int has_eq,
    input int adapt
  );
  import "DPI-C" function int em_setup(
    input string dir,
    input string run,
    input int gain0,
    input int gain1,
    input int max_jobs0,
    input int max_jobs1,
    input int variant,
    input int trace_level
  );
  import "DPI-C" function longint em_cfg_word(
    input int carrier,
    input int bank,
    input int word
  );
  import "DPI-C" function int em_job(
    input int carrier,
    output int seq,
    output int flags,
    output int resume,
    output int sample_number,
    output longint base_ts,
    output int hb_count
  );
  import "DPI-C" function void em_buf_word(
    input int carrier,
    input int addr,
    output bit [NZC_BUF_DATA_W-1:0] data
  );
  import "DPI-C" function int em_done(
    input int carrier,
    input int resume,
    input int seq_hint
  );
  import "DPI-C" function int em_entry(
    input int engine,
    input int kind,
    input int carrier,
    input int seq,
    input bit [NZC_OUT_DATA_W-1:0] data
  );
  import "DPI-C" function int em_status(
    input int carrier,
    input int lock,
    input int evt,
    input int snr
  );
  import "DPI-C" function int em_stage(
    input int engine,
    input int stage,
    input int carrier,
    input int seq,
    input int k,
    input int re,
    input int im
  );
  import "DPI-C" function void em_events(
    input int disc_job,
    input int reset_job,
    input int los_job,
    input int ovr_job,
    input int close
  );
  import "DPI-C" function int em_sat(
    input int bank,
    input longint seen
  );
  import "DPI-C" function int em_release(
    input int engine,
    input int carrier
  );
  import "DPI-C" function int em_finish();
  import "DPI-C" function int em_ser_better(input int carrier);
  import "DPI-C" function int em_clean(input int min_frames);
  import "DPI-C" function int em_steps();

  localparam int unsigned CARRIERS = NZC_MAX_CARRIERS;
  localparam int unsigned ENGINES = NZC_NUM_ENGINES;
  localparam int unsigned USED = 2;
  localparam time HALF_PERIOD = 1111ps;
  localparam int unsigned DRAIN_CYCLES = 2000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned cycle = 0;
  longint unsigned cycle_limit;
  string run_name;

  initial begin
    if (!$test$plusargs("top")) forever #(HALF_PERIOD) clk = ~clk;
  end
  always @(posedge clk) cycle <= cycle + 1;

  // context store
  logic [ENGINES-1:0][NZC_CTX_BANKS-1:0] engine_ctx_req_valid;
  nzc_ctx_req_t [ENGINES-1:0][NZC_CTX_BANKS-1:0] engine_ctx_req;
  logic [ENGINES-1:0][NZC_CTX_BANKS-1:0] ctx_engine_req_ready;
  logic [ENGINES-1:0][NZC_CTX_BANKS-1:0] ctx_engine_rsp_valid;
  nzc_ctx_rsp_t [ENGINES-1:0][NZC_CTX_BANKS-1:0] ctx_engine_rsp;
  logic regs_ctx_req_valid;
  nzc_ctx_reg_req_t regs_ctx_req;
  logic ctx_regs_req_ready;
  logic ctx_regs_rsp_valid;
  nzc_ctx_reg_rsp_t ctx_regs_rsp;
  logic sched_all_grant_valid;
  nzc_grant_t sched_all_grant;
  logic [ENGINES-1:0] engine_sched_release_valid;
  logic [ENGINES-1:0][NZC_CARRIER_W-1:0] engine_sched_release_carrier;
  logic [CARRIERS-1:0] regs_ctx_flip;
  logic [CARRIERS-1:0] ctx_regs_flip_done;
  logic [CARRIERS-1:0] ctx_buf_reset;
  logic [CARRIERS-1:0][NZC_JOB_SEQ_W-1:0] ctx_buf_reset_seq;
  logic [CARRIERS-1:0] ctx_regs_cfg_error;
  nzc_ctx_stat_t [CARRIERS-1:0] ctx_regs_stat;
  logic ctx_all_ready;

  // engines
  logic [ENGINES-1:0] buf_engine_job_valid;
  nzc_job_t [ENGINES-1:0] buf_engine_job;
  logic [ENGINES-1:0] engine_sched_start;
  logic [ENGINES-1:0] engine_sched_busy;
  logic [ENGINES-1:0] engine_buf_rd_valid;
  nzc_buf_rd_t [ENGINES-1:0] engine_buf_rd;
  logic [ENGINES-1:0] buf_engine_rd_valid;
  logic [ENGINES-1:0][NZC_BUF_DATA_W-1:0] buf_engine_rd_data;
  logic [ENGINES-1:0] engine_buf_done_valid;
  nzc_buf_done_t [ENGINES-1:0] engine_buf_done;
  logic [ENGINES-1:0] engine_dma_valid;
  nzc_eng_out_t [ENGINES-1:0] engine_dma_out;
  logic [ENGINES-1:0] engine_regs_status_valid;
  nzc_eng_status_t [ENGINES-1:0] engine_regs_status;
  logic [ENGINES-1:0][NZC_SAT_SOURCES-1:0][NZC_SAT_W-1:0] engine_regs_sat;

  nzc_ctx #(
      .NZC_NUM_CARRIERS(CARRIERS),
      .NZC_HAS_EQ      (NZC_HAS_EQ)
  ) u_ctx (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .engine_ctx_req_valid        (engine_ctx_req_valid),
      .engine_ctx_req              (engine_ctx_req),
      .ctx_engine_req_ready        (ctx_engine_req_ready),
      .ctx_engine_rsp_valid        (ctx_engine_rsp_valid),
      .ctx_engine_rsp              (ctx_engine_rsp),
      .regs_ctx_req_valid          (regs_ctx_req_valid),
      .regs_ctx_req                (regs_ctx_req),
      .ctx_regs_req_ready          (ctx_regs_req_ready),
      .ctx_regs_rsp_valid          (ctx_regs_rsp_valid),
      .ctx_regs_rsp                (ctx_regs_rsp),
      .sched_all_grant_valid       (sched_all_grant_valid),
      .sched_all_grant             (sched_all_grant),
      .engine_sched_release_valid  (engine_sched_release_valid),
      .engine_sched_release_carrier(engine_sched_release_carrier),
      .regs_ctx_flip               (regs_ctx_flip),
      .ctx_regs_flip_done          (ctx_regs_flip_done),
      .ctx_buf_reset               (ctx_buf_reset),
      .ctx_buf_reset_seq           (ctx_buf_reset_seq),
      .ctx_regs_cfg_error          (ctx_regs_cfg_error),
      .ctx_regs_stat               (ctx_regs_stat),
      .ctx_all_ready               (ctx_all_ready)
  );

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
    nzc_engine #(
        .NZC_HAS_EQ   (NZC_HAS_EQ),
        .NZC_HAS_OQPSK(1'b1)
    ) u_engine (
        .clk                         (clk),
        .rst_n                       (rst_n),
        .buf_engine_job_valid        (buf_engine_job_valid[engine]),
        .buf_engine_job              (buf_engine_job[engine]),
        .engine_sched_start          (engine_sched_start[engine]),
        .engine_sched_busy           (engine_sched_busy[engine]),
        .engine_sched_release_valid  (engine_sched_release_valid[engine]),
        .engine_sched_release_carrier(engine_sched_release_carrier[engine]),
        .engine_buf_rd_valid         (engine_buf_rd_valid[engine]),
        .engine_buf_rd               (engine_buf_rd[engine]),
        .buf_engine_rd_valid         (buf_engine_rd_valid[engine]),
        .buf_engine_rd_data          (buf_engine_rd_data[engine]),
        .engine_buf_done_valid       (engine_buf_done_valid[engine]),
        .engine_buf_done             (engine_buf_done[engine]),
        .engine_ctx_req_valid        (engine_ctx_req_valid[engine]),
        .engine_ctx_req              (engine_ctx_req[engine]),
        .ctx_engine_req_ready        (ctx_engine_req_ready[engine]),
        .ctx_engine_rsp_valid        (ctx_engine_rsp_valid[engine]),
        .ctx_engine_rsp              (ctx_engine_rsp[engine]),
        .engine_dma_valid            (engine_dma_valid[engine]),
        .engine_dma_out              (engine_dma_out[engine]),
        .engine_regs_status_valid    (engine_regs_status_valid[engine]),
        .engine_regs_status          (engine_regs_status[engine]),
        .engine_regs_sat             (engine_regs_sat[engine])
    );
  end

  // the same comparison around the whole nzc_top, selected with +top
  tb_engine_model_top #(.NZC_HAS_EQ(NZC_HAS_EQ)) u_top ();

  // behavioural sample buffer: read data three cycles after the read
  logic [ENGINES-1:0] read_valid_s1;
  logic [ENGINES-1:0] read_valid_s2;
  nzc_buf_rd_t [ENGINES-1:0] read_s1;
  nzc_buf_rd_t [ENGINES-1:0] read_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s1 <= '0;
      read_valid_s2 <= '0;
      buf_engine_rd_valid <= '0;
    end else begin
      read_valid_s1 <= engine_buf_rd_valid;
      read_valid_s2 <= read_valid_s1;
      buf_engine_rd_valid <= read_valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    read_s1 <= engine_buf_rd;
    read_s2 <= read_s1;
    for (int e = 0; e < ENGINES; e++) begin
      bit [NZC_BUF_DATA_W-1:0] word;
      if (read_valid_s2[e]) begin
        em_buf_word(int'(read_s2[e].carrier), int'(read_s2[e].addr), word);
        buf_engine_rd_data[e] <= word;
      end else begin
        buf_engine_rd_data[e] <= 'x;
      end
    end
  end

  // scheduler and job formation
  logic configured;
  logic [ENGINES-1:0] queued;
  logic [USED-1:0] owned;
  logic [USED-1:0] resume_known;
  logic [USED-1:0] exhausted;
  logic [USED-1:0][7:0] last_seq;
  logic pending_valid;
  logic [NZC_ENGINE_W-1:0] pending_engine;
  nzc_job_t pending_job;
  int unsigned priority_carrier;
  int unsigned jobs_granted;
  int unsigned carrier_jobs[USED];
  bit alternate;
  bit one_engine;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued <= '0;
      owned <= '0;
      resume_known <= '1;
      exhausted <= '0;
      pending_valid <= 1'b0;
      sched_all_grant_valid <= 1'b0;
      buf_engine_job_valid <= '0;
      priority_carrier <= 0;
      jobs_granted <= 0;
      for (int c = 0; c < USED; c++) carrier_jobs[c] <= 0;
    end else begin
      logic [ENGINES-1:0] queued_next;
      logic [USED-1:0] owned_next;
      logic [USED-1:0] known_next;
      logic [USED-1:0] exhausted_next;
      logic granted;
      queued_next = queued;
      owned_next = owned;
      known_next = resume_known;
      exhausted_next = exhausted;
      granted = 1'b0;

      buf_engine_job_valid <= '0;
      sched_all_grant_valid <= 1'b0;
      pending_valid <= 1'b0;
      if (pending_valid) begin
        buf_engine_job_valid[pending_engine] <= 1'b1;
        buf_engine_job[pending_engine] <= pending_job;
      end

      for (int e = 0; e < ENGINES; e++) begin
        if (engine_sched_start[e]) queued_next[e] = 1'b0;
        if (engine_sched_release_valid[e]) begin
          if (engine_sched_release_carrier[e] >= USED || !owned_next[engine_sched_release_carrier[e]])
            $error("release of carrier %0d that is not owned", engine_sched_release_carrier[e]);
          else owned_next[engine_sched_release_carrier[e]] = 1'b0;
          void'(em_release(e, int'(engine_sched_release_carrier[e])));
        end
        if (engine_buf_done_valid[e]) begin
          if (engine_buf_done[e].carrier < USED) begin
            void'(em_done(
                int'(engine_buf_done[e].carrier),
                int'(engine_buf_done[e].resume),
                int'(last_seq[engine_buf_done[e].carrier])
            ));
            known_next[engine_buf_done[e].carrier] = 1'b1;
          end
        end
      end

      if (configured) begin
        for (int e = 0; e < ENGINES; e++) begin
          for (int step = 0; step < USED; step++) begin
            int unsigned c;
            c = (priority_carrier + step) % USED;
            // alternating engines makes each engine swap between the carriers
            if (!granted && !queued_next[e] && !owned_next[c] && known_next[c] && !exhausted_next[c] &&
                (!alternate || (carrier_jobs[c] + c) % ENGINES == e) && (!one_engine || e == 0)) begin
              int seq;
              int flags;
              int resume;
              int sample_number;
              longint base_ts;
              int hb_count;
              if (em_job(int'(c), seq, flags, resume, sample_number, base_ts, hb_count) != 0) begin
                granted = 1'b1;
                queued_next[e] = 1'b1;
                owned_next[c] = 1'b1;
                known_next[c] = 1'b0;
                sched_all_grant_valid <= 1'b1;
                sched_all_grant.engine <= NZC_ENGINE_W'(e);
                sched_all_grant.carrier <= NZC_CARRIER_W'(c);
                pending_valid <= 1'b1;
                pending_engine <= NZC_ENGINE_W'(e);
                pending_job.carrier <= NZC_CARRIER_W'(c);
                pending_job.seq <= 8'(seq);
                pending_job.flags <= 7'(flags);
                pending_job.resume <= NZC_BUF_IDX_W'(resume);
                pending_job.sample_number <= 32'(sample_number);
                pending_job.base_ts <= base_ts;
                pending_job.hb_count <= NZC_HB_W'(hb_count);
                last_seq[c] <= 8'(seq);
                carrier_jobs[c] <= carrier_jobs[c] + 1;
                priority_carrier <= (c + 1) % USED;
                jobs_granted <= jobs_granted + 1;
              end else begin
                exhausted_next[c] = 1'b1;
              end
            end
          end
        end
      end

      queued <= queued_next;
      owned <= owned_next;
      resume_known <= known_next;
      exhausted <= exhausted_next;
    end
  end

  // slot start of every job, for the output deadline
  longint unsigned slot_start[USED][4];
  int unsigned late_jobs;
  always @(posedge clk) begin
    if (rst_n) begin
      for (int e = 0; e < ENGINES; e++) begin
        if (engine_sched_start[e] && queued_carrier[e] < USED)
          slot_start[queued_carrier[e]][queued_seq[e]%4] = cycle;
      end
    end
  end

  logic [ENGINES-1:0][NZC_CARRIER_W-1:0] queued_carrier;
  logic [ENGINES-1:0][7:0] queued_seq;
  always @(posedge clk) begin
    for (int e = 0; e < ENGINES; e++) begin
      if (buf_engine_job_valid[e]) begin
        queued_carrier[e] <= buf_engine_job[e].carrier;
        queued_seq[e] <= buf_engine_job[e].seq;
      end
    end
  end

  // output and status monitor
  int unsigned entries_seen;
  always @(posedge clk) begin
    if (rst_n) begin
      for (int e = 0; e < ENGINES; e++) begin
        if (engine_regs_status_valid[e]) begin
          nzc_eng_status_t s;
          s = engine_regs_status[e];
          void'(em_status(int'(s.carrier), int'(s.lock), int'(s.evt), int'(s.snr)));
        end
        if (engine_dma_valid[e]) begin
          if ($isunknown(engine_dma_out[e])) $error("engine %0d output entry has unknown bits", e);
          void'(em_entry(
              e,
              int'(engine_dma_out[e].kind),
              int'(engine_dma_out[e].carrier),
              int'(engine_dma_out[e].seq),
              engine_dma_out[e].data
          ));
          // the last output of a job leaves less than 576 cycles after its slot ends
          if (engine_dma_out[e].kind == NZC_OUT_JOB_END && engine_dma_out[e].carrier < USED &&
              cycle >= slot_start[engine_dma_out[e].carrier][engine_dma_out[e].seq%4] + 2 * NZC_JOB_CYCLES) begin
            $display(
                "MISMATCH engine %0d carrier %0d job %0d: JOB_END %0d cycles after its slot start",
                e, engine_dma_out[e].carrier, engine_dma_out[e].seq,
                cycle - slot_start[engine_dma_out[e].carrier][engine_dma_out[e].seq%4]);
            late_jobs++;
          end
          entries_seen <= entries_seen + 1;
        end
      end
    end
  end

  // saturation totals per source
  longint sat_total[NZC_SAT_SOURCES];
  always @(posedge clk) begin
    if (rst_n) begin
      for (int e = 0; e < ENGINES; e++)
      for (int src = 0; src < NZC_SAT_SOURCES; src++)
      sat_total[src] += longint'(engine_regs_sat[e][src]);
    end
  end

  // stage streams at the ports of nzc_carrier: its input is the output of nzc_eq, or of nzc_timing without it
  logic [ENGINES-1:0] probe_timing_valid;
  nzc_stage_t [ENGINES-1:0] probe_timing_sample;
  nzc_token_t [ENGINES-1:0] probe_timing_token;
  logic [ENGINES-1:0] probe_carrier_valid;
  nzc_stage_t [ENGINES-1:0] probe_carrier_sample;
  nzc_token_t [ENGINES-1:0] probe_carrier_token;

  assign probe_timing_valid[0]   = g_engine[0].u_engine.u_carrier.eq_carrier_valid;
  assign probe_timing_sample[0]  = g_engine[0].u_engine.u_carrier.eq_carrier_sample;
  assign probe_timing_token[0]   = g_engine[0].u_engine.u_carrier.eq_carrier_token;
  assign probe_carrier_valid[0]  = g_engine[0].u_engine.u_carrier.carrier_frame_valid;
  assign probe_carrier_sample[0] = g_engine[0].u_engine.u_carrier.carrier_frame_sample;
  assign probe_carrier_token[0]  = g_engine[0].u_engine.u_carrier.carrier_frame_token;
  assign probe_timing_valid[1]   = g_engine[1].u_engine.u_carrier.eq_carrier_valid;
  assign probe_timing_sample[1]  = g_engine[1].u_engine.u_carrier.eq_carrier_sample;
  assign probe_timing_token[1]   = g_engine[1].u_engine.u_carrier.eq_carrier_token;
  assign probe_carrier_valid[1]  = g_engine[1].u_engine.u_carrier.carrier_frame_valid;
  assign probe_carrier_sample[1] = g_engine[1].u_engine.u_carrier.carrier_frame_sample;
  assign probe_carrier_token[1]  = g_engine[1].u_engine.u_carrier.carrier_frame_token;

  int stage_carrier[ENGINES][2];
  int stage_seq[ENGINES][2];
  int stage_index[ENGINES][2];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int e = 0; e < ENGINES; e++) begin
        for (int stage = 0; stage < 2; stage++) begin
          logic valid;
          nzc_stage_t sample;
          nzc_token_t token;
          valid  = stage == 0 ? probe_timing_valid[e] : probe_carrier_valid[e];
          sample = stage == 0 ? probe_timing_sample[e] : probe_carrier_sample[e];
          token  = stage == 0 ? probe_timing_token[e] : probe_carrier_token[e];
          if (valid && sample.tok) begin
            stage_carrier[e][stage] = int'(token.job.carrier);
            stage_seq[e][stage] = int'(token.job.seq);
            stage_index[e][stage] = 0;
          end else if (valid) begin
            void'(em_stage(
                e,
                stage,
                stage_carrier[e][stage],
                stage_seq[e][stage],
                stage_index[e][stage],
                int'(sample.data.re),
                int'(sample.data.im)
            ));
            stage_index[e][stage]++;
          end
        end
      end
    end
  end

  // context programming through the register port and a flip per carrier
  task automatic reg_write(int carrier, nzc_bank_e bank, int word, logic half, logic [31:0] data);
    @(posedge clk);
    while (!ctx_regs_req_ready) @(posedge clk);
    regs_ctx_req_valid <= 1'b1;
    regs_ctx_req.write <= 1'b1;
    regs_ctx_req.carrier <= NZC_CARRIER_W'(carrier);
    regs_ctx_req.bank <= bank;
    regs_ctx_req.word <= NZC_CTX_WORD_IDX_W'(word);
    regs_ctx_req.half <= half;
    regs_ctx_req.wdata <= data;
    regs_ctx_req.strb <= 4'hf;
    @(posedge clk);
    while (!ctx_regs_req_ready) @(posedge clk);
    regs_ctx_req_valid <= 1'b0;
    while (!ctx_regs_rsp_valid) @(posedge clk);
    if (ctx_regs_rsp.err)
      $error("context write carrier %0d bank %0d word %0d answered err", carrier, bank, word);
  endtask

  task automatic reg_read(int carrier, nzc_bank_e bank, int word, logic half);
    @(posedge clk);
    while (!ctx_regs_req_ready) @(posedge clk);
    regs_ctx_req_valid <= 1'b1;
    regs_ctx_req.write <= 1'b0;
    regs_ctx_req.carrier <= NZC_CARRIER_W'(carrier);
    regs_ctx_req.bank <= bank;
    regs_ctx_req.word <= NZC_CTX_WORD_IDX_W'(word);
    regs_ctx_req.half <= half;
    regs_ctx_req.wdata <= '0;
    regs_ctx_req.strb <= 4'h0;
    @(posedge clk);
    while (!ctx_regs_req_ready) @(posedge clk);
    regs_ctx_req_valid <= 1'b0;
    while (!ctx_regs_rsp_valid) @(posedge clk);
  endtask

  // register reads on every bank while jobs run, so engines meet the register port
  bit traffic_stop;
  int unsigned traffic_reads;
  task automatic ctx_traffic();
    nzc_bank_e banks[4];
    banks = '{NZC_BANK_MF, NZC_BANK_TIMING, NZC_BANK_CARRIER, NZC_BANK_FRAME};
    while (!traffic_stop) begin
      reg_read($urandom_range(CARRIERS - 1), banks[$urandom_range(3)], $urandom_range(15),
               1'($urandom_range(1)));
      traffic_reads++;
      repeat ($urandom_range(3)) @(posedge clk);
    end
  endtask

  task automatic program_carrier(int carrier);
    int words[5];
    nzc_bank_e banks[5];
    banks = '{NZC_BANK_MF, NZC_BANK_TIMING, NZC_BANK_EQ, NZC_BANK_CARRIER, NZC_BANK_FRAME};
    words = '{8, 2, NZC_HAS_EQ ? 3 : 0, 2, 6};
    for (int b = 0; b < 5; b++) begin
      for (int w = 0; w < words[b]; w++) begin
        logic [63:0] value;
        value = 64'(em_cfg_word(carrier, int'(banks[b]), w));
        reg_write(carrier, banks[b], w, 1'b0, value[31:0]);
        reg_write(carrier, banks[b], w, 1'b1, value[63:32]);
      end
    end
    @(posedge clk);
    regs_ctx_flip[carrier] <= 1'b1;
    @(posedge clk);
    while (!ctx_regs_flip_done[carrier]) @(posedge clk);
    regs_ctx_flip[carrier] <= 1'b0;
  endtask

  function automatic string join_path(string a, string b);
    return {a, "/", b};
  endfunction

  // every failed check is printed, so that a listed run is matched against all of them
  string first_failure = "";

  task automatic check_failed(string reason);
    $display("NZC_ERROR %0t %s", $time, reason);
    if (first_failure == "") first_failure = reason;
  endtask

  task automatic finish(bit pass, string reason);
    if (pass) $display("NZC_RESULT PASS %s", run_name);
    else $display("NZC_RESULT FAIL %s %s", run_name, reason);
    $finish;
  endtask

  // watchdog
  always @(posedge clk) begin
    if (cycle_limit != 0 && cycle >= cycle_limit)
      finish(
          1'b0, $sformatf(
          "watchdog: %0d cycles, %0d jobs granted, %0d entries", cycle, jobs_granted, entries_seen
          ));
  end

  initial begin
    string root;
    string out_dir;
    string case_name;
    string command;
    int seed;
    int gain0;
    int gain1;
    int jobs0;
    int jobs1;
    int trace;
    int variant;
    int errors;
    int idle;
    int disc_job;
    int reset_job;
    int los_job;
    int ovr_job;
    int clean_min;

    if ($test$plusargs("top")) wait (1'b0);
    if (!$value$plusargs("run=%s", run_name)) run_name = "engine_model";
    if (!$value$plusargs("case=%s", case_name)) case_name = "engine_qpsk_two";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("gain0=%d", gain0)) gain0 = 0;
    if (!$value$plusargs("gain1=%d", gain1)) gain1 = 2;
    if (!$value$plusargs("jobs0=%d", jobs0)) jobs0 = 60;
    if (!$value$plusargs("jobs1=%d", jobs1)) jobs1 = 16;
    if (!$value$plusargs("trace=%d", trace)) trace = 0;
    if (!$value$plusargs("variant=%d", variant)) variant = 0;
    alternate  = !$test$plusargs("free_order") && !$test$plusargs("one_engine");
    one_engine = $test$plusargs("one_engine");
    if (!$value$plusargs("disc_job=%d", disc_job)) disc_job = -1;
    if (!$value$plusargs("reset_job=%d", reset_job)) reset_job = -1;
    if (!$value$plusargs("los_job=%d", los_job)) los_job = -1;
    if (!$value$plusargs("ovr_job=%d", ovr_job)) ovr_job = -1;
    if (!$value$plusargs("timeout=%d", cycle_limit)) cycle_limit = 400000;
    if (!$value$plusargs("clean=%d", clean_min)) clean_min = -1;
    root = em_getenv("NZC_ROOT");
    if (root == "") root = "../../..";
    void'($value$plusargs("root=%s", root));
    out_dir = em_getenv("NZC_BUILD");
    if (out_dir == "") out_dir = ".";
    out_dir = join_path(out_dir, run_name);

    #2 rst_n = 1'b0;
    regs_ctx_req_valid = 1'b0;
    regs_ctx_req = '0;
    regs_ctx_flip = '0;
    configured = 1'b0;
    for (int src = 0; src < NZC_SAT_SOURCES; src++) sat_total[src] = 0;
    entries_seen = 0;
    late_jobs = 0;

    em_build(int'(NZC_HAS_EQ), int'(!$test$plusargs("eq_off")));
    command = $sformatf(
        "python3 %s/dv/gen/nzc_gen.py %s/dv/tests/cases/%s.json --seed %0d --out %s --run %s",
        root,
        root,
        case_name,
        seed,
        out_dir,
        run_name
    );
    if ($system(command) != 0) finish(1'b0, $sformatf("generator failed: %s", command));
    if (em_setup(out_dir, run_name, gain0, gain1, jobs0, jobs1, variant, trace) < USED)
      finish(1'b0, "stimulus or model setup failed");
    em_events(disc_job, reset_job, los_job, ovr_job, int'($test$plusargs("close")));

    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    while (!ctx_all_ready) @(posedge clk);
    for (int c = 0; c < USED; c++) program_carrier(c);
    configured <= 1'b1;
    traffic_stop  = 1'b0;
    traffic_reads = 0;
    if ($test$plusargs("ctx_traffic"))
      fork
        ctx_traffic();
      join_none

    // run until every job has been granted and the engines are idle
    idle = 0;
    while (idle < DRAIN_CYCLES) begin
      @(posedge clk);
      if (exhausted == '1 && queued == '0 && owned == '0 && engine_sched_busy == '0) idle++;
      else idle = 0;
    end
    traffic_stop = 1'b1;
    if (traffic_reads != 0)
      $display(
          "engine_model: %0d register reads of the context store during the run", traffic_reads
      );
    void'(em_sat(int'(NZC_BANK_MF), sat_total[NZC_SAT_MF]));
    void'(em_sat(int'(NZC_BANK_TIMING), sat_total[NZC_SAT_TIMING]));
    if (NZC_HAS_EQ) void'(em_sat(int'(NZC_BANK_EQ), sat_total[NZC_SAT_EQ]));
    void'(em_sat(int'(NZC_BANK_CARRIER), sat_total[NZC_SAT_CARRIER]));
    void'(em_sat(int'(NZC_BANK_FRAME), sat_total[NZC_SAT_FRAME]));
    errors = em_finish();
    if (jobs_granted == 0) check_failed("grants: no job was granted");
    if (errors != 0) check_failed($sformatf("model: %0d mismatches against the model", errors));
    if ($test$plusargs("ser_better") && em_ser_better(0) == 0)
      check_failed("ser: the equalizer did not lower the symbol error rate of carrier 0");
    if (clean_min >= 0 && em_clean(clean_min) != 0)
      check_failed(
          "clean: a frame slipped after acquisition or an unflagged frame carries wrong symbols");
    if ($test$plusargs("steps") && em_steps() != 0)
      check_failed(
          "steps: a phase step lost the frame or left an unflagged frame with wrong symbols");
    if (late_jobs != 0)
      check_failed($sformatf("deadline: %0d jobs sent JOB_END after the deadline", late_jobs));
    finish(first_failure == "", first_failure);
  end

endmodule

module tb_timing;
  import nzc_pkg::*;

  import "DPI-C" function void tm_model_config(
    input int carrier,
    input int step,
    input int kp,
    input int ki,
    input int kp_shift,
    input int ki_shift,
    input int lock_shift,
    input int unlock_shift,
    input int loop_enable,
    input int oqpsk,
    input int kp_track,
    input int ki_track
  );
  import "DPI-C" function int tm_model_fb(
    input int k,
    output int err,
    output int metric
  );
  import "DPI-C" function void tm_model_reset_state(input int carrier);
  import "DPI-C" function void tm_model_job(
    input int carrier,
    input longint base
  );
  import "DPI-C" function int tm_model_out_re(input int k);
  import "DPI-C" function int tm_model_out_im(input int k);
  import "DPI-C" function int tm_model_out_adv(input int k);
  import "DPI-C" function int tm_model_advance();
  import "DPI-C" function int tm_model_mu(input int carrier);
  import "DPI-C" function int tm_model_lock(input int carrier);
  import "DPI-C" function int tm_model_integ(input int carrier);
  import "DPI-C" function int tm_model_v(input int carrier);
  import "DPI-C" function int tm_model_cp_re(input int carrier);
  import "DPI-C" function int tm_model_cp_im(input int carrier);
  import "DPI-C" function void tm_gen_stream(
    input int  carrier,
    input real sps,
    input real ppm,
    input real amplitude,
    input real esn0_db,
    input real phase,
    input real rotation,
    input int  symbols,
    input int  seed,
    input int  offset
  );
  import "DPI-C" function int tm_gen_re(
    input int carrier,
    input int index
  );
  import "DPI-C" function int tm_gen_im(
    input int carrier,
    input int index
  );
  import "DPI-C" function int tm_check_job(
    input int carrier,
    input longint base
  );

  localparam int unsigned MAX_CARRIERS = 4;
  localparam int unsigned WATCHDOG = 5_000_000;

  logic clk;
  logic rst_n;

  // reset falls before the first clock edge, so checkers never see unreset state
  initial begin
    clk   = 1'b0;
    rst_n = 1'b1;
    #2 rst_n = 1'b0;
    #3;
    forever #1 clk = ~clk;
  end

  // dut ports
  logic fetch_valid;
  nzc_job_t fetch_job;
  logic fetch_done;
  logic start;
  nzc_mod_e modulation;
  logic mf_lost;
  logic [11:0] index;
  nzc_cplx_t [3:0] window;
  logic req_valid;
  nzc_ctx_req_t req;
  logic req_ready;
  logic rsp_valid;
  nzc_ctx_rsp_t rsp;
  logic out_valid;
  nzc_stage_t out_sample;
  nzc_token_t out_token;
  logic done_valid;
  nzc_buf_done_t done;
  logic saved_valid;
  logic [NZC_CARRIER_W-1:0] saved_carrier;
  logic [NZC_SAT_W-1:0] sat;

  nzc_timing #(
    .NZC_HAS_OQPSK(1'b1),
    .LEAD_IDX_W   (12)
  ) u_dut (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .engine_timing_fetch_valid  (fetch_valid),
    .engine_timing_fetch_job    (fetch_job),
    .timing_engine_fetch_done   (fetch_done),
    .engine_timing_start        (start),
    .mf_timing_modulation       (modulation),
    .mf_timing_ctx_lost         (mf_lost),
    .timing_mf_index            (index),
    .mf_timing_window           (window),
    .timing_ctx_req_valid       (req_valid),
    .timing_ctx_req             (req),
    .ctx_timing_req_ready       (req_ready),
    .ctx_timing_rsp_valid       (rsp_valid),
    .ctx_timing_rsp             (rsp),
    .carrier_timing_fb_valid    (err_valid),
    .carrier_timing_fb          (err),
    .timing_eq_valid            (out_valid),
    .timing_eq_sample           (out_sample),
    .timing_eq_token            (out_token),
    .timing_buf_done_valid      (done_valid),
    .timing_buf_done            (done),
    .timing_engine_saved_valid  (saved_valid),
    .timing_engine_saved_carrier(saved_carrier),
    .timing_regs_sat            (sat)
  );

  // run parameters
  int jobs;
  int carriers;
  real sps[MAX_CARRIERS];
  real ppm[MAX_CARRIERS];
  real esn0;
  real rotation;
  int lock_by;
  int r5;
  int close_every;
  int ready_percent;
  int failures;
  string run_name;

  // context bank model
  logic [63:0] cfg_mem[MAX_CARRIERS][2];
  logic [63:0] state_mem[MAX_CARRIERS][3];
  logic [2:0] rsp_pipe_valid;
  logic [2:0] rsp_pipe_dbe;
  logic inject_dbe;
  int dbe_word;
  int dbe_percent;
  logic [63:0] rsp_pipe_data[3];

  always_ff @(posedge clk) begin
    req_ready <= ($urandom % 100) < ready_percent;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_pipe_valid <= '0;
      rsp_pipe_dbe   <= '0;
    end else begin
      rsp_pipe_valid <= {rsp_pipe_valid[1:0], req_valid && req_ready && !req.write};
      rsp_pipe_dbe <= {
        rsp_pipe_dbe[1:0],
        req_valid && req_ready && !req.write &&
                           req.region == NZC_CTX_STATE && req.word == 5'(dbe_word) && inject_dbe
      };
      rsp_pipe_data[1] <= rsp_pipe_data[0];
      rsp_pipe_data[2] <= rsp_pipe_data[1];
      if (req_valid && req_ready) begin
        if (req.write) begin
          if (req.region != NZC_CTX_STATE || req.word > 2) begin
            $display("ERROR bad context write %p", req);
            failures++;
          end else begin
            state_mem[req.carrier][req.word] <= req.wdata;
          end
        end else if (req.region == NZC_CTX_CFG) begin
          rsp_pipe_data[0] <= cfg_mem[req.carrier][req.word[0]];
        end else begin
          rsp_pipe_data[0] <= state_mem[req.carrier][req.word[1:0]];
        end
      end
    end
  end

  assign rsp_valid = rsp_pipe_valid[2];
  assign rsp.rdata = rsp_pipe_data[2];
  assign rsp.sbe   = 1'b0;
  assign rsp.dbe   = rsp_pipe_dbe[2];

  // lead fifo model: the whole filtered stream of the job's carrier
  int cur_carrier;
  int oqpsk;
  int lock_shift;
  int unlock_shift;
  int kp_track;
  int ki_track;
  longint cur_base;

  always_comb begin
    for (int tap = 0; tap < 4; tap++) begin
      window[tap].re = 16'(tm_gen_re(cur_carrier, int'(cur_base) - 1 + int'(index) + tap));
      window[tap].im = 16'(tm_gen_im(cur_carrier, int'(cur_base) - 1 + int'(index) + tap));
    end
  end

  assign modulation = oqpsk != 0 ? NZC_MOD_OQPSK : NZC_MOD_QPSK;

  // offset-qpsk: the feedback of the I centre k arrives 16 cycles after output k
  localparam int unsigned ERR_DELAY = 16;
  logic err_valid;
  nzc_timing_fb_t err;
  logic [ERR_DELAY-1:0] err_pipe_valid;
  nzc_timing_fb_t err_pipe[ERR_DELAY];
  int err_k;

  always @(posedge clk) begin
    if (!rst_n) begin
      err_pipe_valid <= '0;
      err_k <= 0;
    end else begin
      err_pipe_valid <= {err_pipe_valid[ERR_DELAY-2:0], 1'b0};
      for (int stage = 1; stage < ERR_DELAY; stage++) err_pipe[stage] <= err_pipe[stage-1];
      if (out_valid && out_sample.tok) begin
        err_k <= 0;
      end else if (out_valid && running.size() != 0) begin
        if (running[0].fb_valid[err_k]) begin
          err_pipe_valid[0] <= 1'b1;
          err_pipe[0] <= '{
              carrier: NZC_CARRIER_W'(running[0].carrier),
              err: 16'(running[0].fb_err[err_k]),
              metric: NZC_TIMING_METRIC_W'(running[0].fb_metric[err_k])
          };
        end
        err_k <= err_k + 1;
      end
    end
  end

  assign err_valid = err_pipe_valid[ERR_DELAY-1];
  assign err = err_pipe[ERR_DELAY-1];
  assign mf_lost = 1'b0;

  // engine slot emulation
  int cycle;
  int slot_start;
  logic queue_valid;
  nzc_job_t queue_job;

  assign fetch_valid = queue_valid;
  assign fetch_job = queue_job;
  assign start = queue_valid && fetch_done && (cycle - slot_start >= NZC_JOB_CYCLES);

  // expected results per started job
  typedef struct {
    int carrier;
    logic fresh;
    logic close;
    logic lock;
    logic lost;
    int centre_re;
    int centre_im;
    logic [11:0] resume;
    logic [11:0] done_resume;
    longint base;
    int start_cycle;
    int out_re[512];
    int out_im[512];
    logic fb_valid[512];
    int fb_err[512];
    int fb_metric[512];
  } expect_t;

  typedef struct {logic [63:0] word[3];} state_words_t;

  expect_t pending_expect;
  expect_t running[$];
  expect_t done_expect[$];
  state_words_t saved_expect[MAX_CARRIERS][$];
  logic owned[MAX_CARRIERS];
  longint position[MAX_CARRIERS];
  logic need_fresh[MAX_CARRIERS];
  int job_count[MAX_CARRIERS];
  int adv_count[4];
  int total_errors;
  int lock_jobs;
  int unlock_events;
  int model_jobs;
  int first_lock_job;
  bit lock_seen;
  int next_job;
  int idle;
  int sample_k;
  int busy;

  function automatic expect_t model_job(input int carrier, input logic fresh, input logic close,
                                        input logic lost);
    expect_t e;
    state_words_t words;
    e.carrier = carrier;
    e.fresh = fresh;
    e.close = close;
    e.base = position[carrier];
    e.resume = position[carrier][11:0];
    e.done_resume = e.resume;
    e.lost = lost;
    if (fresh || lost) begin
      tm_model_reset_state(carrier);
    end
    e.lock = fresh || lost ? 1'b0 : 1'(tm_model_lock(carrier));
    e.centre_re = tm_model_cp_re(carrier);
    e.centre_im = tm_model_cp_im(carrier);
    if (close) begin
      return e;
    end
    tm_model_job(carrier, position[carrier]);
    for (int k = 0; k < 512; k++) begin
      e.out_re[k] = tm_model_out_re(k);
      e.out_im[k] = tm_model_out_im(k);
      e.fb_valid[k] = tm_model_fb(k, e.fb_err[k], e.fb_metric[k]) != 0;
      adv_count[tm_model_out_adv(k)]++;
    end
    if (carrier == 0) begin
      total_errors += tm_check_job(carrier, position[carrier]);
      model_jobs++;
      if (tm_model_lock(carrier) != 0) begin
        lock_jobs++;
        if (first_lock_job == 0) first_lock_job = model_jobs;
        lock_seen = 1'b1;
      end else if (lock_seen) begin
        unlock_events++;
        lock_seen = 1'b0;
      end
    end
    position[carrier] += longint'(tm_model_advance());
    e.done_resume = position[carrier][11:0];
    words.word[0] = {31'd0, 1'(tm_model_lock(carrier)), 2'b00, 30'(tm_model_mu(carrier))};
    words.word[1] = {32'(tm_model_v(carrier)), 32'(tm_model_integ(carrier))};
    words.word[2] = {32'd0, 16'(tm_model_cp_re(carrier)), 16'(tm_model_cp_im(carrier))};
    saved_expect[carrier].push_back(words);
    return e;
  endfunction

  // driver and checkers in one clocked process
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      queue_valid <= 1'b0;
      slot_start <= -100000;
      next_job <= 0;
      idle <= 0;
    end else begin
      // queue the next job once its carrier is released
      if (start) begin
        expect_t e;
        e = pending_expect;
        e.start_cycle = cycle;
        running.push_back(e);
        done_expect.push_back(e);
        slot_start  <= cycle;
        queue_valid <= 1'b0;
        cur_carrier <= e.carrier;
        cur_base <= e.base;
      end else if (!queue_valid && next_job < jobs && idle == 0) begin
        int carrier;
        carrier = next_job % carriers;
        if (!owned[carrier]) begin
          logic fresh;
          logic close;
          fresh = need_fresh[carrier];
          close = close_every != 0 && carrier == carriers - 1 && carriers > 1 &&
              job_count[carrier] % close_every == close_every - 1;
          need_fresh[carrier] = close;
          job_count[carrier]++;
          inject_dbe = !fresh && ($urandom % 100) < dbe_percent;
          dbe_word = $urandom % 3;
          pending_expect = model_job(carrier, fresh, close, inject_dbe);
          queue_job <= '0;
          queue_job.carrier <= NZC_CARRIER_W'(carrier);
          queue_job.seq <= 8'(next_job);
          queue_job.flags.epoch <= fresh;
          queue_job.flags.close <= close;
          queue_job.resume <= pending_expect.resume;
          queue_valid <= 1'b1;
          owned[carrier] = 1'b1;
          next_job <= next_job + 1;
          idle <= ($urandom % 4 == 0) ? int'($urandom % 700) : 0;
        end
      end
      if (idle > 0 && !queue_valid) idle <= idle - 1;

      // stage stream
      if (out_valid) begin
        if (running.size() == 0) begin
          $display("ERROR output without a job at cycle %0d", cycle);
          failures++;
        end else if (out_sample.tok) begin
          expect_t e;
          e = running[0];
          if (cycle != e.start_cycle + 10 || out_token.job.carrier != NZC_CARRIER_W'(e.carrier) ||
              out_token.fresh != e.fresh || out_sample.last != e.close ||
              out_token.timing_lock != e.lock || out_token.job.resume != e.resume ||
              out_token.modulation != modulation || out_token.ctx_lost != e.lost) begin
            $display("ERROR token at %0d (start %0d): carrier %0d fresh %0d last %0d lock %0d/%0d",
                     cycle, e.start_cycle, out_token.job.carrier, out_token.fresh, out_sample.last,
                     out_token.timing_lock, e.lock);
            failures++;
          end
          sample_k = 0;
          if (e.close) void'(running.pop_front());
        end else begin
          expect_t e;
          e = running[0];
          if (cycle != e.start_cycle + 74 + sample_k ||
              out_sample.sym != 1'(sample_k % 2) || out_sample.last != (sample_k == 511) ||
              int'(out_sample.data.re) != e.out_re[sample_k] ||
              int'(out_sample.data.im) != e.out_im[sample_k]) begin
            if (failures < 20) begin
              $display(
                "ERROR carrier %0d sample %0d at %0d: got (%0d,%0d) sym %0d last %0d exp (%0d,%0d)",
                e.carrier, sample_k, cycle - e.start_cycle, out_sample.data.re, out_sample.data.im,
                out_sample.sym, out_sample.last, e.out_re[sample_k], e.out_im[sample_k]);
            end
            failures++;
          end
          sample_k++;
          if (sample_k == 512) void'(running.pop_front());
        end
      end

      if ($test$plusargs("trace") && (start || done_valid || saved_valid)) begin
        $display("%0d start %0d done %0d saved %0d carrier %0d", cycle, start, done_valid,
                 saved_valid, saved_carrier);
      end

      // resume index
      if (done_valid) begin
        expect_t e;
        if (done_expect.size() == 0) begin
          $display("ERROR done without a job");
          failures++;
        end else begin
          e = done_expect.pop_front();
          if (cycle != e.start_cycle + 577 || done.carrier != NZC_CARRIER_W'(e.carrier) ||
              done.resume != e.done_resume) begin
            $display("ERROR done at %0d: carrier %0d resume %0d exp %0d", cycle - e.start_cycle,
                     done.carrier, done.resume, e.done_resume);
            failures++;
          end
        end
      end

      // write-back, compared once the last word has been accepted
      if (saved_valid) begin
        int c;
        c = int'(saved_carrier);
        if (!owned[c]) begin
          $display("ERROR saved for carrier %0d that is not owned", c);
          failures++;
        end else if (saved_expect[c].size() != 0) begin
          state_words_t w;
          w = saved_expect[c].pop_front();
          for (int word = 0; word < 3; word++) begin
            if (state_mem[c][word] !== w.word[word]) begin
              $display("ERROR carrier %0d state word %0d: got %h exp %h", c, word,
                       state_mem[c][word], w.word[word]);
              failures++;
            end
          end
        end
        owned[c] = 1'b0;
      end
    end
  end

  // run control
  initial begin
    if (!$value$plusargs("run=%s", run_name)) run_name = "timing";
    if (!$value$plusargs("jobs=%d", jobs)) jobs = 20;
    if (!$value$plusargs("carriers=%d", carriers)) carriers = 2;
    if (!$value$plusargs("esn0=%f", esn0)) esn0 = 25.0;
    if (!$value$plusargs("carrier_phase=%f", rotation)) rotation = 0.0;
    if (!$value$plusargs("lock_by=%d", lock_by)) lock_by = 0;
    if (!$value$plusargs("r5=%d", r5)) r5 = 0;
    if (!$value$plusargs("close=%d", close_every)) close_every = 0;
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 70;
    if (!$value$plusargs("dbe=%d", dbe_percent)) dbe_percent = 0;
    if (!$value$plusargs("oqpsk=%d", oqpsk)) oqpsk = 0;
    if (!$value$plusargs("lock_shift=%d", lock_shift)) lock_shift = 5;
    if (!$value$plusargs("unlock_shift=%d", unlock_shift)) unlock_shift = 6;
    if (!$value$plusargs("kp_track=%d", kp_track)) kp_track = 0;
    if (!$value$plusargs("ki_track=%d", ki_track)) ki_track = 0;
    inject_dbe = 1'b0;
    if (!$value$plusargs("sps=%f", sps[0])) sps[0] = 4.0;
    if (!$value$plusargs("ppm=%f", ppm[0])) ppm[0] = -100.0;
    sps[1] = 2.5;
    ppm[1] = 60.0;
    sps[2] = 2.0;
    ppm[2] = -30.0;
    sps[3] = 3.3;
    ppm[3] = 10.0;

    for (int c = 0; c < carriers; c++) begin
      logic [31:0] step;
      int symbols;
      symbols = (jobs / carriers + 2) * 256 + 64;
      tm_gen_stream(c, sps[c], ppm[c], 8000.0, c == 0 ? esn0 : 20.0, 0.3 + 0.17 * c,
                    c == 0 ? rotation : 0.0, symbols, 17 + c, oqpsk);
      step = 32'($rtoi(sps[c] / 2.0 * 1073741824.0 + 0.5));
      cfg_mem[c][0] = {16'd4000, 16'd3000, step};
      cfg_mem[c][1] = {33'd0, 3'(ki_track), 3'(kp_track), 1'b1, 4'(unlock_shift), 4'(lock_shift), 3'd0,
                       5'd10, 3'd0, 5'd0};
      tm_model_config(c, int'(step), 3000, 4000, 0, 10, lock_shift, unlock_shift, 1, oqpsk, kp_track,
                      ki_track);
      position[c] = 64;
      need_fresh[c] = 1'b1;
      owned[c] = 1'b0;
      for (int word = 0; word < 3; word++) state_mem[c][word] = {$urandom, $urandom};
    end

    failures = 0;
    cycle = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    wait (next_job == jobs);
    busy = 1;
    while (busy != 0) begin
      @(posedge clk);
      busy = running.size() + done_expect.size();
      for (int c = 0; c < carriers; c++) busy += int'(owned[c]);
    end
    repeat (100) @(posedge clk);

    $display(
      "adv0 %0d adv1 %0d adv2 %0d adv3 %0d symbol errors of carrier 0 after 10 jobs %0d locked jobs %0d unlocks %0d first lock job %0d",
      adv_count[0], adv_count[1], adv_count[2], adv_count[3], total_errors, lock_jobs, unlock_events,
      first_lock_job);

    // timing lock of carrier 0 from job lock_by on, and never lost
    if (lock_by != 0) begin
      if (first_lock_job == 0 || first_lock_job > lock_by) begin
        $display("ERROR timing lock first decided in job %0d, %0d allowed", first_lock_job, lock_by);
        failures++;
      end
      if (unlock_events != 0) begin
        $display("ERROR timing lock lost %0d times after it was first reached", unlock_events);
        failures++;
      end
    end
    if (r5 != 0) begin
      if (total_errors != 0) begin
        $display("ERROR symbol errors after convergence: %0d", total_errors);
        failures++;
      end
      if (sps[0] == 4.0 && ppm[0] < 0.0 && adv_count[3] == 0) begin
        $display("ERROR no advance of 3 at a slow symbol clock");
        failures++;
      end
      if (sps[0] == 2.0 && ppm[0] > 0.0 && adv_count[0] == 0) begin
        $display("ERROR no advance of 0 at a fast symbol clock");
        failures++;
      end
      if (lock_jobs < jobs - 12) begin
        $display("ERROR timing lock held in only %0d jobs", lock_jobs);
        failures++;
      end
      // the OQPSK lock metric comes from nzc_carrier and must not toggle once locked
      if (oqpsk != 0 && unlock_events != 0) begin
        $display("ERROR timing lock lost %0d times after it was first reached", unlock_events);
        failures++;
      end
    end
    if (failures == 0) $display("NZC_RESULT PASS %s", run_name);
    else $display("NZC_RESULT FAIL %s %0d mismatches", run_name, failures);
    $finish;
  end

  // watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("NZC_RESULT FAIL %s watchdog", run_name);
    $finish;
  end

endmodule

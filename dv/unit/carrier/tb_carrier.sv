module tb_carrier;
  import nzc_pkg::*;

  import "DPI-C" function void cm_carrier_job_start(
    input int modulation,
    input int fresh,
    input int timing_lock,
    input longint unsigned cfg0,
    input longint unsigned cfg1,
    input longint unsigned st0,
    input longint unsigned st1,
    input longint unsigned st2,
    input int st0_dbe,
    input int st1_dbe,
    input int st2_dbe,
    input int los,
    input int disc,
    input int ctx_lost
  );
  import "DPI-C" function void cm_carrier_feedback(
    input int n,
    input int rotate,
    input int rotation,
    input int pilot,
    input int phase,
    input int gap,
    input int span
  );
  import "DPI-C" function int unsigned cm_carrier_sample(
    input int p,
    input int re,
    input int im,
    input int sym
  );
  import "DPI-C" function void cm_carrier_job_end(
    input int last,
    output longint unsigned st0,
    output longint unsigned st1,
    output longint unsigned st2
  );
  import "DPI-C" function int cm_carrier_sat();
  import "DPI-C" function int cm_carrier_timing_fb(
    output int err,
    output int metric
  );
  import "DPI-C" function int cm_carrier_eq_err(
    output int dd,
    output int known,
    output int re,
    output int im
  );
  import "DPI-C" function void cs_init(
    input int  seed,
    input int  modulation,
    input real amplitude,
    input real esn0_db,
    input real freq,
    input real phase
  );
  import "DPI-C" function int unsigned cs_sample(input int sym);
  import "DPI-C" function void cs_phase_step(input real degrees);
  import "DPI-C" function void cs_phase_noise(input real rms_degrees);
  import "DPI-C" function void cs_skew(input real fraction);
  import "DPI-C" function real cs_symbol_re();
  import "DPI-C" function real cs_symbol_im();
  import "DPI-C" function void cm_carrier_eq_event(
    input int eq_div,
    input int eq_acq
  );
  import "DPI-C" function void cs_signal(input int on);
  import "DPI-C" function void cs_phase_ramp(
    input real degrees,
    input int  samples
  );
  import "DPI-C" function void cs_frequency(input real freq);
  import "DPI-C" function int cm_carrier_drop();
  import "DPI-C" function int cm_carrier_slip();
  import "DPI-C" function int cm_carrier_turns();

  localparam int unsigned CARRIERS = 16;
  localparam longint unsigned WATCHDOG = 3_000_000;

  logic clk;
  logic rst_n;
  logic eq_carrier_valid;
  nzc_stage_t eq_carrier_sample;
  nzc_token_t eq_carrier_token;
  logic carrier_frame_valid;
  nzc_stage_t carrier_frame_sample;
  nzc_token_t carrier_frame_token;
  logic frame_carrier_fb_valid;
  nzc_frame_fb_t frame_carrier_fb;
  logic carrier_eq_err_valid;
  nzc_eq_err_t carrier_eq_err;
  logic carrier_timing_fb_valid;
  nzc_timing_fb_t carrier_timing_fb;
  logic carrier_ctx_req_valid;
  nzc_ctx_req_t carrier_ctx_req;
  logic ctx_carrier_req_ready;
  logic ctx_carrier_rsp_valid;
  nzc_ctx_rsp_t ctx_carrier_rsp;
  logic carrier_engine_saved_valid;
  logic [NZC_CARRIER_W-1:0] carrier_engine_saved_carrier;
  logic [NZC_SAT_W-1:0] carrier_regs_sat;

  nzc_carrier #(
      .NZC_HAS_EQ   (1'b1),
      .NZC_HAS_OQPSK(1'b1)
  ) u_dut (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .eq_carrier_valid            (eq_carrier_valid),
      .eq_carrier_sample           (eq_carrier_sample),
      .eq_carrier_token            (eq_carrier_token),
      .carrier_frame_valid         (carrier_frame_valid),
      .carrier_frame_sample        (carrier_frame_sample),
      .carrier_frame_token         (carrier_frame_token),
      .frame_carrier_fb_valid      (frame_carrier_fb_valid),
      .frame_carrier_fb            (frame_carrier_fb),
      .carrier_eq_err_valid        (carrier_eq_err_valid),
      .carrier_eq_err              (carrier_eq_err),
      .carrier_timing_fb_valid     (carrier_timing_fb_valid),
      .carrier_timing_fb           (carrier_timing_fb),
      .carrier_ctx_req_valid       (carrier_ctx_req_valid),
      .carrier_ctx_req             (carrier_ctx_req),
      .ctx_carrier_req_ready       (ctx_carrier_req_ready),
      .ctx_carrier_rsp_valid       (ctx_carrier_rsp_valid),
      .ctx_carrier_rsp             (ctx_carrier_rsp),
      .carrier_engine_saved_valid  (carrier_engine_saved_valid),
      .carrier_engine_saved_carrier(carrier_engine_saved_carrier),
      .carrier_regs_sat            (carrier_regs_sat)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // run settings
  string run_name;
  int modulation;
  real offset;
  real esn0;
  real amplitude;
  int jobs;
  int carriers;
  int fb_mode;
  int dbe_job;
  int disc_job;
  int lost_job;
  int held_cleared;
  int close_job;
  int fresh_job;
  int ready_pct;
  int lock_job;
  int block_mode;
  int unlock_job;
  int kpil;
  int step_job;
  real step_deg;
  int slip_expect;
  real phase_noise;
  int compare;
  int pass;
  int job_in_pass;
  int ser_from_job;
  int ser_errors[2];
  int ser_count[2];
  int corrections;
  real freq_tol;
  int blk_min;
  int offtime;
  int unlocked;
  real hold_tol;
  int los_job;
  int los_jobs;
  int acq_jobs;
  real acq_offset;
  int relock_jobs;
  int relock_at;
  int freq_step_job;
  real freq_step;
  real skew;
  bit held_before_step;
  int unlock_at;
  int hold_end_at;
  int kp;
  int ki;
  int ramp_job;
  int ramp_pos;
  int back_pos;
  real ramp_deg;
  int ramp_len;
  int turn_expect;
  int turns_seen;
  int realign;
  int realign_errors;
  int realign_checks;
  real sent_re;
  real sent_im;
  int slip_jobs;
  int step_slip_job;
  real step_nu_tol;
  real nu_before_step;
  real step_nu_move;
  int errors;
  int checks;
  int save_errors;
  int save_checks;
  longint unsigned cycle;

  bit finished = 1'b0;

  task automatic fail(input string reason);
    if (!finished) begin
      finished = 1'b1;
      $display("NZC_RESULT FAIL %s %s", run_name, reason);
      $finish;
    end
    forever @(posedge clk);
  endtask

  // context store model of the CARRIER bank
  logic [63:0] cfg_mem[CARRIERS][2];
  logic [63:0] st_mem[CARRIERS][3];
  logic dbe_mark[CARRIERS][3];
  logic [2:0] rsp_pipe_valid;
  nzc_ctx_rsp_t rsp_pipe[3];
  int save_count[CARRIERS];
  int load_count;

  always_ff @(posedge clk) begin
    ctx_carrier_req_ready <= $urandom_range(99) < ready_pct;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_pipe_valid <= '0;
    end else begin
      rsp_pipe_valid <= {rsp_pipe_valid[1:0], 1'b0};
      rsp_pipe[2] <= rsp_pipe[1];
      rsp_pipe[1] <= rsp_pipe[0];
      if (carrier_ctx_req_valid && ctx_carrier_req_ready) begin
        if (carrier_ctx_req.write) begin
          if (carrier_ctx_req.region != NZC_CTX_STATE || carrier_ctx_req.word > 2) begin
            fail("write outside the state words");
          end
          st_mem[carrier_ctx_req.carrier][carrier_ctx_req.word[1:0]] <= carrier_ctx_req.wdata;
          dbe_mark[carrier_ctx_req.carrier][carrier_ctx_req.word[1:0]] <= 1'b0;
          save_count[carrier_ctx_req.carrier] <= save_count[carrier_ctx_req.carrier] + 1;
        end else begin
          rsp_pipe_valid[0] <= 1'b1;
          load_count <= load_count + 1;
          if (carrier_ctx_req.region == NZC_CTX_CFG) begin
            rsp_pipe[0] <= '{
                rdata: cfg_mem[carrier_ctx_req.carrier][carrier_ctx_req.word[0]],
                sbe: 1'b0,
                dbe: 1'b0
            };
          end else begin
            rsp_pipe[0] <= '{
                rdata:
                dbe_mark[carrier_ctx_req.carrier][carrier_ctx_req.word[1:0]]
                ?
                ~st_mem[carrier_ctx_req.carrier][carrier_ctx_req.word[1:0]]
                :
                st_mem[carrier_ctx_req.carrier][carrier_ctx_req.word[1:0]],
                sbe: 1'b0,
                dbe: dbe_mark[carrier_ctx_req.carrier][carrier_ctx_req.word[1:0]]
            };
          end
        end
      end
    end
  end

  assign ctx_carrier_rsp_valid = rsp_pipe_valid[2];
  assign ctx_carrier_rsp = rsp_pipe[2];

  // expected output stream
  logic [31:0] expect_queue[$];
  logic [2:0] expect_ctl_queue[$];
  nzc_stage_evt_t expect_evt_queue[$];
  logic passed_drop_queue[$];
  logic passed_slip_queue[$];
  int drops_seen;
  int slips_seen;
  int sat_expected;
  int sat_seen;

  always @(posedge clk) begin
    if (rst_n) begin
      sat_seen <= sat_seen + int'(carrier_regs_sat);
      if (carrier_frame_valid) begin
        logic [31:0] want;
        logic [ 2:0] ctl;
        nzc_stage_evt_t evt;
        logic passed_drop;
        logic passed_slip;
        if (expect_queue.size() == 0) fail("unexpected output beat");
        want = expect_queue.pop_front();
        ctl  = expect_ctl_queue.pop_front();
        evt  = expect_evt_queue.pop_front();
        if (carrier_frame_sample.evt != evt) begin
          fail($sformatf("event bits %b, expected %b", carrier_frame_sample.evt, evt));
        end
        passed_drop = passed_drop_queue.pop_front();
        if (carrier_frame_sample.evt.carrier_drop && !passed_drop) drops_seen++;
        passed_slip = passed_slip_queue.pop_front();
        if (carrier_frame_sample.evt.carrier_slip && !passed_slip) slips_seen++;
        if ({carrier_frame_sample.tok, carrier_frame_sample.last, carrier_frame_sample.sym} != ctl) begin
          fail($sformatf(
               "control bits %b, expected %b",
               {
                 carrier_frame_sample.tok, carrier_frame_sample.last, carrier_frame_sample.sym
               },
               ctl
               ));
        end
        if (carrier_frame_sample.data != want) begin
          errors++;
          if (errors < 5) begin
            $display("mismatch at cycle %0d: got %08x expected %08x", cycle,
                     carrier_frame_sample.data, want);
          end
        end
        checks++;
      end
    end
  end

  // equalizer errors: model value, and twelve cycles from the sample's entry
  nzc_eq_err_t err_expect_queue[$];
  int err_position_queue[$];
  longint unsigned entry_cycle[512];
  int entry_position;
  int err_errors;
  int err_checks;
  int dd_seen;

  always @(posedge clk) begin
    if (rst_n && eq_carrier_valid) begin
      if (eq_carrier_sample.tok) begin
        entry_position <= 0;
      end else begin
        entry_cycle[entry_position] <= cycle;
        entry_position <= entry_position + 1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && carrier_eq_err_valid) begin
      nzc_eq_err_t want;
      int p;
      if (err_expect_queue.size() == 0) fail("unexpected equalizer error");
      want = err_expect_queue.pop_front();
      p = err_position_queue.pop_front();
      if (entry_cycle[p] + 12 != cycle) begin
        fail($sformatf("equalizer error of position %0d %0d cycles after its sample", p,
                       cycle - entry_cycle[p]));
      end
      if (carrier_eq_err != want) begin
        err_errors++;
        if (err_errors < 5) begin
          $display("error mismatch at position %0d: got %0d %b %08x expected %0d %b %08x", p,
                   carrier_eq_err.carrier, carrier_eq_err.dd, carrier_eq_err.err, want.carrier,
                   want.dd, want.err);
        end
      end
      if (carrier_eq_err.dd) dd_seen++;
      err_checks++;
    end
  end

  // offset-qpsk timing feedback: model value, fourteen cycles from the position's entry
  nzc_timing_fb_t tfb_expect_queue[$];
  int tfb_position_queue[$];
  int tfb_errors;
  int tfb_checks;

  always @(posedge clk) begin
    if (rst_n && carrier_timing_fb_valid) begin
      nzc_timing_fb_t want;
      int p;
      if (tfb_expect_queue.size() == 0) fail("unexpected timing feedback");
      want = tfb_expect_queue.pop_front();
      p = tfb_position_queue.pop_front();
      if (entry_cycle[p] + 14 != cycle) begin
        fail($sformatf("timing feedback of position %0d %0d cycles after it entered", p,
                       cycle - entry_cycle[p]));
      end
      if (carrier_timing_fb != want) begin
        tfb_errors++;
        if (tfb_errors < 5) begin
          $display("timing feedback mismatch at position %0d: got %0d %0d %0d expected %0d %0d %0d",
                   p, carrier_timing_fb.carrier, carrier_timing_fb.err, carrier_timing_fb.metric,
                   want.carrier, want.err, want.metric);
        end
      end
      tfb_checks++;
    end
  end

  // saved reports
  int saved_pulses[CARRIERS];
  int saved_expected[CARRIERS];
  logic [63:0] save_expect[CARRIERS][3];

  always @(posedge clk) begin
    if (rst_n && carrier_engine_saved_valid) begin
      saved_pulses[carrier_engine_saved_carrier] <= saved_pulses[carrier_engine_saved_carrier] + 1;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) fail("watchdog");
  end

  task automatic drive_idle();
    eq_carrier_valid  <= 1'b0;
    eq_carrier_sample <= '0;
    @(posedge clk);
  endtask

  // one job of carrier c
  task automatic run_job(input int job, input int c, input bit fresh, input bit close,
                         input bit dbe);
    nzc_token_t token;
    longint unsigned st0;
    longint unsigned st1;
    longint unsigned st2;
    int fb_n[$];
    int fb_r[$];
    nzc_frame_fb_t fb_word[$];
    int k;
    int err_dd;
    int err_known;
    nzc_stage_evt_t in_evt;
    real corr_re;
    real corr_im;
    int last_check;
    int order;
    nzc_stage_evt_t out_evt;
    int tfb_err;
    int tfb_metric;
    int err_re;
    int err_im;

    // the scheduler never grants a carrier whose save is outstanding
    if (saved_pulses[c] != saved_expected[c]) begin
      drive_idle();
      while (saved_pulses[c] != saved_expected[c]) @(posedge clk);
    end

    if (dbe) begin
      dbe_mark[c][0] = 1'b1;
      dbe_mark[c][1] = 1'b1;
      dbe_mark[c][2] = 1'b1;
    end
    token = '0;
    token.job.carrier = NZC_CARRIER_W'(c);
    token.job.seq = 8'(job);
    token.job.flags.close = close;
    token.job.flags.epoch = fresh;
    token.modulation = nzc_mod_e'(modulation);
    token.fresh = fresh;
    // timing is locked from the second job of a carrier on, except in the unlock jobs
    token.timing_lock = !fresh && unlocked == 0 && !(job >= unlock_job && job < unlock_job + carriers);
    // loss of signal: the signal is off in the jobs flagged LOS, and in the jobs after them every
    // sample carries eq_acq while the stimulus turns at an extra rate, which stands in for the
    // output of a reacquiring equalizer
    token.job.flags.los = los_job >= 0 && job_in_pass >= los_job && job_in_pass < los_job + los_jobs;
    // a discontinuity or a lost context sends nzc_frame back to SEARCH, which clears the hold
    token.job.flags.disc = job_in_pass == disc_job;
    token.ctx_lost = job_in_pass == lost_job;
    if ((token.job.flags.disc || token.ctx_lost) && !fresh && st_mem[c][1][23]) held_cleared++;
    cs_signal(!token.job.flags.los);
    cs_frequency((los_job >= 0 && job_in_pass >= los_job + los_jobs && job_in_pass < los_job + los_jobs + acq_jobs
                  ? offset + acq_offset : offset)
                 + (freq_step_job >= 0 && job_in_pass >= freq_step_job ? freq_step : 0.0));
    saved_expected[c]++;

    eq_carrier_valid  <= 1'b1;
    eq_carrier_sample <= '{tok: 1'b1, last: close, sym: 1'b0, evt: '0, data: '0};
    eq_carrier_token  <= token;
    expect_queue.push_back('0);
    expect_ctl_queue.push_back({1'b1, close, 1'b0});
    expect_evt_queue.push_back('0);
    passed_drop_queue.push_back(1'b0);
    @(posedge clk);
    eq_carrier_valid <= 1'b0;
    eq_carrier_token <= 'x;
    if (close) begin
      for (int i = 0; i < 63; i++) drive_idle();
      return;
    end

    cm_carrier_job_start(modulation, int'(fresh), int'(token.timing_lock), cfg_mem[c][0], cfg_mem[c][1], st_mem[c][0],
                         st_mem[c][1], st_mem[c][2], int'(dbe_mark[c][0]), int'(dbe_mark[c][1]),
                         int'(dbe_mark[c][2]), int'(token.job.flags.los), int'(token.job.flags.disc),
                         int'(token.ctx_lost));

    // rotations at a mid-job check and at the last symbol
    if (fb_mode == 1) begin
      fb_n.push_back(255);
      fb_r.push_back(1 + (job % 7));
      fb_n.push_back(511);
      fb_r.push_back(1 + ((job + 3) % 7));
    end
    // pilot checks with random phases, some with a rotation and some without
    if (fb_mode == 2) begin
      fb_n.push_back(127);
      fb_r.push_back((job % 3 == 0) ? 2 * (job % 4) : 0);
      fb_n.push_back(383);
      fb_r.push_back(0);
      fb_n.push_back(511);
      fb_r.push_back((job % 2) * 4);
    end
    // a unique-word check without rotation in every job, so the frame position is held throughout
    if (fb_mode == 4 || fb_mode == 5) begin
      fb_n.push_back(255);
      fb_r.push_back(0);
    end
    // and in the job of the step, a check after the stage's own quarter turn that still reports the
    // quarter rotation, as a check whose known symbols came before the turn landed does
    if (fb_mode == 5 && job_in_pass == step_job) begin
      fb_n.push_back(301);
      fb_r.push_back(step_deg > 0.0 ? 2 : 6);
    end
    foreach (fb_n[i]) begin
      // one synthetic pulse in six announces no span, as nzc_frame does when it returns to SEARCH
      bit search;
      bit spans;
      search = $urandom % 6 == 0;
      spans = (fb_mode == 1 && !search) || fb_mode == 4 || fb_mode == 5;
      fb_word.push_back('{
          carrier: NZC_CARRIER_W'(c),
          rotate: fb_mode == 1 || fb_r[i] != 0,
          rotation: 3'(fb_r[i]),
          pilot: fb_mode == 2,
          phase: 16'($urandom),
          gap: spans ? NZC_KNOWN_GAP_W'(fb_mode >= 4 ? 1 + $urandom % 299 : $urandom % 300) : '0,
          span: spans ? NZC_KNOWN_SPAN_W'(fb_mode >= 4 ? 1 + $urandom % 99 : $urandom % 100) : '0
      });
      cm_carrier_feedback(fb_n[i], int'(fb_word[i].rotate), fb_r[i], int'(fb_word[i].pilot),
                          int'(fb_word[i].phase), int'(fb_word[i].gap), int'(fb_word[i].span));
    end

    for (int i = 0; i < 63; i++) drive_idle();
    k = 0;
    corr_re = 0.0;
    corr_im = 0.0;
    last_check = -1;
    order = modulation == 0 ? 1 : (modulation == 3 ? 3 : 2);
    for (int p = 0; p < 512; p++) begin
      logic [31:0] stim;
      logic [31:0] want;
      // off time: every symbol centre carries the sample halfway between two symbols
      stim = cs_sample(offtime != 0 ? !(p & 1) : p & 1);
      want = cm_carrier_sample(p, int'($signed(stim[31:16])), int'($signed(stim[15:0])), p & 1);
      if (cm_carrier_eq_err(err_dd, err_known, err_re, err_im) != 0) begin
        err_expect_queue.push_back('{
            carrier: NZC_CARRIER_W'(c),
            dd: err_dd[0],
            known: err_known[0],
            err: {16'(err_re), 16'(err_im)}
        });
        err_position_queue.push_back(p);
      end
      // offset qpsk after the step: the output of symbol centre p carries the symbol whose I centre was at
      // p - 2, and is back on its point when it lies within 45 degrees of it or of its opposite
      if (realign >= 0 && p[0]) begin
        if (job_in_pass > step_job || (job_in_pass == step_job && p > 200 + 2 * realign)) begin
          real zr;
          real zi;
          real dot;
          real across;
          zr = real'($signed(want[31:16]));
          zi = real'($signed(want[15:0]));
          dot = zr * sent_re + zi * sent_im;
          across = zi * sent_re - zr * sent_im;
          if ((across < 0.0 ? -across : across) >= (dot < 0.0 ? -dot : dot)) begin
            realign_errors++;
            if (realign_errors < 5) $display("symbol off its point at job %0d position %0d", job_in_pass, p);
          end
          realign_checks++;
        end
        sent_re = cs_symbol_re();
        sent_im = cs_symbol_im();
      end
      // stand-in for nzc_frame: pilot blocks of 16 centres ending at positions 127, 255, 383 and 511,
      // correlated against the transmitted symbols on the model's output
      if (fb_mode == 3 && p[0]) begin
        real zr;
        real zi;
        real kr;
        real ki;
        zr = real'($signed(want[31:16]));
        zi = real'($signed(want[15:0]));
        kr = cs_symbol_re();
        ki = cs_symbol_im();
        if (p % 128 >= 97) begin
          corr_re += zr * kr + zi * ki;
          corr_im += zi * kr - zr * ki;
        end else if (job_in_pass >= ser_from_job && p > last_check + 16 && p <= 511) begin
          real diff;
          diff = $atan2(zi * kr - zr * ki, zr * kr + zi * ki);
          ser_count[pass]++;
          if (diff > 3.14159265358979 / real'(1 << order) || diff < -3.14159265358979 / real'(1 << order))
            ser_errors[pass]++;
        end
        if (p % 128 == 127) begin
          int phase;
          int units;
          int r;
          phase = int'($rtoi($atan2(corr_im, corr_re) / 6.283185307179586 * 65536.0 + 65536.5)) % 65536;
          units = ((phase + (32768 >> order)) >> (16 - order)) % (1 << order);
          r = (units << (3 - order)) % 8;
          if (r != 0 && job_in_pass >= step_job && step_job >= 0) corrections++;
          fb_n.push_back(p);
          fb_r.push_back(r);
          fb_word.push_back('{
              carrier: NZC_CARRIER_W'(c),
              rotate: r != 0,
              rotation: 3'(r),
              pilot: 1'b1,
              phase: 16'(phase),
              gap: '0,
              span: '0
          });
          cm_carrier_feedback(p, int'(r != 0), r, 1, phase, 0, 0);
          corr_re = 0.0;
          corr_im = 0.0;
          last_check = p;
        end
      end
      if (cm_carrier_timing_fb(tfb_err, tfb_metric) != 0) begin
        tfb_expect_queue.push_back('{
            carrier: NZC_CARRIER_W'(c),
            err: 16'(tfb_err),
            metric: NZC_TIMING_METRIC_W'(tfb_metric)
        });
        tfb_position_queue.push_back(p);
      end
      // events of earlier stages pass, and the carrier adds its drop and slip
      in_evt = ($urandom % 50 == 0) ? 4'($urandom) : 4'd0;
      if (los_job >= 0 && job_in_pass >= los_job + los_jobs && job_in_pass < los_job + los_jobs + acq_jobs) begin
        in_evt.eq_acq = 1'b1;
      end
      cm_carrier_eq_event(int'(in_evt.eq_div), int'(in_evt.eq_acq));
      out_evt = in_evt;
      out_evt.carrier_drop = in_evt.carrier_drop || cm_carrier_drop() != 0;
      out_evt.carrier_slip = in_evt.carrier_slip || cm_carrier_slip() != 0;
      if (step_slip_job < 0 && job_in_pass >= step_job && step_job >= 0 && cm_carrier_slip() != 0) begin
        step_slip_job = job_in_pass;
      end
      eq_carrier_valid  <= 1'b1;
      eq_carrier_sample <= '{tok: 1'b0, last: p == 511, sym: p[0], evt: in_evt, data: stim};
      expect_queue.push_back(want);
      expect_ctl_queue.push_back({1'b0, p == 511, p[0] == 1'b1});
      expect_evt_queue.push_back(out_evt);
      passed_drop_queue.push_back(in_evt.carrier_drop);
      passed_slip_queue.push_back(in_evt.carrier_slip);
      if (job_in_pass == step_job && p == 200) cs_phase_step(step_deg);
      // a turn spread over ramp_len samples, and the same turn back from back_pos
      if (job_in_pass == ramp_job && p == ramp_pos) cs_phase_ramp(ramp_deg, ramp_len);
      if (job_in_pass == ramp_job && p == back_pos) cs_phase_ramp(-ramp_deg, ramp_len);
      frame_carrier_fb_valid <= k < fb_n.size() && p == fb_n[k] + 15;
      if (k < fb_n.size()) begin
        frame_carrier_fb <= fb_word[k];
      end
      if (k < fb_n.size() && p == fb_n[k] + 15) k++;
      @(posedge clk);
    end
    // feedback of a check at the job's last symbols arrives after the token has passed, one
    // assignment per signal and time step, so the next token replaces the last sample
    for (int q = 512; k < fb_n.size(); q++) begin
      eq_carrier_valid <= 1'b0;
      frame_carrier_fb_valid <= q == fb_n[k] + 15;
      frame_carrier_fb <= fb_word[k];
      @(posedge clk);
      if (q == fb_n[k] + 15) k++;
    end
    frame_carrier_fb_valid <= 1'b0;
    turns_seen += cm_carrier_turns();
    cm_carrier_job_end(511, st0, st1, st2);
    save_expect[c][0] = st0;
    save_expect[c][1] = st1;
    save_expect[c][2] = st2;
    sat_expected += cm_carrier_sat();
  endtask

  // state written back against the model
  always @(posedge clk) begin
    if (rst_n && carrier_ctx_req_valid && ctx_carrier_req_ready && carrier_ctx_req.write) begin
      if (carrier_ctx_req.wdata != save_expect[carrier_ctx_req.carrier][carrier_ctx_req.word[1:0]]) begin
        $display("save mismatch carrier %0d word %0d: got %016x expected %016x",
                 carrier_ctx_req.carrier, carrier_ctx_req.word, carrier_ctx_req.wdata,
                 save_expect[carrier_ctx_req.carrier][carrier_ctx_req.word[1:0]]);
        save_errors++;
      end
      save_checks++;
    end
  end

  int first_lock[CARRIERS];

  initial begin
    int seed;
    longint unsigned cfg0;
    real nu_true;
    if (!$value$plusargs("run=%s", run_name)) run_name = "carrier";
    if (!$value$plusargs("mod=%d", modulation)) modulation = 1;
    if (!$value$plusargs("offset=%f", offset)) offset = 0.01;
    if (!$value$plusargs("esn0=%f", esn0)) esn0 = 10.0;
    if (!$value$plusargs("amp=%f", amplitude)) amplitude = 8000.0;
    if (!$value$plusargs("jobs=%d", jobs)) jobs = 16;
    if (!$value$plusargs("carriers=%d", carriers)) carriers = 1;
    if (!$value$plusargs("fb=%d", fb_mode)) fb_mode = 0;
    if (!$value$plusargs("dbe_job=%d", dbe_job)) dbe_job = -1;
    if (!$value$plusargs("disc_job=%d", disc_job)) disc_job = -1;
    if (!$value$plusargs("lost_job=%d", lost_job)) lost_job = -1;
    if (!$value$plusargs("close_job=%d", close_job)) close_job = -1;
    if (!$value$plusargs("fresh_job=%d", fresh_job)) fresh_job = -1;
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 100;
    if (!$value$plusargs("lock_job=%d", lock_job)) lock_job = -1;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("blk=%d", block_mode)) block_mode = 0;
    if (!$value$plusargs("unlock_job=%d", unlock_job)) unlock_job = -100;
    if (!$value$plusargs("step_job=%d", step_job)) step_job = -1;
    if (!$value$plusargs("step_deg=%f", step_deg)) step_deg = 0.0;
    if (!$value$plusargs("slip=%d", slip_expect)) slip_expect = -1;
    if (!$value$plusargs("phase_noise=%f", phase_noise)) phase_noise = 0.0;
    if (!$value$plusargs("compare=%d", compare)) compare = 0;
    if (!$value$plusargs("kpil=%d", kpil)) kpil = 0;
    if (!$value$plusargs("ser_from=%d", ser_from_job)) ser_from_job = step_job >= 0 ? step_job + 1 : 4;
    if (!$value$plusargs("freq_tol=%f", freq_tol)) freq_tol = 0.0;
    if (!$value$plusargs("blk_min=%d", blk_min)) blk_min = 0;
    if (!$value$plusargs("offtime=%d", offtime)) offtime = 0;
    if (!$value$plusargs("unlocked=%d", unlocked)) unlocked = 0;
    if (!$value$plusargs("hold_tol=%f", hold_tol)) hold_tol = 0.0;
    if (!$value$plusargs("los_job=%d", los_job)) los_job = -1;
    if (!$value$plusargs("los_jobs=%d", los_jobs)) los_jobs = 0;
    if (!$value$plusargs("acq_jobs=%d", acq_jobs)) acq_jobs = 0;
    if (!$value$plusargs("acq_offset=%f", acq_offset)) acq_offset = 0.0;
    if (!$value$plusargs("relock=%d", relock_jobs)) relock_jobs = -1;
    if (!$value$plusargs("freq_step_job=%d", freq_step_job)) freq_step_job = -1;
    if (!$value$plusargs("freq_step=%f", freq_step)) freq_step = 0.0;
    if (!$value$plusargs("skew=%f", skew)) skew = 0.0;
    if (!$value$plusargs("kp=%d", kp)) kp = 6;
    if (!$value$plusargs("ki=%d", ki)) ki = 13;
    if (!$value$plusargs("ramp_job=%d", ramp_job)) ramp_job = -1;
    if (!$value$plusargs("ramp_pos=%d", ramp_pos)) ramp_pos = -1;
    if (!$value$plusargs("back_pos=%d", back_pos)) back_pos = -1;
    if (!$value$plusargs("ramp_deg=%f", ramp_deg)) ramp_deg = 0.0;
    if (!$value$plusargs("ramp_len=%d", ramp_len)) ramp_len = 1;
    if (!$value$plusargs("turns=%d", turn_expect)) turn_expect = -1;
    if (!$value$plusargs("realign=%d", realign)) realign = -1;
    if (!$value$plusargs("slip_jobs=%d", slip_jobs)) slip_jobs = 0;
    if (!$value$plusargs("step_nu_tol=%f", step_nu_tol)) step_nu_tol = 0.0;
    relock_at = -1;
    held_before_step = 1'b0;
    turns_seen = 0;
    realign_errors = 0;
    realign_checks = 0;
    sent_re = 0.0;
    sent_im = 0.0;
    step_slip_job = -1;
    nu_before_step = 0.0;
    step_nu_move = 0.0;
    unlock_at = -1;
    hold_end_at = -1;

    errors = 0;
    drops_seen = 0;
    slips_seen = 0;
    checks = 0;
    err_errors = 0;
    tfb_errors = 0;
    tfb_checks = 0;
    err_checks = 0;
    dd_seen = 0;
    entry_position = 0;
    save_errors = 0;
    save_checks = 0;
    held_cleared = 0;
    cycle = 0;
    sat_expected = 0;
    sat_seen = 0;
    load_count = 0;
    eq_carrier_valid = 1'b0;
    eq_carrier_sample = '0;
    eq_carrier_token = '0;
    frame_carrier_fb_valid = 1'b0;
    frame_carrier_fb = '0;
    for (int c = 0; c < CARRIERS; c++) begin
      cfg0 = 64'(kp) | (64'(ki) << 8) | (64'd9 << 16) | (64'd1 << 24) | (64'd1 << 25) | (64'd64 << 32)
          | (64'd16 << 40);
      // block frequency estimate in place of the symbol-rate detector
      if (block_mode != 0) cfg0 = cfg0 & ~(64'd1 << 25) | (64'd1 << 26) | (64'd1 << 48);
      // pilot residual at a quarter on carrier 0, whole on carrier 1, off on carrier 2
      if (fb_mode == 2 && c != 2) cfg0 = cfg0 | (64'd1 << 27) | (64'(c == 0 ? 2 : 0) << 56);
      // pilot residual on carrier 0, and in a comparison only on the second pass (carrier 1)
      if (fb_mode == 3 && (compare != 0 ? c == 1 : c == 0)) cfg0 = cfg0 | (64'd1 << 27) | (64'(kpil) << 56);
      cfg_mem[c][0] = cfg0;
      // reference radius at the stimulus amplitude, and far above it on carrier 2 to saturate
      cfg_mem[c][1] = 64'(c * 1000) | (64'(c == 2 ? 32767 : 8000) << 32) | (64'd40 << 48)
          | (64'(blk_min) << 55);
      st_mem[c][0] = '0;
      st_mem[c][1] = '0;
      st_mem[c][2] = '0;
      dbe_mark[c][0] = 1'b0;
      dbe_mark[c][1] = 1'b0;
      dbe_mark[c][2] = 1'b0;
      saved_pulses[c] = 0;
      saved_expected[c] = 0;
      save_count[c] = 0;
      first_lock[c] = -1;
    end

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    ser_errors = '{0, 0};
    ser_count = '{0, 0};
    corrections = 0;
    // a comparison runs the same stimulus twice, on carrier 0 and then on carrier 1
    for (pass = 0; pass < (compare != 0 ? 2 : 1); pass++) begin
      cs_init(seed, modulation, amplitude, esn0, offset, 0.3);
      cs_phase_noise(phase_noise);
      cs_skew(skew);
      for (int j = 0; j < jobs; j++) begin
        int c;
        c = compare != 0 ? pass : j % carriers;
        job_in_pass = j;
        run_job(pass * jobs + j, c, compare != 0 ? j == 0 : (j < carriers || j == fresh_job),
                j == close_job, j == dbe_job);
        if (first_lock[c] < 0 && save_expect[c][1][32] && j != close_job) first_lock[c] = j;
        if (relock_at < 0 && los_job >= 0 && j >= los_job + los_jobs + acq_jobs && save_expect[c][1][32]) begin
          relock_at = j;
        end
        // phase step: the hold and nu before it, and the largest move of nu at a job end from the step on
        if (step_job >= 0 && j == step_job - 1) begin
          held_before_step = save_expect[c][1][23];
          nu_before_step = real'($signed(save_expect[c][0][63:32]));
        end
        if (step_job >= 0 && j >= step_job) begin
          real nu_move;
          nu_move = real'($signed(save_expect[c][0][63:32])) - nu_before_step;
          if ((nu_move < 0.0 ? -nu_move : nu_move) > step_nu_move) step_nu_move = nu_move < 0.0 ? -nu_move : nu_move;
        end
        // frequency step: the hold set before it, the first job after it that ends unlocked, the end of
        // the hold, and the lock after that end
        if (freq_step_job >= 0 && j == freq_step_job - 1) held_before_step = save_expect[c][1][23];
        if (freq_step_job >= 0 && j >= freq_step_job && unlock_at < 0 && !save_expect[c][1][32]) unlock_at = j;
        if (freq_step_job >= 0 && j >= freq_step_job && hold_end_at < 0 && !save_expect[c][1][23]) hold_end_at = j;
        if (relock_at < 0 && hold_end_at >= 0 && j > hold_end_at && save_expect[c][1][32]) relock_at = j;
      end
    end
    drive_idle();
    repeat (200) @(posedge clk);

    nu_true = offset / 2.0 * 4294967296.0;
    if (expect_queue.size() != 0) fail("missing output beats");
    for (int c = 0; c < carriers; c++) begin
      if (saved_pulses[c] != saved_expected[c]) begin
        fail($sformatf(
             "carrier %0d: %0d saved pulses, expected %0d", c, saved_pulses[c], saved_expected[c]));
      end
    end
    if (sat_seen != sat_expected)
      fail($sformatf("saturations %0d, expected %0d", sat_seen, sat_expected));
    if (errors != 0) fail($sformatf("%0d mismatches in %0d checks", errors, checks));
    if (err_expect_queue.size() != 0) fail("missing equalizer errors");
    if (err_errors != 0) fail($sformatf("%0d of %0d equalizer errors differ", err_errors, err_checks));
    if (err_checks == 0) fail("no equalizer error checked");
    if (tfb_expect_queue.size() != 0) fail("missing timing feedback");
    // both flagged jobs must find a saved hold to clear
    if (held_cleared != int'(disc_job >= 0) + int'(lost_job >= 0)) begin
      fail($sformatf("%0d flagged jobs loaded a saved hold", held_cleared));
    end
    // a phase step of a locked carrier must show as a drop of the short-window metric
    if (step_job >= 0 && fb_mode != 3 && drops_seen == 0) fail("no carrier drop after the phase step");
    // +slip=1: the loops' own turn after the step is reported, +slip=0: no slip is reported
    if (slip_expect == 1 && slips_seen == 0) fail("no slip reported after the phase step");
    if (slip_expect == 0 && slips_seen != 0) fail($sformatf("%0d slips reported", slips_seen));
    if (slip_expect >= 0) $display("slips reported: %0d", slips_seen);
    // +turns=1: at least one quarter turn of offset qpsk, +turns=0: none
    if (turn_expect == 1 && turns_seen == 0) fail("no quarter turn");
    if (turn_expect == 0 && turns_seen != 0) fail($sformatf("%0d quarter turns", turns_seen));
    if (modulation == 2) $display("quarter turns: %0d", turns_seen);
    // a quarter step under a held frame position: held before it, a slip event in the job of the step
    // or in the slip_jobs - 1 after it, every symbol back on its point from realign symbols after the
    // step on, and nu at the end of every job from the step on within step_nu_tol of the symbol rate of
    // its value before the step
    if (slip_jobs > 0) begin
      if (!held_before_step) fail("no frequency hold before the step");
      if (step_slip_job < 0 || step_slip_job >= step_job + slip_jobs) begin
        fail($sformatf("no slip event by job %0d (first slip from the step %0d)", step_job + slip_jobs - 1,
                       step_slip_job));
      end
      $display("first slip event from the step in job %0d", step_slip_job);
    end
    if (realign >= 0) begin
      if (realign_checks == 0) fail("no symbol checked after the step");
      if (realign_errors != 0) begin
        fail($sformatf("%0d of %0d symbols off their point from %0d symbols after the step", realign_errors,
                       realign_checks, realign));
      end
    end
    if (step_nu_tol > 0.0) begin
      if (step_nu_move > step_nu_tol * 2147483648.0) begin
        fail($sformatf("frequency moved by up to %0.5f of the symbol rate from %0.5f before the step",
                       2.0 * step_nu_move / 4294967296.0, 2.0 * nu_before_step / 4294967296.0));
      end
      $display("frequency moved by up to %0.5f of the symbol rate from %0.5f before the step",
               2.0 * step_nu_move / 4294967296.0, 2.0 * nu_before_step / 4294967296.0);
    end
    if (fb_mode == 3) begin
      $display("symbol errors %0d of %0d without and %0d of %0d with the pilot residual, %0d corrections",
               ser_errors[0], ser_count[0], ser_errors[1], ser_count[1], corrections);
      // a step before a pilot block is corrected by that block alone, with no error afterwards
      if (step_job >= 0 && corrections != 1) fail($sformatf("%0d corrections after the step", corrections));
      if (step_job >= 0 && ser_errors[0] != 0) fail($sformatf("%0d symbol errors after the step", ser_errors[0]));
      if (compare != 0 && ser_errors[1] * ser_count[0] >= ser_errors[0] * ser_count[1]) begin
        fail("symbol error rate with the pilot residual not below the rate without it");
      end
    end
    if (tfb_errors != 0) fail($sformatf("%0d of %0d timing feedbacks differ", tfb_errors, tfb_checks));
    if (modulation == 2 && tfb_checks == 0) fail("no timing feedback checked");
    if (save_errors != 0) fail($sformatf("%0d state words differ", save_errors));
    if (save_checks == 0) fail("no state written");
    // frequency alone, where the lock score cannot rise at low Es/N0
    if (freq_tol > 0.0) begin
      real nu;
      nu = real'($signed(st_mem[0][0][63:32]));
      if ((nu - nu_true) > freq_tol * 2147483648.0 || (nu_true - nu) > freq_tol * 2147483648.0) begin
        fail($sformatf("frequency %f, expected %f", nu, nu_true));
      end
      $display("frequency %0.5f of the symbol rate after %0d jobs", 2.0 * nu / 4294967296.0, jobs);
    end
    // off-time symbols must leave the frequency at its initial value
    if (hold_tol > 0.0) begin
      real nu;
      nu = real'($signed(st_mem[0][0][63:32]));
      if (nu > hold_tol * 2147483648.0 || -nu > hold_tol * 2147483648.0) begin
        fail($sformatf("frequency %0.5f of the symbol rate, held within %0.5f", 2.0 * nu / 4294967296.0,
                       hold_tol));
      end
      $display("frequency %0.5f of the symbol rate after %0d jobs", 2.0 * nu / 4294967296.0, jobs);
    end
    // a frequency step under a held frame position: the hold armed before the step, and ended at the
    // capture of the second job in a row that ends unlocked
    if (freq_step_job >= 0) begin
      if (!held_before_step) fail("no frequency hold before the step");
      if (unlock_at < 0 || hold_end_at != unlock_at + 1) begin
        fail($sformatf("frequency hold ended after job %0d, first job unlocked %0d", hold_end_at, unlock_at));
      end
      $display("first job unlocked %0d, frequency hold ended after job %0d", unlock_at, hold_end_at);
      nu_true = (offset + freq_step) / 2.0 * 4294967296.0;
    end
    // lock again within the given number of jobs after the equalizer's reacquisition or the end of the
    // frequency hold, at the offset
    if (relock_jobs >= 0) begin
      real nu;
      int from;
      from = freq_step_job >= 0 ? hold_end_at : los_job + los_jobs + acq_jobs;
      nu = real'($signed(st_mem[0][0][63:32]));
      if (relock_at < 0 || relock_at > from + relock_jobs) begin
        fail($sformatf("relock: no lock again by job %0d (lock again %0d)", from + relock_jobs, relock_at));
      end
      if ((nu - nu_true) > 0.002 * 2147483648.0 || (nu_true - nu) > 0.002 * 2147483648.0) begin
        fail($sformatf("frequency %f, expected %f", nu, nu_true));
      end
      $display("lock again after job %0d, frequency %0.5f of the symbol rate", relock_at,
               2.0 * nu / 4294967296.0);
    end
    if (lock_job >= 0) begin
      real nu;
      nu = real'($signed(st_mem[0][0][63:32]));
      if (first_lock[0] < 0 || first_lock[0] > lock_job) begin
        fail($sformatf("no lock by job %0d (first lock %0d)", lock_job, first_lock[0]));
      end
      if ((nu - nu_true) > 0.002 * 2147483648.0 || (nu_true - nu) > 0.002 * 2147483648.0) begin
        fail($sformatf("frequency %f, expected %f", nu, nu_true));
      end
      $display("lock after job %0d (%0d symbols), frequency %0.5f of the symbol rate",
               first_lock[0], (first_lock[0] + 1) * 256, 2.0 * nu / 4294967296.0);
    end
    $display("%0d carrier drops", drops_seen);
    $display("%0d samples, %0d equalizer errors (%0d with dd), %0d timing feedbacks and %0d state words checked",
             checks, err_checks, dd_seen, tfb_checks, save_checks);
    finished = 1'b1;
    $display("NZC_RESULT PASS %s", run_name);
    $finish;
  end

endmodule

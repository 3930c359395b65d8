module tb_frame;
  import nzc_pkg::*;

  localparam int unsigned STATE_WORDS = 10;

  import "DPI-C" function void fm_job_start(
    input int carrier,
    input int seq,
    input int modulation,
    input int fresh,
    input int close,
    input int disc,
    input int ctx_lost,
    input int timing_lock,
    input int los,
    input int ovr,
    input int overflow,
    input longint unsigned base_ts,
    input int unsigned sample_number,
    input int hb,
    input longint unsigned cfg_words[6],
    input longint unsigned state_words[STATE_WORDS],
    input int cfg_dbe,
    input int state_dbe
  );
  import "DPI-C" function void fm_sample(
    input int p,
    input int re,
    input int im,
    input int evt
  );
  import "DPI-C" function void fm_job_end();
  import "DPI-C" function int fm_out_count();
  import "DPI-C" function void fm_out_get(
    input int i,
    output int kind,
    output int unsigned d0,
    output int unsigned d1,
    output int unsigned d2,
    output int unsigned d3
  );
  import "DPI-C" function int fm_fb_count();
  import "DPI-C" function int fm_fb_pos(input int i);
  import "DPI-C" function int fm_fb_rot(input int i);
  import "DPI-C" function int fm_fb_pilot(input int i);
  import "DPI-C" function int fm_fb_phase(input int i);
  import "DPI-C" function int fm_fb_gap(input int i);
  import "DPI-C" function int fm_fb_span(input int i);
  import "DPI-C" function int unsigned fm_status();
  import "DPI-C" function longint unsigned fm_state_word(input int i);
  import "DPI-C" function int fm_sat();
  import "DPI-C" function void fs_config(
    input int id,
    input int seed,
    input int modulation,
    input int n,
    input int p,
    input int lp,
    input int sp,
    input int after_last,
    input longint unsigned uw0,
    input longint unsigned uw1,
    input longint unsigned pw,
    input real amp,
    input real esn0_db,
    input int lead
  );
  import "DPI-C" function void fs_phase_step(
    input int id,
    input longint at_symbol,
    input real degrees
  );
  import "DPI-C" function void fs_break_uw(
    input int id,
    input int frame
  );
  import "DPI-C" function void fs_break_random(input int id);
  import "DPI-C" function longint fs_symbols(input int id);
  import "DPI-C" function longint fs_uw_start(
    input int id,
    input int f
  );
  import "DPI-C" function void fs_correct(
    input int id,
    input int rotation
  );
  import "DPI-C" function void fs_shift(
    input int id,
    input longint at_symbol,
    input int dir
  );
  import "DPI-C" function int unsigned fs_sample(
    input int id,
    input int sym
  );
  import "DPI-C" function int fs_payload_bit(
    input int id,
    input int f,
    input int k,
    input int b
  );

  localparam int unsigned CARRIERS = 16;
  localparam int unsigned STIM_CARRIERS = 4;
  localparam longint unsigned WATCHDOG = 4_000_000;
  localparam logic [63:0] UW_LO = 64'hb6d3_a4f1_0e5c_9a37;
  localparam logic [63:0] UW_HI = 64'h5f21_c3e8_7d94_0b6a;
  localparam logic [63:0] PILOT_WORD = 64'h3c5a_96e1_d24b_7f08;

  logic clk;
  logic rst_n;
  logic carrier_frame_valid;
  nzc_stage_t carrier_frame_sample;
  nzc_token_t carrier_frame_token;
  logic frame_carrier_fb_valid;
  nzc_frame_fb_t frame_carrier_fb;
  logic frame_ctx_req_valid;
  nzc_ctx_req_t frame_ctx_req;
  logic ctx_frame_req_ready;
  logic ctx_frame_rsp_valid;
  nzc_ctx_rsp_t ctx_frame_rsp;
  logic frame_dma_valid;
  nzc_eng_out_t frame_dma_out;
  logic frame_engine_saved_valid;
  logic [NZC_CARRIER_W-1:0] frame_engine_saved_carrier;
  logic frame_regs_status_valid;
  nzc_eng_status_t frame_regs_status;
  logic [NZC_SAT_W-1:0] frame_regs_sat;

  nzc_frame u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .carrier_frame_valid       (carrier_frame_valid),
      .carrier_frame_sample      (carrier_frame_sample),
      .carrier_frame_token       (carrier_frame_token),
      .frame_carrier_fb_valid    (frame_carrier_fb_valid),
      .frame_carrier_fb          (frame_carrier_fb),
      .frame_ctx_req_valid       (frame_ctx_req_valid),
      .frame_ctx_req             (frame_ctx_req),
      .ctx_frame_req_ready       (ctx_frame_req_ready),
      .ctx_frame_rsp_valid       (ctx_frame_rsp_valid),
      .ctx_frame_rsp             (ctx_frame_rsp),
      .frame_dma_valid           (frame_dma_valid),
      .frame_dma_out             (frame_dma_out),
      .frame_engine_saved_valid  (frame_engine_saved_valid),
      .frame_engine_saved_carrier(frame_engine_saved_carrier),
      .frame_regs_status_valid   (frame_regs_status_valid),
      .frame_regs_status         (frame_regs_status),
      .frame_regs_sat            (frame_regs_sat)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // run settings
  string run_name;
  int modulation;
  real esn0;
  int jobs;
  int carriers;
  int uw_len;
  int payload_len;
  int pilot_len;
  int pilot_spacing;
  int after_last;
  int lead;
  real phase0;
  int slip_count;
  real slip_deg;
  int slip_first;
  int slip_period;
  int break_frame;
  int shift_late;
  int shift_early;
  int break_count;
  int break_random;
  int truth_flagged;
  int truth_first;
  int stamp_check;
  int max_miss;
  int close_job;
  int fresh_job;
  int lost_job;
  int disc_job;
  int overflow_job;
  int dbe_job;
  int dbe_words;
  int ready_pct;
  int truth;
  int min_frames;
  int expect_slip_flags;
  int expect_flag;
  int gap;
  int unlock_first;
  int unlock_jobs;
  int unlock_events;
  int unlock_expected;
  int expect_flag_count;
  int expect_flag_every;
  real pilot_phase_deg;
  real pilot_phase_tol;
  int pilot_pulses;
  int min_pilot_pulses;
  int pilot_sum_tol;
  int min_straddles;
  int straddles;
  int sym_job[CARRIERS][$];
  int sym_pos[CARRIERS][$];
  int sym_re[CARRIERS][$];
  int sym_im[CARRIERS][$];
  real esn0_step;
  logic [15:0] lock_snr[2];
  int expect_lock_diff;
  int lock_diff;
  int close_snr_check;
  int close_snr_seen;
  int close_lock_check;
  int close_lock_seen;
  logic [15:0] prev_status_snr;
  logic prev_status_frame_lock;
  real snr_tol;
  int snr_from;
  int snr_checked;
  int snr_outside;
  real snr_worst;
  int noise_checked;
  int noise_outside;
  real noise_worst;
  bit finished = 1'b0;
  longint unsigned cycle;
  int errors;

  task automatic fail(input string reason);
    if (!finished) begin
      finished = 1'b1;
      $display("NZC_RESULT FAIL %s %s", run_name, reason);
      $finish;
    end
    forever @(posedge clk);
  endtask

  function automatic void note(input string what);
    errors++;
    if (errors <= 8) $display("cycle %0d: %s", cycle, what);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) fail("watchdog");
  end

  // context store model of the FRAME bank
  logic [63:0] cfg_mem[CARRIERS][6];
  logic [63:0] st_mem[CARRIERS][STATE_WORDS];
  logic [STATE_WORDS-1:0] st_dbe[CARRIERS];
  logic [2:0] rsp_valid_pipe;
  nzc_ctx_rsp_t rsp_pipe[3];
  logic [63:0] save_expect[CARRIERS][STATE_WORDS];
  int save_words_seen;

  // starve: the other engine takes the bank for that many cycles from the end of each job
  int starve;
  int starve_left;

  always_ff @(posedge clk) begin
    if (carrier_frame_valid && carrier_frame_sample.last) starve_left <= starve + 26;
    else if (starve_left != 0) starve_left <= starve_left - 1;
    ctx_frame_req_ready <= $urandom_range(
        99
    ) < ready_pct && (starve_left == 0 || starve_left > starve);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_pipe <= '0;
    end else begin
      rsp_valid_pipe <= {rsp_valid_pipe[1:0], 1'b0};
      rsp_pipe[2] <= rsp_pipe[1];
      rsp_pipe[1] <= rsp_pipe[0];
      if (frame_ctx_req_valid && ctx_frame_req_ready) begin
        int c;
        int w;
        c = int'(frame_ctx_req.carrier);
        w = int'(frame_ctx_req.word);
        if (frame_ctx_req.write) begin
          if (frame_ctx_req.region != NZC_CTX_STATE || w >= STATE_WORDS) fail("write outside the state words");
          if (frame_ctx_req.wdata != save_expect[c][w]) begin
            note($sformatf(
                 "carrier %0d state word %0d written %016x, expected %016x",
                 c,
                 w,
                 frame_ctx_req.wdata,
                 save_expect[c][w]
                 ));
          end
          st_mem[c][w] <= frame_ctx_req.wdata;
          st_dbe[c][w] <= 1'b0;
          save_words_seen <= save_words_seen + 1;
        end else begin
          rsp_valid_pipe[0] <= 1'b1;
          if (frame_ctx_req.region == NZC_CTX_CFG) begin
            if (w > 5) fail("configuration read past word 5");
            rsp_pipe[0] <= '{rdata: cfg_mem[c][w], sbe: 1'b0, dbe: 1'b0};
          end else begin
            if (w >= STATE_WORDS) fail("state read past the last state word");
            rsp_pipe[0] <= '{
                rdata: st_dbe[c][w] ? ~st_mem[c][w] : st_mem[c][w],
                sbe: 1'b0,
                dbe: st_dbe[c][w]
            };
          end
        end
      end
    end
  end

  assign ctx_frame_rsp_valid = rsp_valid_pipe[2];
  assign ctx_frame_rsp = rsp_pipe[2];

  // saved reports
  int saved_pulses  [CARRIERS];
  int saved_expected[CARRIERS];

  always @(posedge clk) begin
    if (rst_n && frame_engine_saved_valid) begin
      saved_pulses[frame_engine_saved_carrier] <= saved_pulses[frame_engine_saved_carrier] + 1;
    end
  end

  // the angle of a pilot block summed over all its symbols, job boundary or not, with atan2 in place
  // of the CORDIC
  function automatic void check_pilot_sum(input int c, input int n, input logic [15:0] phase);
    int last;
    real sum_re;
    real sum_im;
    int expected;
    int diff;
    last = -1;
    for (int i = sym_pos[c].size() - 1; i >= 0; i--) begin
      if (sym_pos[c][i] == n) begin
        last = i;
        break;
      end
    end
    if (last < pilot_len - 1) begin
      note($sformatf("pilot block ending at %0d not in the symbol history", n));
      return;
    end
    sum_re = 0.0;
    sum_im = 0.0;
    for (int j = 0; j < pilot_len; j++) begin
      if (PILOT_WORD[j]) begin
        sum_re -= real'(sym_re[c][last-j]);
        sum_im -= real'(sym_im[c][last-j]);
      end else begin
        sum_re += real'(sym_re[c][last-j]);
        sum_im += real'(sym_im[c][last-j]);
      end
    end
    expected = int'($atan2(sum_im, sum_re) * 65536.0 / (2.0 * 3.14159265358979));
    diff = int'(16'(int'(phase) - expected));
    if (diff >= 32768) diff -= 65536;
    if (diff > pilot_sum_tol || diff < -pilot_sum_tol) begin
      note($sformatf("pilot phase %0d at %0d, whole block gives %0d", phase, n, expected));
    end
    if (sym_job[c][last-pilot_len+1] != sym_job[c][last]) straddles++;
  endfunction

  // feedback against the model, and the carrier's correction
  longint unsigned base_cycle;
  bit first_pending;
  int fb_seen;
  int fb_carrier;
  int pend_pos[$];
  int pend_rot[$];
  int pend_car[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (carrier_frame_valid && carrier_frame_sample.tok) begin
        first_pending <= 1'b1;
      end else if (carrier_frame_valid && first_pending) begin
        first_pending <= 1'b0;
        base_cycle <= cycle;
      end
      if (frame_carrier_fb_valid) begin
        int n;
        n = int'(cycle - base_cycle) - 8;
        $display("feedback of carrier %0d at position %0d, rotation %0d, pilot %0d, phase %0d",
                 frame_carrier_fb.carrier, n, frame_carrier_fb.rotation, frame_carrier_fb.pilot,
                 frame_carrier_fb.phase);
        if (fb_seen >= fm_fb_count()) begin
          note($sformatf("feedback for position %0d not in the model", n));
        end else begin
          if (fm_fb_pos(fb_seen) != n || fm_fb_rot(fb_seen) != int'(frame_carrier_fb.rotation)
              || frame_carrier_fb.rotate != (frame_carrier_fb.rotation != '0)
              || fm_fb_pilot(fb_seen) != int'(frame_carrier_fb.pilot)
              || fm_fb_phase(fb_seen) != int'(frame_carrier_fb.phase)
              || fm_fb_gap(fb_seen) != int'(frame_carrier_fb.gap)
              || fm_fb_span(fb_seen) != int'(frame_carrier_fb.span)
              || int'(frame_carrier_fb.carrier) != fb_carrier) begin
            note($sformatf(
                 {"feedback at %0d rotation %0d pilot %0d phase %0d span %0d+%0d, model %0d rotation %0d",
                  " pilot %0d phase %0d span %0d+%0d"},
                 n,
                 frame_carrier_fb.rotation,
                 frame_carrier_fb.pilot,
                 frame_carrier_fb.phase,
                 frame_carrier_fb.gap,
                 frame_carrier_fb.span,
                 fm_fb_pos(fb_seen),
                 fm_fb_rot(fb_seen),
                 fm_fb_pilot(fb_seen),
                 fm_fb_phase(fb_seen),
                 fm_fb_gap(fb_seen),
                 fm_fb_span(fb_seen)
                 ));
          end
        end
        if (frame_carrier_fb.pilot) begin
          logic signed [15:0] residual;
          residual = $signed(frame_carrier_fb.phase - {frame_carrier_fb.rotation, 13'd0});
          pilot_pulses++;
          if (pilot_sum_tol > 0) check_pilot_sum(fb_carrier, n, frame_carrier_fb.phase);
          // against the channel phase left after the rotations the testbench applied
          if (pilot_phase_tol > 0 && (real'(residual) * 360.0 / 65536.0 > pilot_phase_deg + pilot_phase_tol
              || real'(residual) * 360.0 / 65536.0 < pilot_phase_deg - pilot_phase_tol)) begin
            note($sformatf("pilot residual %0d, expected %f degrees", residual, pilot_phase_deg));
          end
        end
        fb_seen <= fb_seen + 1;
        pend_pos.push_back(n + 17);
        pend_rot.push_back(int'(frame_carrier_fb.rotation));
        pend_car.push_back(int'(frame_carrier_fb.carrier));
      end
    end
  end

  // output entries against the model, job by job
  nzc_eng_out_t got_queue[$];
  bit job_checked;
  int job_end_count;
  int status_count;
  int sat_seen;
  int sat_expected;
  int unsigned status_expected;
  int unsigned status_queue[$];
  int expect_carrier;
  int expect_seq;
  int slip_flags;
  int frames_seen;
  int flag_hits;
  int flagged_frames;
  int records_seen;
  int truth_errors;
  int entries_checked;
  int frame_errs[CARRIERS][$];
  int frame_index[CARRIERS][$];
  int stamps_checked;
  int frame_open_job[CARRIERS][$];
  int overflow_closed;
  bit job_llr_seen;
  int overflow_opened;
  int min_overflow_closed;
  int min_overflow_opened;
  int frame_count[CARRIERS];
  int frame_k[CARRIERS];
  int frame_bad[CARRIERS];

  // the loaded frame that the first job after dropped jobs closes, open or held, and a frame opened in
  // that job carry DISC and OVERFLOW, and no other record carries OVERFLOW. The loaded frame's record is
  // the closing step's record of the newest frame, sent before the job's first LLR entry.
  function automatic void check_overflow_record(input nzc_out_rec_lo_t r, input int sent_in,
                                                input int opened_in, input bit newest_at_start);
    bit closed_early;
    bit opened;
    string how;
    closed_early = sent_in == overflow_job && newest_at_start
        && (r.flags[NZC_FLAG_TRUNCATED] || r.flags[NZC_FLAG_UNCHECKED]);
    opened = opened_in == overflow_job;
    if (closed_early) how = "closed early by";
    else how = "opened in";
    if (closed_early) overflow_closed++;
    if (opened) overflow_opened++;
    if ((closed_early || opened) && !(r.flags[NZC_FLAG_OVERFLOW] && r.flags[NZC_FLAG_DISC])) begin
      note($sformatf("frame %0d %s job %0d without DISC and OVERFLOW (flags %04x)", r.frame_seq, how,
                     overflow_job, r.flags));
    end
    if (!closed_early && !opened && r.flags[NZC_FLAG_OVERFLOW]) begin
      note($sformatf("frame %0d opened in job %0d and sent in job %0d carries OVERFLOW", r.frame_seq,
                     opened_in, sent_in));
    end
  endfunction

  // the stimulus has no interpolator, timing loop or channel, so the only stamp bound left is the
  // rounding toward minus infinity. The jobs here share no time base, so a word that ends a job, which a
  // late check stamps from the next job, is left out.
  function automatic void check_stamp(input int c, input int f, input longint unsigned timestamp);
    longint first;
    longint last;
    int job;
    real base;
    real instant;
    real stamp;
    first = fs_uw_start(c % STIM_CARRIERS, f);
    if (first < 0) return;
    last = first + longint'(uw_len) - 1;
    job = -1;
    foreach (job_symbol[j]) begin
      if (job_of_carrier[j] == c && last >= job_symbol[j] && last < job_symbol[j] + 256) job = j;
    end
    if (job < 0 || last == job_symbol[job] + 255) return;
    base = real'(job_base_ts(job))
        + (real'(job_sample_number(job)) + real'(STAMP_OFFSET)) * 2.0 ** (HB_COUNT + 2);
    instant = base + real'(2 * (first - job_symbol[job]) + 1) * real'(STAMP_STEP) / 2.0 ** (28 - HB_COUNT);
    stamp = real'(timestamp);
    stamps_checked++;
    if (stamp > instant || stamp < instant - 1.0) begin
      note($sformatf("frame %0d stamped %0d, its word started at %.2f", f, timestamp, instant));
    end
  endfunction

  function automatic void check_job();
    int count;
    count = fm_out_count();
    if (count != got_queue.size()) begin
      note($sformatf("job %0d entries, model %0d", got_queue.size(), count));
    end
    entries_checked += count;
    // the status of a close job without a record is not held back by the record's wait
    if (close_snr_check != 0 && expect_seq == close_job && got_queue.size() != 1) begin
      note($sformatf(
           "close job sent %0d entries, the run needs one without a record", got_queue.size()));
    end
    for (int i = 0; i < count && i < got_queue.size(); i++) begin
      int kind;
      int unsigned d[4];
      logic [111:0] want;
      fm_out_get(i, kind, d[0], d[1], d[2], d[3]);
      want = {d[3][15:0], d[2], d[1], d[0]};
      if (int'(got_queue[i].kind) != kind || got_queue[i].data != want
          || int'(got_queue[i].carrier) != expect_carrier || int'(got_queue[i].seq) != expect_seq) begin
        note($sformatf(
             "entry %0d kind %0d data %028x carrier %0d seq %0d, model kind %0d data %028x",
             i,
             got_queue[i].kind,
             got_queue[i].data,
             got_queue[i].carrier,
             got_queue[i].seq,
             kind,
             want
             ));
      end
    end
    got_queue.delete();
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      sat_seen <= sat_seen + int'(frame_regs_sat);
      if (frame_regs_status_valid) begin
        int c;
        int next_c;
        c = int'(frame_regs_status.carrier);
        next_c = (c + 1) % carriers;
        // statuses whose carrier lock would differ under the LOCK_SNR of the next job's carrier
        if (($signed(
                frame_regs_status.snr
            ) >= $signed(
                lock_snr[c%2]
            )) != ($signed(
                frame_regs_status.snr
            ) >= $signed(
                lock_snr[next_c%2]
            ))) begin
          lock_diff++;
        end
        // a close job's SNR must differ from the previous job's for the check to mean anything
        if (status_count == close_job && status_count != 0) begin
          close_snr_seen  = int'(frame_regs_status.snr != prev_status_snr);
          close_lock_seen = int'(prev_status_frame_lock);
        end
        // status SNR against the Es/N0 of the stimulus
        if (snr_tol > 0.0 && status_count >= snr_from) begin
          real offset;
          offset = real'($signed(frame_regs_status.snr)) / 256.0
              - (esn0 + esn0_step * real'(c % STIM_CARRIERS));
          if (offset < 0.0) offset = -offset;
          if (offset > snr_worst) snr_worst = offset;
          if (offset > snr_tol) snr_outside++;
          snr_checked++;
        end
        prev_status_frame_lock = frame_regs_status.lock.frame_lock;
        prev_status_snr = frame_regs_status.snr;
        status_count++;
        if (frame_regs_status.evt.timing_unlock) unlock_events++;
        if (frame_regs_status.evt.eq_reset) eq_events++;
        status_expected = status_queue.size() != 0 ? status_queue.pop_front() : '0;
        if ({frame_regs_status.carrier, frame_regs_status.lock, frame_regs_status.evt, frame_regs_status.snr}
            != status_expected[28:0]) begin
          note($sformatf(
               "status %08x, model %08x",
               {
                 frame_regs_status.carrier,
                 frame_regs_status.lock,
                 frame_regs_status.evt,
                 frame_regs_status.snr
               },
               status_expected[28:0]
               ));
        end
      end
      if (frame_dma_valid) begin
        got_queue.push_back(frame_dma_out);
        if (frame_dma_out.kind == NZC_OUT_LLR) begin
          nzc_out_llr_t e;
          int c;
          e = nzc_out_llr_t'(frame_dma_out.data);
          c = int'(frame_dma_out.carrier);
          if (e.frame_start) begin
            frame_errs[c].push_back(0);
            frame_index[c].push_back(frame_count[c]);
            frame_open_job[c].push_back(int'(frame_dma_out.seq));
            frame_k[c] = 0;
            frame_count[c]++;
            frames_seen++;
          end
          for (int b = 0; b < int'(e.count); b++) begin
            int want;
            logic signed [5:0] v;
            v = e.llr[b];
            if (v == 0 || v > 31 || v < -31) fail("LLR outside 1 to 31 in magnitude");
            want = fs_payload_bit(c % STIM_CARRIERS, frame_count[c] - 1, frame_k[c], b);
            if (truth != 0 && want >= 0 && int'(v < 0) != want && frame_errs[c].size() != 0) begin
              frame_errs[c][frame_errs[c].size()-1]++;
            end
            if (truth_first != 0 && frame_k[c] == 0 && want >= 0 && int'(v < 0) != want) begin
              note($sformatf("bit %0d of the first payload symbol of frame %0d is wrong", b,
                             frame_count[c] - 1));
            end
          end
          frame_k[c]++;
          job_llr_seen = 1'b1;
        end
        if (frame_dma_out.kind == NZC_OUT_REC_LO) begin
          nzc_out_rec_lo_t r;
          int c;
          int errs;
          r = nzc_out_rec_lo_t'(frame_dma_out.data);
          c = int'(frame_dma_out.carrier);
          errs = frame_errs[c].size() != 0 ? frame_errs[c].pop_front() : 0;
          if (frame_index[c].size() != 0) begin
            int f;
            f = frame_index[c].pop_front();
            if (stamp_check != 0) check_stamp(c, f, r.timestamp);
          end
          if (overflow_job >= 0) begin
            int opened_in;
            opened_in = frame_open_job[c].size() != 0 ? frame_open_job[c].pop_front() : -1;
            check_overflow_record(r, int'(frame_dma_out.seq), opened_in,
                                  frame_open_job[c].size() == 0 && !job_llr_seen);
          end
          if (r.flags[NZC_FLAG_SLIP]) slip_flags++;
          if (expect_flag >= 0 && r.flags[expect_flag]) flag_hits++;
          if (r.flags != '0) flagged_frames++;
          records_seen++;
          if (truth != 0 && errs != 0) begin
            truth_errors += errs;
            if (r.flags == '0 || truth_flagged != 0)
              note($sformatf("frame %0d (flags %04x) carries %0d wrong bits", r.frame_seq, r.flags, errs));
          end
        end
        // NOISE_VAR is sigma^2 / 1024 of the stimulus, whose amplitude is 8000
        if (frame_dma_out.kind == NZC_OUT_REC_HI && snr_tol > 0.0 && int'(frame_dma_out.seq) >= snr_from) begin
          nzc_out_rec_hi_t r;
          real sigma2;
          real offset;
          r = nzc_out_rec_hi_t'(frame_dma_out.data);
          sigma2 = 8000.0 * 8000.0 * 0.5
              * 10.0 ** (-(esn0 + esn0_step * real'(int'(frame_dma_out.carrier) % STIM_CARRIERS)) / 10.0);
          offset = 10.0 * $log10((real'(r.noise_var) + 0.5) * 1024.0 / sigma2);
          if (offset < 0.0) offset = -offset;
          if (offset > noise_worst) noise_worst = offset;
          if (offset > snr_tol) noise_outside++;
          noise_checked++;
        end
        if (frame_dma_out.kind == NZC_OUT_JOB_END) begin
          job_end_count++;
          job_llr_seen = 1'b0;
          check_job();
          job_checked = 1'b1;
        end
      end
    end
  end

  task automatic drive_idle();
    carrier_frame_valid  <= 1'b0;
    carrier_frame_sample <= '0;
    @(posedge clk);
  endtask

  function automatic void apply_corrections(input int c, input int p, input bit job_edge);
    for (int i = 0; i < pend_pos.size(); i++) begin
      if (pend_car[i] == c && (job_edge || pend_pos[i] <= p)) begin
        fs_correct(c % STIM_CARRIERS, pend_rot[i]);
        pend_pos.delete(i);
        pend_rot.delete(i);
        pend_car.delete(i);
        i--;
      end
    end
  endfunction

  // stage events by the carrier's sample index since reset (symbol s is sample 2 s + 1)
  longint sample_index[CARRIERS];
  longint div_at[2];
  longint drop_at;
  longint slip_at;
  longint acq_from;
  longint acq_len;
  int expect_eq_events;
  int eq_events;

  function automatic nzc_stage_evt_t sample_events(input longint g);
    nzc_stage_evt_t evt;
    evt = '0;
    evt.eq_div = g == div_at[0] || g == div_at[1];
    evt.eq_acq = g >= acq_from && g < acq_from + acq_len;
    evt.carrier_drop = g == drop_at;
    evt.carrier_slip = g == slip_at;
    return evt;
  endfunction

  // job descriptors, the stimulus symbol at each job's position 0 and the FRAME stamp settings
  localparam logic [31:0] STAMP_STEP = 32'h5555_5555;
  localparam int STAMP_OFFSET = -20;
  localparam int HB_COUNT = 2;
  longint job_symbol[int];
  int job_of_carrier[int];

  function automatic longint unsigned job_base_ts(input int job);
    return 64'h1_0000_0000 + 64'(job) * 64'd4608;
  endfunction

  function automatic int unsigned job_sample_number(input int job);
    return 32'(job * 560);
  endfunction

  // one job of carrier c
  task automatic run_job(input int job, input int c, input bit fresh, input bit close,
                         input bit disc, input bit overflow, input bit lost, input bit dbe);
    nzc_token_t token;
    longint unsigned cfg_words[6];
    longint unsigned state_words[STATE_WORDS];
    int cfg_dbe;
    int state_dbe;
    int idle;

    // the scheduler never grants a carrier whose save is outstanding
    if (saved_pulses[c] != saved_expected[c]) begin
      drive_idle();
      while (saved_pulses[c] != saved_expected[c]) @(posedge clk);
    end
    saved_expected[c]++;
    if (dbe) st_dbe[c] = STATE_WORDS'(dbe_words);

    token = '0;
    token.job.carrier = NZC_CARRIER_W'(c);
    token.job.seq = 8'(job);
    token.job.flags.close = close;
    token.job.flags.epoch = fresh;
    token.job.flags.disc = disc;
    token.job.flags.overflow = overflow;
    token.job.base_ts = job_base_ts(job);
    token.job.sample_number = job_sample_number(job);
    token.job.hb_count = 4'(HB_COUNT);
    token.modulation = nzc_mod_e'(modulation);
    token.fresh = fresh;
    token.ctx_lost = lost;
    token.timing_lock = !(job >= unlock_first && job < unlock_first + unlock_jobs);

    carrier_frame_valid  <= 1'b1;
    carrier_frame_sample <= '{tok: 1'b1, last: close, sym: 1'b0, evt: '0, data: '0};
    carrier_frame_token  <= token;
    @(posedge clk);
    carrier_frame_valid  <= 1'b0;
    carrier_frame_sample <= '0;
    carrier_frame_token  <= 'x;

    // the previous job is compared before the model moves on, inside the 63 idle cycles
    idle = 0;
    while (!job_checked) begin
      drive_idle();
      idle++;
    end
    job_checked = 1'b0;
    for (int i = 0; i < 6; i++) cfg_words[i] = cfg_mem[c][i];
    for (int i = 0; i < STATE_WORDS; i++) state_words[i] = st_mem[c][i];
    cfg_dbe   = 0;
    state_dbe = int'(st_dbe[c]);
    fm_job_start(c, job, modulation, int'(fresh), int'(close), int'(disc), int'(lost),
                 int'(token.timing_lock), 0, 0, int'(overflow), token.job.base_ts, token.job.sample_number,
                 int'(token.job.hb_count), cfg_words, state_words, cfg_dbe, state_dbe);
    fb_seen = 0;
    fb_carrier = c;
    expect_carrier = c;
    expect_seq = job;
    if (close) begin
      fm_job_end();
      status_queue.push_back(fm_status());
      sat_expected += fm_sat();
      for (int i = 0; i < STATE_WORDS; i++) save_expect[c][i] = fm_state_word(i);
      for (int i = idle; i < 63; i++) drive_idle();
      return;
    end

    if (idle > 62) fail("previous job still open at the end of the idle cycles");
    for (int i = idle; i < 63; i++) drive_idle();
    apply_corrections(c, 0, 1'b1);
    job_symbol[job] = fs_symbols(c % STIM_CARRIERS);
    job_of_carrier[job] = c;
    for (int p = 0; p < 512; p++) begin
      logic [31:0] stim;
      nzc_stage_evt_t evt;
      apply_corrections(c, p, 1'b0);
      stim = fs_sample(c % STIM_CARRIERS, p & 1);
      evt = sample_events(sample_index[c]);
      sample_index[c]++;
      fm_sample(p, int'($signed(stim[31:16])), int'($signed(stim[15:0])), int'(evt));
      if (p[0]) begin
        sym_job[c].push_back(job);
        sym_pos[c].push_back(p);
        sym_re[c].push_back(int'($signed(stim[31:16])));
        sym_im[c].push_back(int'($signed(stim[15:0])));
        if (sym_job[c].size() > 256) begin
          void'(sym_job[c].pop_front());
          void'(sym_pos[c].pop_front());
          void'(sym_re[c].pop_front());
          void'(sym_im[c].pop_front());
        end
      end
      carrier_frame_valid  <= 1'b1;
      carrier_frame_sample <= '{tok: 1'b0, last: p == 511, sym: p[0], evt: evt, data: stim};
      @(posedge clk);
    end
    fm_job_end();
    status_queue.push_back(fm_status());
    sat_expected += fm_sat();
    for (int i = 0; i < STATE_WORDS; i++) save_expect[c][i] = fm_state_word(i);
    // one assignment per time step: the next token or idle cycle replaces the last sample
    for (int i = 0; i < gap; i++) drive_idle();
  endtask

  initial begin
    int seed;
    longint unsigned cfg3;
    longint unsigned cfg4;
    longint unsigned cfg5;
    if (!$value$plusargs("run=%s", run_name)) run_name = "frame";
    if (!$value$plusargs("mod=%d", modulation)) modulation = 1;
    if (!$value$plusargs("esn0=%f", esn0)) esn0 = 20.0;
    if (!$value$plusargs("jobs=%d", jobs)) jobs = 24;
    if (!$value$plusargs("carriers=%d", carriers)) carriers = 1;
    if (!$value$plusargs("n=%d", uw_len)) uw_len = 64;
    if (!$value$plusargs("p=%d", payload_len)) payload_len = 1024;
    if (!$value$plusargs("lp=%d", pilot_len)) pilot_len = 0;
    if (!$value$plusargs("sp=%d", pilot_spacing)) pilot_spacing = 256;
    if (!$value$plusargs("after_last=%d", after_last)) after_last = 0;
    if (!$value$plusargs("lead=%d", lead)) lead = 300;
    if (!$value$plusargs("phase=%f", phase0)) phase0 = 0.0;
    if (!$value$plusargs("slips=%d", slip_count)) slip_count = 0;
    if (!$value$plusargs("slip_deg=%f", slip_deg)) slip_deg = 90.0;
    if (!$value$plusargs("slip_first=%d", slip_first)) slip_first = 2000;
    if (!$value$plusargs("slip_period=%d", slip_period)) slip_period = 1400;
    if (!$value$plusargs("break=%d", break_frame)) break_frame = -1;
    if (!$value$plusargs("shift_late=%d", shift_late)) shift_late = -1;
    if (!$value$plusargs("shift_early=%d", shift_early)) shift_early = -1;
    if (!$value$plusargs("breaks=%d", break_count)) break_count = 1;
    if (!$value$plusargs("break_random=%d", break_random)) break_random = 0;
    if (!$value$plusargs("truth_flagged=%d", truth_flagged)) truth_flagged = 0;
    if (!$value$plusargs("truth_first=%d", truth_first)) truth_first = 0;
    if (!$value$plusargs("stamp_check=%d", stamp_check)) stamp_check = 0;
    stamps_checked = 0;
    if (!$value$plusargs("max_miss=%d", max_miss)) max_miss = 3;
    if (!$value$plusargs("close_job=%d", close_job)) close_job = -1;
    if (!$value$plusargs("fresh_job=%d", fresh_job)) fresh_job = -1;
    if (!$value$plusargs("lost_job=%d", lost_job)) lost_job = -1;
    if (!$value$plusargs("disc_job=%d", disc_job)) disc_job = -1;
    if (!$value$plusargs("overflow_job=%d", overflow_job)) overflow_job = -1;
    if (!$value$plusargs("min_overflow_closed=%d", min_overflow_closed)) min_overflow_closed = 0;
    if (!$value$plusargs("min_overflow_opened=%d", min_overflow_opened)) min_overflow_opened = 0;
    overflow_closed = 0;
    job_llr_seen = 1'b0;
    overflow_opened = 0;
    if (!$value$plusargs("dbe_job=%d", dbe_job)) dbe_job = -1;
    if (!$value$plusargs("dbe_words=%h", dbe_words)) dbe_words = 'h20;
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 100;
    if (!$value$plusargs("truth=%d", truth)) truth = 1;
    if (!$value$plusargs("min_frames=%d", min_frames)) min_frames = 1;
    if (!$value$plusargs("expect_slips=%d", expect_slip_flags)) expect_slip_flags = -1;
    if (!$value$plusargs("expect_flag=%d", expect_flag)) expect_flag = -1;
    if (!$value$plusargs("gap=%d", gap)) gap = 0;
    if (!$value$plusargs("unlock_first=%d", unlock_first)) unlock_first = -1;
    if (!$value$plusargs("unlock_jobs=%d", unlock_jobs)) unlock_jobs = 0;
    if (!$value$plusargs("unlock_events=%d", unlock_expected)) unlock_expected = -1;
    if (!$value$plusargs("expect_flag_count=%d", expect_flag_count)) expect_flag_count = -1;
    if (!$value$plusargs("expect_flag_every=%d", expect_flag_every)) expect_flag_every = 0;
    if (!$value$plusargs("pilot_phase_tol=%f", pilot_phase_tol)) pilot_phase_tol = 0.0;
    if (!$value$plusargs("div_at=%d", div_at[0])) div_at[0] = -1;
    if (!$value$plusargs("div_at2=%d", div_at[1])) div_at[1] = -1;
    if (!$value$plusargs("drop_at=%d", drop_at)) drop_at = -1;
    if (!$value$plusargs("slip_at=%d", slip_at)) slip_at = -1;
    if (!$value$plusargs("acq_from=%d", acq_from)) acq_from = -1;
    if (!$value$plusargs("acq_len=%d", acq_len)) acq_len = 0;
    if (!$value$plusargs("expect_eq_events=%d", expect_eq_events)) expect_eq_events = -1;
    eq_events = 0;
    if (!$value$plusargs("min_pilot_pulses=%d", min_pilot_pulses)) min_pilot_pulses = 0;
    if (!$value$plusargs("pilot_sum_tol=%d", pilot_sum_tol)) pilot_sum_tol = 0;
    if (!$value$plusargs("min_straddles=%d", min_straddles)) min_straddles = 0;
    // the residual a pilot must measure is the starting channel phase, within +-22.5 degrees
    pilot_phase_deg = phase0;
    pilot_pulses = 0;
    straddles = 0;
    unlock_events = 0;
    if (!$value$plusargs("starve=%d", starve)) starve = 0;
    starve_left = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("esn0_step=%f", esn0_step)) esn0_step = 0.0;
    if (!$value$plusargs("lock_snr0=%h", lock_snr[0])) lock_snr[0] = 16'h0a00;
    if (!$value$plusargs("lock_snr1=%h", lock_snr[1])) lock_snr[1] = lock_snr[0];
    if (!$value$plusargs("expect_lock_diff=%d", expect_lock_diff)) expect_lock_diff = -1;
    if (!$value$plusargs("close_snr_check=%d", close_snr_check)) close_snr_check = 0;
    lock_diff = 0;
    close_snr_seen = 0;
    if (!$value$plusargs("close_lock_check=%d", close_lock_check)) close_lock_check = 0;
    close_lock_seen = 0;
    prev_status_frame_lock = 1'b0;
    prev_status_snr = '0;
    if (!$value$plusargs("snr_tol=%f", snr_tol)) snr_tol = 0.0;
    if (!$value$plusargs("snr_from=%d", snr_from)) snr_from = 0;
    snr_checked = 0;
    snr_outside = 0;
    snr_worst = 0.0;
    noise_checked = 0;
    noise_outside = 0;
    noise_worst = 0.0;

    cycle = 0;
    errors = 0;
    sat_seen = 0;
    sat_expected = 0;
    job_checked = 1'b1;
    base_cycle = 0;
    first_pending = 1'b0;
    fb_seen = 0;
    carrier_frame_valid = 1'b0;
    carrier_frame_sample = '0;
    carrier_frame_token = '0;

    cfg3 = 64'(uw_len) | (64'(payload_len) << 8) | (64'(pilot_len) << 25) | (64'(pilot_spacing) << 32)
        | (64'(after_last) << 45);
    cfg4 = 64'(uw_len * 13 / 16) | (64'(uw_len * 5 / 8) << 8) | (64'(pilot_len * 5 / 8) << 16)
        | (64'(max_miss) << 24) | (64'd2 << 28) | (64'd0 << 32);
    cfg5 = 64'(STAMP_STEP) | (64'(16'(STAMP_OFFSET)) << 32);
    for (int c = 0; c < CARRIERS; c++) begin
      cfg_mem[c][0] = UW_LO;
      cfg_mem[c][1] = UW_HI;
      cfg_mem[c][2] = PILOT_WORD;
      cfg_mem[c][3] = cfg3;
      cfg_mem[c][4] = cfg4 | (64'(lock_snr[c%2]) << 48);
      cfg_mem[c][5] = cfg5;
      for (int w = 0; w < STATE_WORDS; w++) begin
        st_mem[c][w] = '0;
        save_expect[c][w] = '0;
      end
      st_dbe[c] = '0;
      saved_pulses[c] = 0;
      sample_index[c] = 0;
      saved_expected[c] = 0;
      frame_count[c] = 0;
      frame_k[c] = 0;
    end
    for (int c = 0; c < STIM_CARRIERS; c++) begin
      fs_config(c, seed, modulation, uw_len, payload_len, pilot_len, pilot_spacing, after_last,
                UW_LO, UW_HI, PILOT_WORD, 8000.0, esn0 + esn0_step * real'(c), lead + 97 * c);
      if (phase0 != 0.0) fs_phase_step(c, 0, phase0);
      for (int k = 0; k < slip_count; k++) begin
        fs_phase_step(c, longint'(slip_first + k * slip_period), slip_deg * real'(k + 1));
      end
      if (break_frame >= 0) begin
        for (int k = 0; k < break_count; k++) fs_break_uw(c, break_frame + k);
      end
      if (break_random != 0) fs_break_random(c);
      if (shift_late >= 0) fs_shift(c, longint'(shift_late), 1);
      if (shift_early >= 0) fs_shift(c, longint'(shift_early), -1);
    end

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    for (int j = 0; j < jobs; j++) begin
      int c;
      c = j % carriers;
      // the first job after dropped jobs also starts a segment
      run_job(j, c, j < carriers || j == fresh_job, j == close_job,
              j == disc_job || j == overflow_job, j == overflow_job, j == lost_job, j == dbe_job);
    end
    drive_idle();
    while (!job_checked) @(posedge clk);
    repeat (300) @(posedge clk);

    for (int c = 0; c < carriers; c++) begin
      if (saved_pulses[c] != saved_expected[c]) begin
        fail($sformatf(
             "carrier %0d: %0d saved pulses, expected %0d", c, saved_pulses[c], saved_expected[c]));
      end
    end
    if (job_end_count != jobs)
      fail($sformatf("%0d JOB_END entries for %0d jobs", job_end_count, jobs));
    if (status_count != jobs) fail($sformatf("%0d status words for %0d jobs", status_count, jobs));
    if (sat_seen != sat_expected)
      fail($sformatf("saturations %0d, model %0d", sat_seen, sat_expected));
    if (save_words_seen == 0) fail("no state written");
    if (errors != 0) fail($sformatf("%0d mismatches", errors));
    if (frames_seen < min_frames)
      fail($sformatf("%0d frames, expected at least %0d", frames_seen, min_frames));
    if (expect_slip_flags >= 0 && slip_flags != expect_slip_flags) begin
      fail($sformatf("%0d frames flagged SLIP, expected %0d", slip_flags, expect_slip_flags));
    end
    if (unlock_expected >= 0 && unlock_events != unlock_expected) begin
      fail($sformatf("%0d timing unlock events, expected %0d", unlock_events, unlock_expected));
    end
    if (expect_flag >= 0 && expect_flag_count >= 0 && flag_hits != expect_flag_count) begin
      fail($sformatf(
           "%0d records carry flag %0d, expected %0d", flag_hits, expect_flag, expect_flag_count));
    end
    if (expect_flag >= 0 && flag_hits == 0 && expect_flag_count != 0)
      fail($sformatf("no record carries flag %0d", expect_flag));
    if (expect_eq_events >= 0 && eq_events != expect_eq_events) begin
      fail($sformatf("%0d statuses report eq_reset, expected %0d", eq_events, expect_eq_events));
    end
    if (straddles < min_straddles) begin
      fail($sformatf("%0d pilot blocks straddle a job boundary, expected at least %0d", straddles,
                     min_straddles));
    end
    if (pilot_pulses < min_pilot_pulses) begin
      fail($sformatf("%0d pilot feedback pulses, expected at least %0d", pilot_pulses, min_pilot_pulses));
    end
    if (expect_flag_every != 0 && flag_hits != records_seen) begin
      fail($sformatf("%0d of %0d records carry flag %0d", flag_hits, records_seen, expect_flag));
    end
    if (expect_lock_diff >= 0 && lock_diff < expect_lock_diff) begin
      fail($sformatf(
           "%0d status words depend on the job's own LOCK_SNR, expected at least %0d",
           lock_diff,
           expect_lock_diff
           ));
    end
    if (overflow_job >= 0) begin
      $display("records closed early by the overflow job %0d, opened in it %0d", overflow_closed,
               overflow_opened);
      if (overflow_closed + overflow_opened == 0 || overflow_closed < min_overflow_closed
          || overflow_opened < min_overflow_opened) begin
        fail("too few records closed by or opened in the overflow job");
      end
    end
    if (snr_tol > 0.0) begin
      $display("status SNR within %.2f dB of the Es/N0 over %0d jobs", snr_worst, snr_checked);
      $display("record NOISE_VAR within %.2f dB of the stimulus noise over %0d records", noise_worst,
               noise_checked);
      if (snr_checked == 0 || noise_checked == 0) fail("no status SNR or NOISE_VAR checked");
      if (snr_outside != 0) begin
        fail($sformatf("%0d of %0d status SNRs more than %.1f dB from the Es/N0, worst %.2f dB",
                       snr_outside, snr_checked, snr_tol, snr_worst));
      end
      if (noise_outside != 0) begin
        fail($sformatf("%0d of %0d records with NOISE_VAR more than %.1f dB from the noise, worst %.2f dB",
                       noise_outside, noise_checked, snr_tol, noise_worst));
      end
    end
    if (stamp_check != 0) $display("%0d frame stamps checked", stamps_checked);
    if (stamp_check != 0 && stamps_checked == 0) fail("no frame stamp checked");
    if (close_snr_check != 0 && close_snr_seen == 0)
      fail("the close job's SNR equals the previous job's, so the run checks nothing");
    if (close_lock_check != 0 && close_lock_seen == 0)
      fail("the job before the close job has no frame lock, so the run checks nothing");
    $display(
        "%0d jobs, %0d entries and %0d state words checked, %0d frames, %0d flagged, %0d slip flags, %0d wrong bits in flagged frames",
        jobs, entries_checked, save_words_seen, frames_seen, flagged_frames, slip_flags,
        truth_errors);
    finished = 1'b1;
    $display("NZC_RESULT PASS %s", run_name);
    $finish;
  end

endmodule

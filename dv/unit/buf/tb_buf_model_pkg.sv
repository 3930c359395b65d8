package tb_buf_model_pkg;
  import nzc_pkg::*;

  localparam int unsigned SAMPLES = 4096;
  localparam int unsigned HISTORY = 48;
  localparam int unsigned MAX_SEGMENTS = 4;

  typedef struct {
    int unsigned start;
    int unsigned length;
    longint unsigned base_ts;
    int unsigned hb;
    int unsigned threshold;
    bit epoch;
    bit overflow;
    bit closed;
    bit close;
  } segment_s;

  typedef struct {
    bit valid;
    nzc_tsmp_t sample;
    bit los;
    longint unsigned ts;
    nzc_buf_cfg_t cfg;
    bit epoch_pulse;
    bit grant;
    bit done_valid;
    int unsigned done_resume;
  } lane_in_s;

  typedef enum {
    STATE_IDLE,
    STATE_HAVE,
    STATE_WAIT,
    STATE_CLOSE
  } chain_e;

  function automatic int unsigned threshold_of(input logic [NZC_STEP_W-1:0] step);
    longint unsigned product;
    product = longint'(step) * 520;
    return int'((product + (64'd1 << 30) - 1) >> 30) + 51;
  endfunction

  // one carrier of the buffer, written from the specification
  class buf_lane_model;
    segment_s segs[$];
    int unsigned widx;
    int unsigned occ;
    int unsigned high_water;
    int unsigned dropped;
    bit overflow_pulse;
    bit enable_prev;
    bit pend_epoch;
    bit pend_overflow;
    bit drop_run;
    bit ctx_pending;
    int unsigned ctx_next;
    int unsigned seq;
    chain_e chain;
    bit done_valid_s1;
    int unsigned done_resume_s1;
    int unsigned base;
    bit first;
    int settle;
    bit ready;
    int unsigned age;
    nzc_buf_cfg_t cfg_hist[2];
    logic [31:0] value[SAMPLES];
    bit ovr_flag[SAMPLES];
    bit los_flag[SAMPLES];
    bit written[SAMPLES];
    int unsigned writes;
    int unsigned jobs;
    int unsigned close_jobs;

    function new();
      widx = 0;
      occ = 0;
      high_water = 0;
      dropped = 0;
      overflow_pulse = 0;
      enable_prev = 0;
      pend_epoch = 0;
      pend_overflow = 0;
      drop_run = 0;
      ctx_pending = 0;
      ctx_next = 0;
      seq = 0;
      chain = STATE_IDLE;
      done_valid_s1 = 0;
      done_resume_s1 = 0;
      base = 0;
      first = 0;
      settle = 0;
      ready = 0;
      age = 0;
      writes = 0;
      jobs = 0;
      close_jobs = 0;
      cfg_hist[0] = '0;
      cfg_hist[1] = '0;
      for (int i = 0; i < SAMPLES; i++) begin
        ovr_flag[i] = 0;
        los_flag[i] = 0;
        written[i]  = 0;
      end
    endfunction

    function automatic int unsigned head_threshold();
      return segs.size() > 0 ? segs[0].threshold : 0;
    endfunction

    function automatic int unsigned window_start();
      return (segs[0].start + base) % SAMPLES;
    endfunction

    // samples of a block written since its offset 0 was last written
    function automatic int unsigned block_limit(input int unsigned block);
      if (block == widx / 256) return widx % 256;
      return 256;
    endfunction

    function automatic bit window_flag(input bit is_los);
      int unsigned ws;
      int unsigned we;
      int unsigned block;
      bit flag;
      ws = window_start();
      we = (ws + segs[0].threshold - 1) % SAMPLES;
      flag = 0;
      block = ws / 256;
      while (block != we / 256) begin
        for (int unsigned o = 0; o < block_limit(block); o++) begin
          flag |= is_los ? los_flag[block*256+o] : ovr_flag[block*256+o];
        end
        block = (block + 1) % 16;
      end
      for (int unsigned o = 0; o <= we % 256; o++) begin
        flag |= is_los ? los_flag[block*256+o] : ovr_flag[block*256+o];
      end
      return flag;
    endfunction

    // a context report names the lost job n; job n + 1 carries the flag. the report replaces one held
    // and is applied before a grant of its own cycle. it is ignored when job n + 1 was granted already.
    function automatic void ctx_report(input int unsigned lost);
      int unsigned next;
      next = (lost + 1) % 256;
      if ((next + 256 - seq) % 256 < 128) begin
        ctx_pending = 1;
        ctx_next = next;
      end
    endfunction

    function automatic bit ctx_flag();
      return ctx_pending && seq == ctx_next;
    endfunction

    function automatic nzc_job_t descriptor();
      nzc_job_t job;
      job = '0;
      job.seq = NZC_JOB_SEQ_W'(seq);
      job.flags.ctx_reset = ctx_flag();
      if (chain == STATE_CLOSE) begin
        job.flags.close = 1;
      end else begin
        job.flags.disc = first;
        job.flags.epoch = first && segs[0].epoch;
        job.flags.overflow = first && segs[0].overflow;
        job.flags.ovr = window_flag(0);
        job.flags.los = window_flag(1);
        job.resume = NZC_BUF_IDX_W'((segs[0].start + base + HISTORY) % SAMPLES);
        job.sample_number = base + HISTORY;
        job.base_ts = segs[0].base_ts;
        job.hb_count = NZC_HB_W'(segs[0].hb);
      end
      return job;
    endfunction

    function automatic int unsigned data_age();
      longint unsigned last;
      last = longint'(base) + segs[0].threshold - 1;
      return int'((segs[0].base_ts + ((last & 64'hffff_ffff) << (segs[0].hb + 2))) & 64'hffff_ffff);
    endfunction

    // one cycle; outputs of the cycle are read before the call
    function automatic void step(input lane_in_s in);
      bit taken;
      bit disc;
      bit last_open;
      bit need_new;
      bit reusable;
      bit write;
      bit drop;
      bit stop;
      bit judge;
      bit complete;
      bit form_ready;
      bit form_close;
      bit judge_pop;
      bit grant_data;
      bit grant_close;
      bit pop;
      bit done;
      bit create_from_empty;
      bit hand_epoch;
      bit hand_overflow;
      int unsigned delta;
      int unsigned freed;
      int unsigned size_before;
      int unsigned occ_before;
      segment_s fresh;
      nzc_buf_cfg_t cfg_old;

      cfg_old = cfg_hist[1];
      size_before = segs.size();
      occ_before = occ;

      taken = in.valid && in.cfg.enable;
      disc = in.sample.gap || in.sample.epoch || in.epoch_pulse;
      last_open = size_before > 0 && !segs[size_before-1].closed;
      need_new = !last_open || disc;
      reusable = size_before > 1 && !segs[size_before-1].close
          && segs[size_before-1].length < segs[size_before-1].threshold;
      write = taken && (!need_new || reusable || size_before < MAX_SEGMENTS)
          && (occ + 8 - (widx % 8) <= SAMPLES);
      drop = taken && !write;
      stop = enable_prev && !in.cfg.enable;

      judge = settle == 0 && !ready && chain == STATE_HAVE;
      complete = judge && segs[0].length >= segs[0].threshold;
      form_ready = judge && complete;
      form_close = judge && !complete && segs[0].closed && segs[0].close;
      judge_pop = judge && !complete && segs[0].closed && !segs[0].close;
      grant_data = in.grant && chain == STATE_HAVE;
      grant_close = in.grant && chain == STATE_CLOSE;
      pop = judge_pop || grant_close;
      done = done_valid_s1 && chain == STATE_WAIT;
      if (in.grant) begin
        assert (ready)
        else $error("model: grant without ready");
      end

      // resume index from the engine, registered at the input
      delta = 0;
      if (done) begin
        delta = (done_resume_s1 + SAMPLES - (segs[0].start + base + HISTORY) % SAMPLES) % SAMPLES;
        segs[0].length -= delta;
        base += delta;
      end

      // closing events act on the last record before removal
      if ((drop || in.epoch_pulse || (write && need_new) || stop) && size_before > 0) begin
        segs[size_before-1].closed = 1;
      end

      // head removal; a head that gave no data job hands its flags to the record after it, or to the
      // next segment
      freed = 0;
      hand_epoch = 0;
      hand_overflow = 0;
      if (pop) begin
        if (size_before == 1 || (write && need_new && reusable && size_before == 2)) begin
          freed = occ_before;
        end else begin
          freed = (segs[1].start + SAMPLES - window_start()) % SAMPLES;
        end
        if (first) begin
          hand_epoch = segs[0].epoch;
          hand_overflow = segs[0].overflow;
        end
        void'(segs.pop_front());
        if (segs.size() > 0) begin
          segs[0].epoch |= hand_epoch;
          segs[0].overflow |= hand_overflow;
          hand_epoch = 0;
          hand_overflow = 0;
        end
      end

      // stop marks
      create_from_empty = 0;
      if (stop) begin
        if (segs.size() == 0) begin
          fresh.start = widx;
          fresh.length = 0;
          fresh.base_ts = in.ts;
          fresh.hb = cfg_old.hb_count;
          fresh.threshold = threshold_of(cfg_old.step);
          fresh.epoch = 0;
          fresh.overflow = 0;
          fresh.closed = 1;
          fresh.close = 1;
          segs.push_back(fresh);
          create_from_empty = 1;
        end else if (segs.size() == 1 || segs[$].close || segs[$].length >= segs[$].threshold) begin
          segs[$].closed = 1;
          segs[$].close  = 1;
        end else begin
          hand_epoch = segs[$].epoch;
          hand_overflow = segs[$].overflow;
          void'(segs.pop_back());
          segs[$].close = 1;
        end
      end

      // sample write
      if (write) begin
        if (!need_new) begin
          segs[$].length++;
        end else begin
          fresh.start = widx;
          fresh.length = 1;
          fresh.base_ts = in.ts;
          fresh.hb = cfg_old.hb_count;
          fresh.threshold = threshold_of(cfg_old.step);
          fresh.epoch = pend_epoch || in.sample.epoch || in.epoch_pulse || hand_epoch;
          fresh.overflow = pend_overflow || hand_overflow;
          fresh.closed = 0;
          fresh.close = 0;
          if (reusable) begin
            fresh.epoch |= segs[$].epoch;
            fresh.overflow |= segs[$].overflow;
            segs[$] = fresh;
          end else begin
            if (segs.size() == 0) create_from_empty = 1;
            segs.push_back(fresh);
          end
        end
        value[widx] = in.sample.smp;
        ovr_flag[widx] = in.sample.ovr;
        los_flag[widx] = in.los;
        written[widx] = 1;
        widx = (widx + 1) % SAMPLES;
        writes++;
      end

      // job chain
      if (pop || create_from_empty) begin
        base   = 0;
        first  = 1;
        chain  = segs.size() > 0 ? STATE_HAVE : STATE_IDLE;
        settle = 3;
      end else if (done) begin
        chain  = STATE_HAVE;
        settle = 3;
      end else begin
        if (grant_data) begin
          chain = STATE_WAIT;
          first = 0;
        end else if (form_close) begin
          chain = STATE_CLOSE;
        end
        if (settle > 0) settle--;
      end

      if (in.grant) begin
        ready = 0;
        if (grant_close) close_jobs++;
        else jobs++;
      end else if (form_ready) begin
        ready = 1;
        age   = data_age();
      end else if (form_close) begin
        ready = 1;
        age   = int'(in.ts & 64'hffff_ffff);
      end

      // occupancy and statistics
      if (occ_before > high_water) high_water = occ_before;
      occ = occ_before + (write ? 1 : 0) - delta - freed;

      if (write && need_new) begin
        pend_epoch = 0;
        pend_overflow = 0;
      end else begin
        if (in.epoch_pulse || (drop && in.sample.epoch) || hand_epoch) pend_epoch = 1;
        if (drop || hand_overflow) pend_overflow = 1;
      end
      overflow_pulse = drop && !drop_run;
      if (drop && !drop_run && dropped != 32'hffff_ffff) dropped++;
      if (write) drop_run = 0;
      else if (drop) drop_run = 1;
      if (in.grant) begin
        if (ctx_flag()) ctx_pending = 0;
        seq = (seq + 1) % 256;
      end
      enable_prev = in.cfg.enable;
      done_valid_s1 = in.done_valid;
      done_resume_s1 = in.done_resume;
      cfg_hist[1] = cfg_hist[0];
      cfg_hist[0] = in.cfg;
    endfunction

  endclass

endpackage

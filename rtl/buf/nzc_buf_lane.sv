module nzc_buf_lane
  import nzc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // samples
    input logic                     tuner_lane_valid,
    input nzc_tsmp_t                tuner_lane_sample,
    input logic                     tuner_lane_los,
    input logic      [NZC_TS_W-1:0] ingest_lane_timestamp,

    // control
    input nzc_buf_cfg_t                     regs_lane_cfg,
    input logic                             regs_lane_epoch,
    input logic                             ctx_lane_reset,
    input logic         [NZC_JOB_SEQ_W-1:0] ctx_lane_reset_seq,
    input logic                             regs_lane_clear,

    // jobs
    output logic                         lane_sched_ready,
    output logic     [    NZC_AGE_W-1:0] lane_sched_age,
    input  logic                         sched_lane_grant,
    output nzc_job_t                     lane_engine_job,
    input  logic                         engine_lane_done_valid,
    input  logic     [NZC_BUF_IDX_W-1:0] engine_lane_done_resume,

    // sram read, already registered by the top
    input  logic                      engine_lane_rd_valid_s1,
    input  logic [NZC_BUF_ADDR_W-1:0] engine_lane_rd_addr_s1,
    output logic [NZC_BUF_DATA_W-1:0] lane_engine_rd_data_s2,

    // status
    output nzc_buf_stat_t lane_regs_stat,
    output logic          lane_regs_overflow
);

  localparam int unsigned SEGMENTS = 4;
  localparam int unsigned SEG_W = 2;
  localparam int unsigned COUNT_W = 3;
  localparam int unsigned OCC_W = NZC_BUF_IDX_W + 1;
  localparam int unsigned THRESHOLD_W = 12;
  localparam int unsigned BLOCKS = 16;
  localparam int unsigned BLOCK_W = 4;
  localparam int unsigned OFFSET_W = NZC_BUF_IDX_W - BLOCK_W;
  localparam int unsigned LANE_W = 3;
  localparam int unsigned SETTLE_CYCLES = 3;
  localparam int unsigned PRODUCT_W = NZC_STEP_W + 10;
  localparam logic [OCC_W-1:0] CAPACITY = OCC_W'(NZC_BUF_SAMPLES);
  localparam logic [NZC_BUF_IDX_W-1:0] HISTORY_IDX = NZC_BUF_IDX_W'(NZC_HISTORY);

  typedef struct packed {
    logic [NZC_BUF_IDX_W-1:0] start;
    logic [OCC_W-1:0] length;
    logic [NZC_TS_W-1:0] base_ts;
    logic [NZC_HB_W-1:0] hb_count;
    logic [THRESHOLD_W-1:0] threshold;
    logic epoch;
    logic overflow;
    logic closed;
    logic close;
  } seg_t;

  typedef enum logic [1:0] {
    CHAIN_IDLE,
    CHAIN_HAVE,
    CHAIN_WAIT,
    CHAIN_CLOSE
  } chain_e;

  typedef struct packed {
    logic flag;
    logic [OFFSET_W-1:0] first;
  } block_t;

  // configuration pipeline, the step is registered before the multiply because it arrives late
  logic [NZC_STEP_W-1:0] step_s1;
  logic [PRODUCT_W-1:0] product;
  logic [NZC_HB_W-1:0] hb_s1;
  logic [THRESHOLD_W-1:0] threshold_s2;
  logic [NZC_HB_W-1:0] hb_s2;

  assign product = (PRODUCT_W'(step_s1) << 9) + (PRODUCT_W'(step_s1) << 3);

  always_ff @(posedge clk) begin
    step_s1 <= regs_lane_cfg.step;
    hb_s1 <= regs_lane_cfg.hb_count;
    threshold_s2 <= THRESHOLD_W'(product[PRODUCT_W-1:NZC_STEP_FRAC])
        + THRESHOLD_W'(|product[NZC_STEP_FRAC-1:0])
        + THRESHOLD_W'(NZC_HISTORY + NZC_LOOKAHEAD);
    hb_s2 <= hb_s1;
  end

  // lane state
  seg_t [SEGMENTS-1:0] seg_q;
  logic [SEG_W-1:0] head_q;
  logic [COUNT_W-1:0] count_q;
  logic [NZC_BUF_IDX_W-1:0] widx_q;
  logic [OCC_W-1:0] occ_q;
  logic [OCC_W-1:0] high_water_q;
  logic enable_q;
  logic pend_epoch_q;
  logic pend_overflow_q;
  logic drop_run_q;
  logic [NZC_COUNT_W-1:0] dropped_q;
  logic overflow_q;
  logic ctx_pending_q;
  logic [NZC_JOB_SEQ_W-1:0] ctx_next_q;
  logic [NZC_JOB_SEQ_W-1:0] seq_q;

  chain_e chain_q;
  logic [NZC_SAMPLE_NUMBER_W-1:0] base_q;
  logic first_q;
  logic [1:0] settle_q;
  logic ready_q;
  logic [NZC_AGE_W-1:0] age_q;

  seg_t head_seg;
  logic [SEG_W-1:0] last_idx;
  logic [SEG_W-1:0] next_idx;

  assign head_seg = seg_q[head_q];
  assign last_idx = head_q + SEG_W'(count_q - COUNT_W'(1));
  assign next_idx = head_q + SEG_W'(count_q);

  // sample acceptance
  logic taken;
  logic disc_here;
  logic last_open;
  logic need_new;
  logic reusable;
  logic room_seg;
  logic room_word;
  logic write_en;
  logic drop_en;
  logic create_en;
  logic reuse_en;
  logic stop_en;

  assign taken = tuner_lane_valid && regs_lane_cfg.enable;
  assign disc_here = tuner_lane_sample.gap || tuner_lane_sample.epoch || regs_lane_epoch;
  assign last_open = count_q != '0 && !seg_q[last_idx].closed;
  assign need_new = !last_open || disc_here;
  assign reusable = count_q > COUNT_W'(1) && !seg_q[last_idx].close && seg_q[last_idx].length < OCC_W'(seg_q[last_idx].threshold);
  assign room_seg = !need_new || reusable || count_q < COUNT_W'(SEGMENTS);
  assign room_word = occ_q + OCC_W'(8) - OCC_W'(widx_q[LANE_W-1:0]) <= CAPACITY;
  assign write_en = taken && room_seg && room_word;
  assign drop_en = taken && !write_en;
  assign create_en = write_en && need_new && !reusable;
  assign reuse_en = write_en && need_new && reusable;
  assign stop_en = enable_q && !regs_lane_cfg.enable;

  // job chain judgement
  logic settled;
  logic complete;
  logic judge_en;
  logic form_ready;
  logic form_close;
  logic judge_pop;
  logic grant_data;
  logic grant_close;
  logic pop_en;
  logic done_en;
  logic [NZC_BUF_IDX_W-1:0] done_delta;
  logic [SEG_W-1:0] head_after_pop;
  logic [COUNT_W-1:0] count_after_pop;
  logic [SEG_W-1:0] stop_last_idx;
  logic [OCC_W-1:0] pop_freed;
  logic [NZC_BUF_IDX_W-1:0] ws_s1;
  logic [NZC_BUF_IDX_W-1:0] resume_s2;

  assign settled = settle_q == '0;
  assign complete = head_seg.length >= OCC_W'(head_seg.threshold);
  assign judge_en = settled && !ready_q && chain_q == CHAIN_HAVE;
  assign form_ready = judge_en && complete;
  assign form_close = judge_en && !complete && head_seg.closed && head_seg.close;
  assign judge_pop = judge_en && !complete && head_seg.closed && !head_seg.close;
  assign grant_data = sched_lane_grant && chain_q == CHAIN_HAVE;
  assign grant_close = sched_lane_grant && chain_q == CHAIN_CLOSE;
  assign pop_en = judge_pop || grant_close;
  assign done_en = engine_lane_done_valid && chain_q == CHAIN_WAIT;
  assign done_delta = engine_lane_done_resume - resume_s2;
  assign head_after_pop = head_q + SEG_W'(pop_en);
  assign count_after_pop = count_q - COUNT_W'(pop_en);
  assign stop_last_idx = head_after_pop + SEG_W'(count_after_pop - COUNT_W'(1));

  // flags of a record removed before it gave a data job go to the record after it, or to the next
  // segment when there is none. hand_new and hand_pend do not wait for the late sample enable,
  // because new_seg is stored only when a segment starts and the pending flags are set only when none
  // starts.
  logic hand_en;
  logic hand_next;
  logic hand_new;
  logic hand_pend;
  logic stop_remove;

  assign hand_en   = pop_en && first_q;
  assign hand_next = hand_en && count_q > COUNT_W'(1);
  assign hand_new  = hand_en && (count_q == COUNT_W'(1) || (count_q == COUNT_W'(2) && reusable));
  assign hand_pend = (hand_en && count_q == COUNT_W'(1)) || stop_remove;

  // samples from the window start up to the next record are freed with the head
  logic [NZC_BUF_IDX_W-1:0] pop_distance;

  assign pop_distance = seg_q[head_q+SEG_W'(1)].start - ws_s1;
  assign pop_freed = count_q == COUNT_W'(1) ? occ_q : OCC_W'(pop_distance);

  // new record
  seg_t new_seg;

  always_comb begin
    new_seg = '0;
    new_seg.start = widx_q;
    new_seg.length = OCC_W'(1);
    new_seg.base_ts = ingest_lane_timestamp;
    new_seg.hb_count = hb_s2;
    new_seg.threshold = threshold_s2;
    new_seg.epoch = pend_epoch_q || tuner_lane_sample.epoch || regs_lane_epoch;
    new_seg.overflow = pend_overflow_q;
    if (reuse_en) begin
      new_seg.epoch = new_seg.epoch || seg_q[last_idx].epoch;
      new_seg.overflow = new_seg.overflow || seg_q[last_idx].overflow;
    end
    if (hand_new) begin
      new_seg.epoch = new_seg.epoch || head_seg.epoch;
      new_seg.overflow = new_seg.overflow || head_seg.overflow;
    end
  end

  seg_t stop_seg;

  always_comb begin
    stop_seg = '0;
    stop_seg.start = widx_q;
    stop_seg.base_ts = ingest_lane_timestamp;
    stop_seg.hb_count = hb_s2;
    stop_seg.threshold = threshold_s2;
    stop_seg.closed = 1'b1;
    stop_seg.close = 1'b1;
  end

  // record array
  logic stop_create;

  assign stop_create = stop_en && count_after_pop == '0;
  assign stop_remove = stop_en && count_after_pop > COUNT_W'(1) && !seg_q[stop_last_idx].close
      && seg_q[stop_last_idx].length < OCC_W'(seg_q[stop_last_idx].threshold);

  // one length update for the last record and one for the head, shared by all records
  logic [OCC_W-1:0] last_length_next;
  logic [OCC_W-1:0] head_length_next;

  assign last_length_next = seg_q[last_idx].length + OCC_W'(1)
      - ((done_en && last_idx == head_q) ? OCC_W'(done_delta) : OCC_W'(0));
  assign head_length_next = head_seg.length - OCC_W'(done_delta);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_q <= '0;
    end else begin
      for (int unsigned index = 0; index < SEGMENTS; index++) begin
        // length
        if (write_en && !need_new && SEG_W'(index) == last_idx) begin
          seg_q[index].length <= last_length_next;
        end else if (done_en && SEG_W'(index) == head_q) begin
          seg_q[index].length <= head_length_next;
        end

        // closing events
        if ((drop_en || regs_lane_epoch || (write_en && need_new) || stop_en)
            && count_q != '0 && SEG_W'(index) == last_idx) begin
          seg_q[index].closed <= 1'b1;
        end

        // flags handed on by a removed head
        if (hand_next && SEG_W'(index) == head_q + SEG_W'(1)) begin
          seg_q[index].epoch <= seg_q[index].epoch || head_seg.epoch;
          seg_q[index].overflow <= seg_q[index].overflow || head_seg.overflow;
        end

        // stop marks
        if (stop_en && !stop_create && !stop_remove && count_after_pop != '0
            && SEG_W'(index) == stop_last_idx) begin
          seg_q[index].close <= 1'b1;
        end
        if (stop_remove && SEG_W'(index) == stop_last_idx - SEG_W'(1)) begin
          seg_q[index].close <= 1'b1;
        end
        if (stop_create && SEG_W'(index) == head_after_pop) begin
          seg_q[index] <= stop_seg;
        end

        // segment start
        if (create_en && SEG_W'(index) == next_idx) begin
          seg_q[index] <= new_seg;
        end
        if (reuse_en && SEG_W'(index) == last_idx) begin
          seg_q[index] <= new_seg;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      count_q <= '0;
    end else begin
      if (pop_en) begin
        head_q <= head_after_pop;
      end
      if (pop_en || create_en || stop_create || stop_remove) begin
        count_q <= count_after_pop + COUNT_W'(create_en || stop_create) - COUNT_W'(stop_remove);
      end
    end
  end

  // write index and occupancy; the sample's enable arrives late, so every outcome is formed first
  // and the write selects one at the end
  logic [OCC_W-1:0] occ_after_done;
  logic [OCC_W-1:0] occ_kept;
  logic [OCC_W-1:0] occ_emptied;
  logic reuse_last_two;
  logic [OCC_W-1:0] occ_next;

  assign occ_after_done = done_en ? occ_q - OCC_W'(done_delta) : occ_q;
  assign occ_kept = pop_en ? occ_after_done - pop_freed : occ_after_done;
  assign occ_emptied = pop_en ? occ_after_done - occ_q : occ_after_done;
  assign reuse_last_two = need_new && reusable && count_q == COUNT_W'(2);

  // a reuse with two records frees every sample when the head goes
  always_comb begin
    if (!write_en) begin
      occ_next = occ_kept;
    end else if (reuse_last_two) begin
      occ_next = occ_emptied + OCC_W'(1);
    end else begin
      occ_next = occ_kept + OCC_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      widx_q <= '0;
      occ_q <= '0;
      high_water_q <= '0;
    end else begin
      if (write_en) begin
        widx_q <= widx_q + NZC_BUF_IDX_W'(1);
      end
      occ_q <= occ_next;
      if (regs_lane_clear) begin
        high_water_q <= occ_q;
      end else if (occ_q > high_water_q) begin
        high_water_q <= occ_q;
      end
    end
  end

  // a head hands its flags to the next segment only when it is the only record, and STOP removes a
  // record only when two or more remain, so one record at most does so in a cycle
  logic hand_epoch;
  logic hand_overflow;

  assign hand_epoch = hand_pend && (stop_remove ? seg_q[stop_last_idx].epoch : head_seg.epoch);
  assign hand_overflow = hand_pend
      && (stop_remove ? seg_q[stop_last_idx].overflow : head_seg.overflow);

  // pending discontinuity flags and overflow events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      pend_epoch_q <= 1'b0;
      pend_overflow_q <= 1'b0;
      drop_run_q <= 1'b0;
      dropped_q <= '0;
      overflow_q <= 1'b0;
      seq_q <= '0;
    end else begin
      enable_q <= regs_lane_cfg.enable;
      if (write_en && need_new) begin
        pend_epoch_q <= 1'b0;
        pend_overflow_q <= 1'b0;
      end else begin
        if (regs_lane_epoch || (drop_en && tuner_lane_sample.epoch) || hand_epoch) begin
          pend_epoch_q <= 1'b1;
        end
        if (drop_en || hand_overflow) begin
          pend_overflow_q <= 1'b1;
        end
      end
      if (write_en) begin
        drop_run_q <= 1'b0;
      end else if (drop_en) begin
        drop_run_q <= 1'b1;
      end
      if (regs_lane_clear) begin
        dropped_q <= '0;
      end else if (drop_en && !drop_run_q && dropped_q != '1) begin
        dropped_q <= dropped_q + NZC_COUNT_W'(1);
      end
      overflow_q <= drop_en && !drop_run_q;
      if (sched_lane_grant) begin
        seq_q <= seq_q + NZC_JOB_SEQ_W'(1);
      end
    end
  end

  // context loss: a report names the job that lost its context, and the flag goes on the job with
  // the next sequence number whenever that job is granted. a report replaces the one held and counts
  // for a grant in its own cycle. one whose flagged job was granted in the last 128 jobs is ignored.
  logic [NZC_JOB_SEQ_W-1:0] ctx_report_next;
  logic [NZC_JOB_SEQ_W-1:0] ctx_report_ahead;
  logic ctx_report_keep;
  logic ctx_held;
  logic [NZC_JOB_SEQ_W-1:0] ctx_next;
  logic ctx_flag;

  assign ctx_report_next = ctx_lane_reset_seq + NZC_JOB_SEQ_W'(1);
  assign ctx_report_ahead = ctx_report_next - seq_q;
  assign ctx_report_keep = ctx_lane_reset && !ctx_report_ahead[NZC_JOB_SEQ_W-1];
  assign ctx_held = ctx_report_keep || ctx_pending_q;
  assign ctx_next = ctx_report_keep ? ctx_report_next : ctx_next_q;
  assign ctx_flag = ctx_held && seq_q == ctx_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_pending_q <= 1'b0;
      ctx_next_q <= '0;
    end else begin
      ctx_pending_q <= ctx_held && !(sched_lane_grant && ctx_flag);
      ctx_next_q <= ctx_next;
    end
  end

  // job chain
  logic new_head;

  assign new_head = pop_en || ((create_en || stop_create) && count_after_pop == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_q  <= CHAIN_IDLE;
      base_q   <= '0;
      first_q  <= 1'b0;
      settle_q <= '0;
      ready_q  <= 1'b0;
    end else begin
      if (new_head) begin
        base_q  <= '0;
        first_q <= 1'b1;
        if (count_after_pop != '0 || create_en || stop_create) begin
          chain_q <= CHAIN_HAVE;
        end else begin
          chain_q <= CHAIN_IDLE;
        end
      end else if (done_en) begin
        base_q  <= base_q + NZC_SAMPLE_NUMBER_W'(done_delta);
        chain_q <= CHAIN_HAVE;
      end else if (grant_data) begin
        chain_q <= CHAIN_WAIT;
        first_q <= 1'b0;
      end else if (form_close) begin
        chain_q <= CHAIN_CLOSE;
      end

      if (new_head || done_en) begin
        settle_q <= 2'(SETTLE_CYCLES);
      end else if (!settled) begin
        settle_q <= settle_q - 2'd1;
      end

      if (sched_lane_grant) begin
        ready_q <= 1'b0;
      end else if (form_ready || form_close) begin
        ready_q <= 1'b1;
      end
    end
  end

  // window, resume and data age
  logic [NZC_SAMPLE_NUMBER_W-1:0] last_number_s1;
  logic [NZC_SAMPLE_NUMBER_W-1:0] sample_number_s1;
  logic [NZC_AGE_W-1:0] shifted_s2;
  logic [BLOCK_W-1:0] ws_block_s2;
  logic [NZC_BUF_IDX_W-1:0] we_s2;
  logic [NZC_AGE_W-1:0] age_s3;
  logic ovr_s3;
  logic los_s3;

  always_ff @(posedge clk) begin
    last_number_s1 <= base_q + NZC_SAMPLE_NUMBER_W'(head_seg.threshold) - NZC_SAMPLE_NUMBER_W'(1);
    sample_number_s1 <= base_q + NZC_SAMPLE_NUMBER_W'(NZC_HISTORY);
    ws_s1 <= head_seg.start + base_q[NZC_BUF_IDX_W-1:0];
    shifted_s2 <= NZC_AGE_W'(last_number_s1) << (head_seg.hb_count + NZC_HB_W'(2));
    ws_block_s2 <= ws_s1[NZC_BUF_IDX_W-1:OFFSET_W];
    we_s2 <= ws_s1 + NZC_BUF_IDX_W'(head_seg.threshold) - NZC_BUF_IDX_W'(1);
    resume_s2 <= ws_s1 + HISTORY_IDX;
    age_s3 <= head_seg.base_ts[NZC_AGE_W-1:0] + shifted_s2;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= '0;
    end else if (form_close) begin
      age_q <= ingest_lane_timestamp[NZC_AGE_W-1:0];
    end else if (!ready_q && chain_q != CHAIN_CLOSE) begin
      age_q <= age_s3;
    end
  end

  // flag maps
  block_t [  BLOCKS-1:0] ovr_map_q;
  block_t [  BLOCKS-1:0] los_map_q;
  logic   [ BLOCK_W-1:0] write_block;
  logic   [OFFSET_W-1:0] write_offset;

  assign write_block  = widx_q[NZC_BUF_IDX_W-1:OFFSET_W];
  assign write_offset = widx_q[OFFSET_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ovr_map_q <= '0;
      los_map_q <= '0;
    end else if (write_en) begin
      if (write_offset == '0) begin
        ovr_map_q[write_block] <= '{flag: tuner_lane_sample.ovr, first: '0};
        los_map_q[write_block] <= '{flag: tuner_lane_los, first: '0};
      end else begin
        if (tuner_lane_sample.ovr && !ovr_map_q[write_block].flag) begin
          ovr_map_q[write_block] <= '{flag: 1'b1, first: write_offset};
        end
        if (tuner_lane_los && !los_map_q[write_block].flag) begin
          los_map_q[write_block] <= '{flag: 1'b1, first: write_offset};
        end
      end
    end
  end

  logic [BLOCK_W-1:0] window_first_block;
  logic [BLOCK_W-1:0] window_last_block;
  logic [BLOCK_W-1:0] window_span;
  logic [ BLOCKS-1:0] window_mask;
  logic [ BLOCKS-1:0] ovr_flags;
  logic [ BLOCKS-1:0] los_flags;

  assign window_first_block = ws_block_s2;
  assign window_last_block = we_s2[NZC_BUF_IDX_W-1:OFFSET_W];
  assign window_span = window_last_block - window_first_block;

  always_comb begin
    for (int unsigned block = 0; block < BLOCKS; block++) begin
      window_mask[block] = BLOCK_W'(BLOCK_W'(block) - window_first_block) < window_span;
      ovr_flags[block]   = ovr_map_q[block].flag;
      los_flags[block]   = los_map_q[block].flag;
    end
  end

  always_ff @(posedge clk) begin
    ovr_s3 <= |(ovr_flags & window_mask) || (ovr_map_q[window_last_block].flag
        && ovr_map_q[window_last_block].first <= we_s2[OFFSET_W-1:0]);
    los_s3 <= |(los_flags & window_mask) || (los_map_q[window_last_block].flag
        && los_map_q[window_last_block].first <= we_s2[OFFSET_W-1:0]);
  end

  // descriptor
  always_comb begin
    lane_engine_job = '0;
    lane_engine_job.seq = seq_q;
    lane_engine_job.flags.ctx_reset = ctx_flag;
    if (chain_q == CHAIN_CLOSE) begin
      lane_engine_job.flags.close = 1'b1;
    end else begin
      lane_engine_job.flags.disc = first_q;
      lane_engine_job.flags.epoch = first_q && head_seg.epoch;
      lane_engine_job.flags.overflow = first_q && head_seg.overflow;
      lane_engine_job.flags.ovr = ovr_s3;
      lane_engine_job.flags.los = los_s3;
      lane_engine_job.resume = resume_s2;
      lane_engine_job.sample_number = sample_number_s1;
      lane_engine_job.base_ts = head_seg.base_ts;
      lane_engine_job.hb_count = head_seg.hb_count;
    end
  end

  assign lane_sched_ready = ready_q;
  assign lane_sched_age   = age_q;

  // writer: word register and pending word. lane 7 is never held, because the sample that completes a
  // word goes straight to the pending register and a snapshot leaves lane 7 on a free position.
  nzc_cplx_t [NZC_BUF_WORD_SAMPLES-2:0] word_q;
  logic [NZC_BUF_DATA_W-1:0] pend_data_q;
  logic [NZC_BUF_ADDR_W-1:0] pend_addr_q;
  logic pend_valid_q;
  logic word_done;
  logic snapshot;
  logic pend_load;
  logic write_force;
  logic ram_write;
  logic ram_read;
  logic [NZC_BUF_DATA_W-1:0] pend_data_next;

  assign word_done = write_en && widx_q[LANE_W-1:0] == '1;
  assign snapshot = grant_data && widx_q[LANE_W-1:0] != '0;
  assign pend_load = word_done || snapshot;
  assign write_force = pend_valid_q && pend_load;
  assign ram_write = pend_valid_q && (!engine_lane_rd_valid_s1 || write_force);
  assign ram_read = engine_lane_rd_valid_s1 && !write_force;

  assign pend_data_next = {tuner_lane_sample.smp, word_q};

  always_ff @(posedge clk) begin
    if (write_en && widx_q[LANE_W-1:0] != '1) begin
      word_q[widx_q[LANE_W-1:0]] <= tuner_lane_sample.smp;
    end
    if (pend_load) begin
      pend_data_q <= pend_data_next;
      pend_addr_q <= widx_q[NZC_BUF_IDX_W-1:LANE_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid_q <= 1'b0;
    end else begin
      pend_valid_q <= pend_load || (pend_valid_q && !ram_write);
    end
  end

  nzc_ram_1p #(
      .DEPTH(NZC_BUF_WORDS),
      .WIDTH(NZC_BUF_DATA_W)
  ) u_ram (
      .clk      (clk),
      .ram_req  (ram_read || ram_write),
      .ram_we   (ram_write),
      .ram_addr (ram_write ? pend_addr_q : engine_lane_rd_addr_s1),
      .ram_wdata(pend_data_q),
      .ram_rdata(lane_engine_rd_data_s2)
  );

  // status
  assign lane_regs_stat.dropped_jobs = dropped_q;
  assign lane_regs_stat.high_water   = high_water_q;
  assign lane_regs_overflow          = overflow_q;

endmodule

module nzc_frame_record
  import nzc_pkg::*;
  import nzc_ctx_word_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                close_step,
    input  logic                                job_close_q,
    input  logic                                job_fresh,
    input  logic                                job_lost_q,
    input  logic                                job_disc,
    input  logic                                job_timing_lock,
    input  nzc_mod_e                            job_modulation,
    input  logic         [   NZC_CARRIER_W-1:0] job_carrier,
    input  logic         [                 7:0] job_seq,
    input  logic         [                15:0] job_flag_bits,
    input  logic                                own_state_dbe_q,
    input  logic         [                 1:0] bits_per_symbol,
    input  logic         [                 1:0] sync_state,
    input  logic         [                 1:0] sync_seg,
    input  logic         [                16:0] sync_pay,
    input  logic                                sync_force_init,
    input  logic                                step_valid,
    input  logic                                step_last,
    input  logic                                tail_free,
    input  logic         [                 6:0] sync_pos,
    input  logic         [                 7:0] cfg_uw_len,
    input  logic                                ev_eq,
    input  logic                                ev_eq_mid,
    input  logic                                ev_drop,
    input  logic                                ev_drop_mid,
    input  logic                                ev_acq,
    input  logic                                ev_slip,
    input  logic                                step_release,
    input  logic                                step_slip,
    input  logic                                step_unchecked,
    input  logic                                step_open,
    input  logic                                step_open_flywheel,
    input  logic                                step_open_slip,
    input  logic         [                 1:0] rot_sat,
    input  logic                                stamp_valid,
    input  logic         [                63:0] stamp_value,
    input  logic                                rsp_fire,
    input  logic         [NZC_FRAME_WORD_W-1:0] rsp_word,
    input  logic         [  NZC_CTX_WORD_W-1:0] rsp_rdata,
    input  logic                                rsp_dbe,
    input  logic                                llr_valid,
    input  nzc_out_llr_t                        llr_entry,
    input  logic                                llr_next,
    input  logic                                scale_ready_q,
    input  logic                                job_end_pending_q,
    input  logic         [                15:0] snr_value,
    input  logic         [                15:0] noise_var_value,
    output logic                                rq_push,
    output logic                                rq_valid_q,
    output logic         [                31:0] next_seq_q,
    output logic         [                15:0] rec_flags_q,
    output logic         [                63:0] rec_ts_q,
    output logic         [                63:0] cl_word_ts,
    output logic         [                63:0] cl_word_info,
    output logic                                prev_timing_lock_q,
    output logic                                job_end_fire,
    output logic                                frame_dma_valid,
    output nzc_eng_out_t                        frame_dma_out
);

  localparam int unsigned WINDOW = NZC_EVT_WINDOW;
  localparam int unsigned COUNT_W = 18;
  localparam logic [1:0] STATE_SEARCH = 2'd0;
  localparam logic [1:0] SEG_UW = 2'd0;

  typedef struct packed {
    logic [31:0] frame_seq;
    logic [15:0] flags;
    logic [63:0] timestamp;
    logic [31:0] llr_count;
  } record_t;

  // record of the last checked frame, held until no event window can reach it
  typedef struct packed {
    logic valid;
    logic newer;
    logic [7:0] since;
    logic [15:0] flags;
    logic [COUNT_W-1:0] count;
    logic [63:0] ts;
  } closing_t;

  logic [31:0] llr_count_now;
  logic closing_job;
  logic close_push;
  logic cl_push;
  record_t close_data;
  record_t cl_data;
  record_t rq_q[2];
  logic [1:0] rq_count_q;
  logic rq_hi_q;
  logic rq_tail_q;
  logic rec_lo_fire;
  logic rec_hi_fire;
  nzc_out_rec_lo_t rec_lo;
  nzc_out_rec_hi_t rec_hi;
  closing_t cl_q;
  nzc_frame_ctx_word_t rsp_data;
  nzc_frame_state_stamp_t closing_ts;
  nzc_frame_state_closing_t closing_info;
  closing_t cl_next;
  logic [8:0] cl_since_inc;
  logic [15:0] open_events;
  logic [15:0] held_events;
  logic [15:0] cl_events;
  logic [15:0] flags_upd;
  logic [15:0] release_flags;
  logic [31:0] next_seq_next;
  logic sync_word_dbe_q;
  logic record_word_dbe_q;
  logic closing_ts_dbe_q;
  logic closing_info_dbe_q;
  logic closing_lost;
  logic loaded_unknown;

  // an event window covers the symbols up to 127 before it, 128 when it was seen on a mid sample
  function automatic logic [15:0] window_flags(input logic eq, input logic eq_mid, input logic drop,
                                               input logic drop_mid, input logic [8:0] since);
    logic [15:0] f;
    f = '0;
    f[NZC_FLAG_EQ_RESET] = eq && since <= (eq_mid ? 9'(WINDOW) : 9'(WINDOW - 1));
    f[NZC_FLAG_CARRIER_DROP] = drop && since <= (drop_mid ? 9'(WINDOW) : 9'(WINDOW - 1));
    return f;
  endfunction

  assign llr_count_now = 32'(sync_pay) * 32'(bits_per_symbol);
  assign closing_job   = job_close_q || job_fresh || job_lost_q || job_disc;

  // event flags of the stepped symbol
  always_comb begin
    open_events = window_flags(ev_eq, ev_eq_mid, ev_drop, ev_drop_mid, 9'd0);
    open_events[NZC_FLAG_EQ_RESET] = open_events[NZC_FLAG_EQ_RESET] || ev_acq;
    open_events[NZC_FLAG_SLIP] = ev_slip;
    held_events = window_flags(ev_eq, ev_eq_mid, ev_drop, ev_drop_mid, 9'(sync_pos) + 9'd1);
    held_events[NZC_FLAG_SLIP] = ev_slip;
    cl_since_inc = cl_q.since > 8'(WINDOW) ? 9'(cl_q.since) : 9'(cl_q.since) + 9'd1;
    cl_events = window_flags(ev_eq, ev_eq_mid, ev_drop, ev_drop_mid, cl_since_inc);
  end

  // state words read with a double-bit error
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_word_dbe_q <= 1'b0;
      record_word_dbe_q <= 1'b0;
      closing_ts_dbe_q <= 1'b0;
      closing_info_dbe_q <= 1'b0;
    end else if (rsp_fire) begin
      if (rsp_word == NZC_FRAME_STATE_SYNC) begin
        sync_word_dbe_q <= rsp_dbe;
      end
      if (rsp_word == NZC_FRAME_STATE_RECORD) begin
        record_word_dbe_q <= rsp_dbe;
      end
      if (rsp_word == NZC_FRAME_STATE_CLOSING_STAMP) begin
        closing_ts_dbe_q <= rsp_dbe;
      end
      if (rsp_word == NZC_FRAME_STATE_CLOSING) begin
        closing_info_dbe_q <= rsp_dbe;
      end
    end
  end

  // with the sync word damaged the loaded record is sent without a count, because only that word says
  // whether a frame is open. The DMA discards a record that finds no frame of its carrier.
  assign loaded_unknown = own_state_dbe_q && sync_word_dbe_q;
  assign closing_lost = own_state_dbe_q && (record_word_dbe_q || closing_ts_dbe_q || closing_info_dbe_q);

  // records of the loaded state at the closing step: the checked frame first, then the open or held one
  always_comb begin
    close_push = 1'b0;
    close_data = '{
        frame_seq: next_seq_q - 1'b1,
        flags: rec_flags_q,
        timestamp: rec_ts_q,
        llr_count: loaded_unknown ? '0 : llr_count_now
    };
    if (close_step && closing_job
        && (loaded_unknown || (sync_state != STATE_SEARCH && sync_pay != '0))) begin
      close_push = 1'b1;
      if (sync_seg == SEG_UW && !loaded_unknown) begin
        close_data.flags[NZC_FLAG_UNCHECKED] = 1'b1;
      end else begin
        close_data.flags[NZC_FLAG_TRUNCATED] = 1'b1;
      end
      // a held frame loses its closing check to the discontinuity as an open one loses payload
      close_data.flags[NZC_FLAG_DISC] = rec_flags_q[NZC_FLAG_DISC] || job_disc;
      close_data.flags[NZC_FLAG_OVERFLOW] = rec_flags_q[NZC_FLAG_OVERFLOW]
          || job_flag_bits[NZC_FLAG_OVERFLOW];
      close_data.flags[NZC_FLAG_CTX_ERROR] = job_lost_q;
    end
  end

  // flags of a record leaving the held state at a unique-word check
  always_comb begin
    release_flags = rec_flags_q;
    if (step_valid) begin
      release_flags = release_flags | held_events;
    end
    release_flags[NZC_FLAG_SLIP] = rec_flags_q[NZC_FLAG_SLIP] || step_slip;
    release_flags[NZC_FLAG_UNCHECKED] = step_unchecked;
  end

  // closing slot
  assign next_seq_next = next_seq_q + 32'(step_open && !close_step);

  always_comb begin
    cl_next = cl_q;
    if (step_valid && !close_step) begin
      if (step_release && sync_pay != '0) begin
        cl_next = '{
            valid: 1'b1,
            newer: step_open,
            since: cfg_uw_len,
            flags: release_flags,
            count: COUNT_W'(llr_count_now),
            ts: rec_ts_q
        };
      end else if (cl_q.valid) begin
        cl_next.since = cl_since_inc[7:0];
        cl_next.flags = cl_q.flags | cl_events;
        cl_next.newer = cl_q.newer || step_open;
      end
    end
  end

  assign cl_push = close_step ? closing_job && (cl_q.valid || (own_state_dbe_q && closing_info_dbe_q))
      : step_last && cl_next.valid && cl_next.since >= 8'(WINDOW);

  always_comb begin
    cl_data = '{
        frame_seq: next_seq_next - 32'd1 - 32'(cl_next.newer),
        flags: cl_next.flags,
        timestamp: cl_next.ts,
        llr_count: 32'(cl_next.count)
    };
    if (close_step) begin
      cl_data.frame_seq = next_seq_q - 32'd1 - 32'(cl_q.newer);
      cl_data.flags = cl_q.flags;
      cl_data.flags[NZC_FLAG_CTX_ERROR] = cl_q.flags[NZC_FLAG_CTX_ERROR] || closing_lost;
      cl_data.timestamp = cl_q.ts;
      cl_data.llr_count = 32'(cl_q.count);
    end
  end

  assign rq_push = close_push || cl_push;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cl_q <= '0;
    end else if (rsp_fire && rsp_word == NZC_FRAME_STATE_CLOSING_STAMP) begin
      cl_q.ts <= rsp_data.state_stamp.ts;
    end else if (rsp_fire && rsp_word == NZC_FRAME_STATE_CLOSING) begin
      cl_q.flags <= rsp_data.state_closing.flags;
      cl_q.count <= rsp_data.state_closing.count;
      cl_q.since <= rsp_data.state_closing.since;
      cl_q.valid <= rsp_data.state_closing.valid;
      cl_q.newer <= rsp_data.state_closing.newer;
    end else if (close_step) begin
      if (closing_job || sync_force_init) begin
        cl_q <= '0;
      end else if (cl_q.valid) begin
        // the checked frame ended within the jobs this token's timing and SNR judge
        cl_q.flags[NZC_FLAG_TIMING_UNLOCK] <= cl_q.flags[NZC_FLAG_TIMING_UNLOCK] || !job_timing_lock;
        cl_q.flags[NZC_FLAG_ACQUIRE] <= cl_q.flags[NZC_FLAG_ACQUIRE] || job_flag_bits[NZC_FLAG_ACQUIRE];
      end
    end else if (cl_push) begin
      cl_q <= '0;
    end else begin
      cl_q <= cl_next;
    end
  end

  // context words of the record and the closing slot, a damaged word read as zero
  assign rsp_data = rsp_dbe ? '0 : nzc_frame_ctx_word_t'(rsp_rdata);
  assign closing_ts = '{ts: cl_q.ts};
  assign closing_info = '{
          newer: cl_q.newer,
          valid: cl_q.valid,
          since: cl_q.since,
          count: cl_q.count,
          flags: cl_q.flags,
          default: '0
      };
  assign cl_word_ts = NZC_CTX_WORD_W'(closing_ts);
  assign cl_word_info = NZC_CTX_WORD_W'(closing_info);

  // flags of the current frame
  always_comb begin
    flags_upd = rec_flags_q;
    if (step_slip && !step_release) begin
      flags_upd[NZC_FLAG_SLIP] = 1'b1;
    end else if (rot_sat != '0 && sync_state != STATE_SEARCH) begin
      flags_upd[NZC_FLAG_SATURATION] = 1'b1;
    end
    if (step_valid && sync_state != STATE_SEARCH) begin
      flags_upd = flags_upd | (sync_seg == SEG_UW ? held_events : open_events);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_seq_q <= '0;
      rec_flags_q <= '0;
      rec_ts_q <= '0;
      prev_timing_lock_q <= 1'b0;
    end else begin
      if (rsp_fire && rsp_word == NZC_FRAME_STATE_RECORD) begin
        next_seq_q  <= rsp_data.state_record.next_seq;
        rec_flags_q <= rsp_data.state_record.flags;
      end else if (rsp_fire && rsp_word == NZC_FRAME_STATE_STAMP) begin
        rec_ts_q <= rsp_data.state_stamp.ts;
      end else if (rsp_fire && rsp_word == NZC_FRAME_STATE_SYNC) begin
        prev_timing_lock_q <= rsp_data.state_sync.prev_timing_lock;
      end else if (close_step) begin
        if (sync_force_init) begin
          next_seq_q <= '0;
          rec_flags_q <= '0;
          rec_ts_q <= '0;
        end else if (!job_close_q && !job_disc && sync_state != STATE_SEARCH && sync_seg != SEG_UW) begin
          rec_flags_q <= rec_flags_q | job_flag_bits;
        end else if (!job_close_q && !job_disc && sync_state != STATE_SEARCH) begin
          // a held frame ended in the previous job, whose timing lock this token reports
          if (!job_timing_lock) begin
            rec_flags_q[NZC_FLAG_TIMING_UNLOCK] <= 1'b1;
          end
          if (job_flag_bits[NZC_FLAG_ACQUIRE]) begin
            rec_flags_q[NZC_FLAG_ACQUIRE] <= 1'b1;
          end
        end
        prev_timing_lock_q <= job_timing_lock;
      end else begin
        if (step_open) begin
          next_seq_q <= next_seq_q + 1'b1;
          rec_flags_q <= job_flag_bits;
          rec_flags_q[NZC_FLAG_FLYWHEEL] <= step_open_flywheel;
          rec_flags_q[NZC_FLAG_SLIP] <= job_flag_bits[NZC_FLAG_SLIP] || step_open_slip;
          rec_flags_q[NZC_FLAG_ACQUIRE] <= job_flag_bits[NZC_FLAG_ACQUIRE] || sync_state == 2'd0;
        end else begin
          rec_flags_q <= flags_upd;
        end
        if (stamp_valid) begin
          rec_ts_q <= stamp_value;
        end
      end
    end
  end

  // output entries, from a queue of two records
  // the checked frame's record leaves after the job's last LLR entry
  assign rec_lo_fire = !llr_valid && rq_valid_q && !rq_hi_q && !llr_next && scale_ready_q
      && (!rq_tail_q || tail_free);
  assign rec_hi_fire = rq_valid_q && rq_hi_q;
  assign job_end_fire = job_end_pending_q && !llr_valid && !rq_valid_q;
  assign rq_valid_q = rq_count_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_count_q <= '0;
      rq_hi_q <= 1'b0;
      rq_tail_q <= 1'b0;
    end else begin
      if (rq_push) begin
        rq_count_q <= 2'(cl_push) + 2'(close_push);
        rq_hi_q <= 1'b0;
        rq_tail_q <= !close_step;
      end else if (rec_lo_fire) begin
        rq_hi_q <= 1'b1;
      end else if (rec_hi_fire) begin
        rq_count_q <= rq_count_q - 1'b1;
        rq_hi_q <= 1'b0;
        rq_tail_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rq_push) begin
      rq_q[0] <= cl_push ? cl_data : close_data;
      rq_q[1] <= close_data;
    end else if (rec_hi_fire) begin
      rq_q[0] <= rq_q[1];
    end
  end

  assign rec_lo = '{
          timestamp: rq_q[0].timestamp,
          frame_seq: rq_q[0].frame_seq,
          flags: rq_q[0].flags
      };
  assign rec_hi = '{
          pad: '0,
          llr_count: rq_q[0].llr_count,
          snr: snr_value,
          noise_var: noise_var_value,
          modulation: 8'(job_modulation)
      };

  always_comb begin
    frame_dma_valid = llr_valid || rec_lo_fire || rec_hi_fire || job_end_fire;
    frame_dma_out = '0;
    frame_dma_out.carrier = job_carrier;
    frame_dma_out.seq = job_seq;
    if (llr_valid) begin
      frame_dma_out.kind = NZC_OUT_LLR;
      frame_dma_out.data = NZC_OUT_DATA_W'(llr_entry);
    end else if (rec_lo_fire) begin
      frame_dma_out.kind = NZC_OUT_REC_LO;
      frame_dma_out.data = NZC_OUT_DATA_W'(rec_lo);
    end else if (rec_hi_fire) begin
      frame_dma_out.kind = NZC_OUT_REC_HI;
      frame_dma_out.data = NZC_OUT_DATA_W'(rec_hi);
    end else begin
      frame_dma_out.kind = NZC_OUT_JOB_END;
    end
  end

endmodule

module nzc_frame_record
  import nzc_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              close_step,
    input  logic                              job_close_q,
    input  logic                              job_fresh,
    input  logic                              job_lost_q,
    input  logic                              job_disc,
    input  logic                              job_timing_lock,
    input  nzc_mod_e                          job_modulation,
    input  logic         [ NZC_CARRIER_W-1:0] job_carrier,
    input  logic         [               7:0] job_seq,
    input  logic         [              15:0] job_flag_bits,
    input  logic                              own_state_dbe_q,
    input  logic         [               1:0] bits_per_symbol,
    input  logic         [               1:0] sync_state,
    input  logic         [               1:0] sync_seg,
    input  logic         [              16:0] sync_pay,
    input  logic                              sync_force_init,
    input  logic                              step_release,
    input  logic                              step_slip,
    input  logic                              step_unchecked,
    input  logic                              step_open,
    input  logic                              step_open_flywheel,
    input  logic         [               1:0] rot_sat,
    input  logic                              stamp_valid,
    input  logic         [              63:0] stamp_value,
    input  logic                              rsp_fire,
    input  logic         [               4:0] rsp_word,
    input  logic         [NZC_CTX_WORD_W-1:0] rsp_rdata,
    input  logic                              rsp_dbe,
    input  logic                              llr_valid,
    input  nzc_out_llr_t                      llr_entry,
    input  logic                              llr_next,
    input  logic                              scale_ready_q,
    input  logic                              job_end_pending_q,
    input  logic         [              15:0] snr_value,
    input  logic         [              15:0] noise_var_value,
    output logic                              rq_push,
    output logic                              rq_valid_q,
    output logic         [              31:0] next_seq_q,
    output logic         [              15:0] rec_flags_q,
    output logic         [              63:0] rec_ts_q,
    output logic                              prev_timing_lock_q,
    output logic                              job_end_fire,
    output logic                              frame_dma_valid,
    output nzc_eng_out_t                      frame_dma_out
);

  typedef struct packed {
    logic [31:0] frame_seq;
    logic [15:0] flags;
    logic [63:0] timestamp;
    logic [31:0] llr_count;
  } record_t;

  logic [31:0] llr_count_now;
  record_t rq_data;
  record_t rq_q;
  logic rq_hi_q;
  logic rec_lo_fire;
  logic rec_hi_fire;
  nzc_out_rec_lo_t rec_lo;
  nzc_out_rec_hi_t rec_hi;

  // close record of the loaded state
  assign llr_count_now = 32'(sync_pay) * 32'(bits_per_symbol);

  always_comb begin
    rq_push = 1'b0;
    rq_data = '{
        frame_seq: next_seq_q - 1'b1,
        flags: rec_flags_q,
        timestamp: rec_ts_q,
        llr_count: llr_count_now
    };
    if (close_step) begin
      if ((job_close_q || job_fresh || job_lost_q || job_disc) && !own_state_dbe_q
          && sync_state != 2'd0 && sync_pay != '0) begin
        rq_push = 1'b1;
        if (sync_seg == 2'd0) begin
          rq_data.flags[NZC_FLAG_UNCHECKED] = 1'b1;
        end else begin
          rq_data.flags[NZC_FLAG_TRUNCATED] = 1'b1;
          rq_data.flags[NZC_FLAG_DISC] = job_disc;
        end
        rq_data.flags[NZC_FLAG_CTX_ERROR] = job_lost_q;
      end
    end else if (step_release && sync_pay != '0) begin
      rq_push = 1'b1;
      rq_data.flags[NZC_FLAG_SLIP] = rec_flags_q[NZC_FLAG_SLIP] || step_slip;
      rq_data.flags[NZC_FLAG_UNCHECKED] = step_unchecked;
    end
  end

  // record of the current frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_seq_q <= '0;
      rec_flags_q <= '0;
      rec_ts_q <= '0;
      prev_timing_lock_q <= 1'b0;
    end else begin
      if (rsp_fire && !rsp_dbe && rsp_word == 5'h16) begin
        next_seq_q  <= rsp_rdata[31:0];
        rec_flags_q <= rsp_rdata[47:32];
      end else if (rsp_fire && !rsp_dbe && rsp_word == 5'h17) begin
        rec_ts_q <= rsp_rdata;
      end else if (rsp_fire && !rsp_dbe && rsp_word == 5'h15) begin
        prev_timing_lock_q <= rsp_rdata[53];
      end else if (close_step) begin
        if (sync_force_init) begin
          next_seq_q <= '0;
          rec_flags_q <= '0;
          rec_ts_q <= '0;
        end else if (!job_close_q && !job_disc && sync_state != 2'd0 && sync_seg != 2'd0) begin
          rec_flags_q <= rec_flags_q | job_flag_bits;
        end else if (!job_close_q && !job_disc && sync_state != 2'd0) begin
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
          rec_flags_q[NZC_FLAG_ACQUIRE] <= job_flag_bits[NZC_FLAG_ACQUIRE] || sync_state == 2'd0;
        end else if (step_slip && !step_release) begin
          rec_flags_q[NZC_FLAG_SLIP] <= 1'b1;
        end else if (rot_sat != '0 && sync_state != 2'd0) begin
          rec_flags_q[NZC_FLAG_SATURATION] <= 1'b1;
        end
        if (stamp_valid) begin
          rec_ts_q <= stamp_value;
        end
      end
    end
  end

  // output entries
  assign rec_lo_fire  = !llr_valid && rq_valid_q && !rq_hi_q && !llr_next && scale_ready_q;
  assign rec_hi_fire  = rq_valid_q && rq_hi_q;
  assign job_end_fire = job_end_pending_q && !llr_valid && !rq_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_valid_q <= 1'b0;
      rq_hi_q <= 1'b0;
      rq_q <= '0;
    end else begin
      if (rq_push) begin
        rq_valid_q <= 1'b1;
        rq_hi_q <= 1'b0;
        rq_q <= rq_data;
      end else if (rec_lo_fire) begin
        rq_hi_q <= 1'b1;
      end else if (rec_hi_fire) begin
        rq_valid_q <= 1'b0;
        rq_hi_q <= 1'b0;
      end
    end
  end

  assign rec_lo = '{timestamp: rq_q.timestamp, frame_seq: rq_q.frame_seq, flags: rq_q.flags};
  assign rec_hi = '{
          pad: '0,
          llr_count: rq_q.llr_count,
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

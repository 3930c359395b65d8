module nzc_frame_head
  import nzc_pkg::*;
  import nzc_ctx_word_pkg::*;
  import nzc_frame_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   job_token,
    input  nzc_token_t                             carrier_frame_token,
    input  logic                                   tail_run_q,
    input  logic                                   tail_load_ready,
    input  logic                                   load_done,
    input  logic                                   rsp_fire,
    input  logic            [NZC_FRAME_WORD_W-1:0] rsp_word,
    input  logic            [  NZC_CTX_WORD_W-1:0] rsp_rdata,
    input  logic                                   rsp_dbe,
    input  logic                                   scale_done,
    input  logic            [                15:0] snr_value,
    output nzc_frame_head_e                        head_q,
    output logic                                   close_step,
    output logic                                   load_start,
    output logic                                   save_hold,
    output logic                                   scale_start,
    output logic                                   scale_ready_q,
    output logic            [   NZC_CARRIER_W-1:0] pend_carrier,
    output nzc_mod_e                               pend_modulation,
    output nzc_token_t                             job_q,
    output nzc_frame_cfg_t                         cfg_q,
    output logic                                   own_state_dbe_q,
    output logic                                   job_lost_q,
    output logic                                   job_close_q,
    output logic                                   job_suppress_q,
    output logic            [                 1:0] bits_per_symbol,
    output logic            [                15:0] job_flag_bits,
    output logic                                   sync_load,
    output logic                                   sync_force_init,
    output logic                                   sync_force_search,
    output logic                                   hist_load_valid,
    output logic            [                 1:0] hist_load_word,
    output logic                                   hist_zero,
    output logic                                   count_clear,
    output logic                                   count_load_valid,
    output logic                                   block_load,
    output logic            [                22:0] block_load_re,
    output logic            [                22:0] block_load_im
);

  nzc_token_t pend_q;
  logic scale_kick_q;
  logic own_cfg_dbe_q;
  logic job_acquire_q;
  logic job_take;
  logic [2:0] block_re_high_q;
  logic [6:0] block_im_high_q;
  logic [15:0] block_im_low_q;
  nzc_frame_ctx_word_t rsp_data;

  assign rsp_data = nzc_frame_ctx_word_t'(rsp_rdata);

  assign pend_carrier = pend_q.job.carrier;
  assign pend_modulation = pend_q.modulation;

  // job head: wait for the previous tail, load, scale, close
  assign load_start = head_q == NZC_FRAME_HEAD_WAIT && tail_load_ready;
  assign scale_start = scale_kick_q;
  assign close_step = head_q == NZC_FRAME_HEAD_CLOSE;
  assign save_hold = head_q == NZC_FRAME_HEAD_WAIT || head_q == NZC_FRAME_HEAD_LOAD
      || head_q == NZC_FRAME_HEAD_SCALE;
  assign job_take = head_q == NZC_FRAME_HEAD_SCALE && !tail_run_q && scale_ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= NZC_FRAME_HEAD_IDLE;
      pend_q <= '0;
      job_q <= '0;
      scale_ready_q <= 1'b0;
      scale_kick_q <= 1'b0;
    end else begin
      scale_kick_q <= rsp_fire && rsp_word == NZC_FRAME_STATE_ESTIMATE;
      if (job_token) begin
        pend_q <= carrier_frame_token;
      end
      if (scale_start) begin
        scale_ready_q <= 1'b0;
      end else if (scale_done) begin
        scale_ready_q <= 1'b1;
      end
      case (head_q)
        NZC_FRAME_HEAD_IDLE, NZC_FRAME_HEAD_RUN: begin
          if (job_token) begin
            head_q <= NZC_FRAME_HEAD_WAIT;
          end
        end
        NZC_FRAME_HEAD_WAIT: begin
          if (load_start) begin
            head_q <= NZC_FRAME_HEAD_LOAD;
          end
        end
        NZC_FRAME_HEAD_LOAD: begin
          if (load_done) begin
            head_q <= NZC_FRAME_HEAD_SCALE;
          end
        end
        // the previous job keeps the job registers until its JOB_END, and the closing step waits
        // for the job's own SNR, which decides its carrier lock
        NZC_FRAME_HEAD_SCALE: begin
          if (job_take) begin
            head_q <= NZC_FRAME_HEAD_CLOSE;
            job_q  <= pend_q;
          end
        end
        NZC_FRAME_HEAD_CLOSE: begin
          head_q <= job_q.job.flags.close ? NZC_FRAME_HEAD_IDLE : NZC_FRAME_HEAD_RUN;
        end
        default: head_q <= NZC_FRAME_HEAD_IDLE;
      endcase
    end
  end

  // context responses
  always_comb begin
    hist_load_valid = 1'b0;
    hist_load_word = '0;
    count_load_valid = 1'b0;
    sync_load = 1'b0;
    // a state word with a double-bit error is not used, the job closes into the initial state
    if (rsp_fire && !rsp_dbe) begin
      case (rsp_word)
        NZC_FRAME_STATE_HISTORY_I_LOW, NZC_FRAME_STATE_HISTORY_I_HIGH,
        NZC_FRAME_STATE_HISTORY_Q_LOW, NZC_FRAME_STATE_HISTORY_Q_HIGH: begin
          hist_load_valid = 1'b1;
          hist_load_word  = rsp_word[1:0];
        end
        NZC_FRAME_STATE_SYNC: begin
          count_load_valid = 1'b1;
          sync_load = 1'b1;
        end
        default: begin
        end
      endcase
    end
  end

  // saved block sum, split over the spare fields of state words 4, 5, 6 and 9
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_re_high_q <= '0;
      block_im_high_q <= '0;
      block_im_low_q  <= '0;
    end else if (rsp_fire) begin
      if (rsp_word == NZC_FRAME_STATE_ESTIMATE) begin
        block_im_high_q <= rsp_data.state_estimate.block_im_high;
      end
      if (rsp_word == NZC_FRAME_STATE_SYNC) begin
        block_re_high_q <= rsp_data.state_sync.block_re_high;
      end
      if (rsp_word == NZC_FRAME_STATE_RECORD) begin
        block_im_low_q <= rsp_data.state_record.block_im_low;
      end
    end
  end

  assign block_load = rsp_fire && !rsp_dbe && rsp_word == NZC_FRAME_STATE_CLOSING;
  assign block_load_re = {block_re_high_q, rsp_data.state_closing.block_re_low};
  assign block_load_im = {block_im_high_q, block_im_low_q};

  // configuration words and load errors
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= '0;
      own_state_dbe_q <= 1'b0;
      own_cfg_dbe_q <= 1'b0;
    end else begin
      if (load_start) begin
        own_state_dbe_q <= 1'b0;
        own_cfg_dbe_q   <= 1'b0;
      end
      if (rsp_fire) begin
        if (rsp_dbe) begin
          if (rsp_word[4]) begin
            own_state_dbe_q <= 1'b1;
          end else begin
            own_cfg_dbe_q <= 1'b1;
          end
        end
        case (rsp_word)
          NZC_FRAME_CFG_UW_LOW:  cfg_q.uw[63:0] <= rsp_data.cfg_pattern.pattern;
          NZC_FRAME_CFG_UW_HIGH: cfg_q.uw[127:64] <= rsp_data.cfg_pattern.pattern;
          NZC_FRAME_CFG_PILOT:   cfg_q.pilot <= rsp_data.cfg_pattern.pattern;
          NZC_FRAME_CFG_LENGTH: begin
            cfg_q.uw_len <= rsp_data.cfg_length.uw_len;
            cfg_q.payload_len <= rsp_data.cfg_length.payload_len;
            cfg_q.pilot_len <= rsp_data.cfg_length.pilot_len;
            cfg_q.pilot_spacing <= rsp_data.cfg_length.pilot_spacing;
            cfg_q.pilot_after_last <= rsp_data.cfg_length.pilot_after_last;
          end
          NZC_FRAME_CFG_THRESHOLD: begin
            cfg_q.search_thr <= rsp_data.cfg_threshold.search_thr;
            cfg_q.check_thr  <= rsp_data.cfg_threshold.check_thr;
            cfg_q.pilot_thr  <= rsp_data.cfg_threshold.pilot_thr;
            cfg_q.max_miss   <= rsp_data.cfg_threshold.max_miss;
            cfg_q.est_shift  <= rsp_data.cfg_threshold.est_shift;
            cfg_q.llr_frac   <= rsp_data.cfg_threshold.llr_frac;
            cfg_q.lock_snr   <= rsp_data.cfg_threshold.lock_snr;
          end
          NZC_FRAME_CFG_STAMP: begin
            cfg_q.step <= rsp_data.cfg_stamp.step;
            cfg_q.ts_offset <= rsp_data.cfg_stamp.ts_offset;
          end
          default: begin
          end
        endcase
      end
    end
  end

  // job start actions
  assign job_lost_q = job_q.ctx_lost || own_cfg_dbe_q || own_state_dbe_q;
  assign job_close_q = job_q.job.flags.close;
  assign sync_force_init = close_step && (job_q.fresh || job_lost_q);
  assign sync_force_search = close_step && (job_close_q || job_q.job.flags.disc);
  assign hist_zero = sync_force_init;
  assign count_clear = close_step && job_q.job.flags.disc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_suppress_q <= 1'b0;
    end else if (close_step) begin
      job_suppress_q <= job_lost_q;
    end
  end

  // carrier lock of the job, from its own SNR
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_acquire_q <= 1'b0;
    end else if (job_take) begin
      job_acquire_q <= $signed(snr_value) < $signed(cfg_q.lock_snr);
    end
  end

  // record fields of the job
  always_comb begin
    case (job_q.modulation)
      NZC_MOD_BPSK: bits_per_symbol = 2'd1;
      NZC_MOD_8PSK: bits_per_symbol = 2'd3;
      default: bits_per_symbol = 2'd2;
    endcase
  end

  always_comb begin
    job_flag_bits = '0;
    job_flag_bits[NZC_FLAG_DISC] = job_q.job.flags.disc;
    job_flag_bits[NZC_FLAG_LOS] = job_q.job.flags.los;
    job_flag_bits[NZC_FLAG_OVR] = job_q.job.flags.ovr;
    job_flag_bits[NZC_FLAG_OVERFLOW] = job_q.job.flags.overflow;
    job_flag_bits[NZC_FLAG_TIMING_UNLOCK] = !job_q.timing_lock;
    job_flag_bits[NZC_FLAG_ACQUIRE] = job_acquire_q;
  end

endmodule

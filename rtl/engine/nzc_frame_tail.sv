module nzc_frame_tail
  import nzc_pkg::*;
  import nzc_frame_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                close_step,
    input  logic                                sym_last_s1,
    input  logic            [NZC_CARRIER_W-1:0] job_carrier,
    input  logic                                job_fresh,
    input  logic                                job_los,
    input  logic                                job_disc,
    input  logic                                job_timing_lock,
    input  logic                                job_close_q,
    input  logic                                job_lost_q,
    input  logic                                job_suppress_q,
    input  logic                                own_state_dbe_q,
    input  logic                                prev_timing_lock_q,
    input  logic            [              1:0] sync_state,
    input  logic            [             15:0] cfg_lock_snr,
    input  logic                                step_slip,
    input  logic                                step_frame_loss,
    input  logic                                sample_eq_reset,
    input  logic                                save_pending_q,
    input  logic                                job_end_fire,
    input  logic            [             15:0] snr_value,
    input  logic            [              1:0] rot_sat,
    input  logic            [              1:0] llr_sat,
    input  logic                                scale_done,
    input  logic                                noise_var_sat,
    output logic                                tail_run_q,
    output logic                                tail_load_ready,
    output logic                                tail_estimate,
    output logic                                tail_free,
    output logic                                captured_q,
    output logic                                capture_wait,
    output logic                                capture_fire,
    output logic                                job_end_pending_q,
    output logic                                frame_regs_status_valid,
    output nzc_eng_status_t                     frame_regs_status,
    output logic            [    NZC_SAT_W-1:0] frame_regs_sat
);

  logic [NZC_FRAME_TAIL_W-1:0] tail_count_q;
  logic job_end_sent_q;
  logic frame_lock_q;
  logic [15:0] lock_snr_q;
  nzc_evt_t evt_q;

  // job tail: estimator update, JOB_END, capture
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_run_q <= 1'b0;
      tail_count_q <= '0;
      captured_q <= 1'b0;
      job_end_pending_q <= 1'b0;
      job_end_sent_q <= 1'b0;
    end else begin
      if (sym_last_s1 || (close_step && job_close_q)) begin
        tail_run_q <= 1'b1;
        tail_count_q <= job_close_q ? NZC_FRAME_TAIL_CAPTURE : '0;
        job_end_sent_q <= 1'b0;
        captured_q <= 1'b0;
      end else begin
        if (tail_run_q && tail_count_q != NZC_FRAME_TAIL_JOB_END) begin
          tail_count_q <= tail_count_q + 1'b1;
        end
        if (capture_fire) begin
          captured_q <= 1'b1;
        end
        if (tail_run_q && (job_end_sent_q || job_end_fire) && (captured_q || capture_fire)) begin
          tail_run_q <= 1'b0;
        end
      end
      if (tail_run_q && tail_count_q == NZC_FRAME_TAIL_JOB_END && !job_end_sent_q
          && !job_end_pending_q) begin
        job_end_pending_q <= 1'b1;
      end else if (job_end_fire) begin
        job_end_pending_q <= 1'b0;
        job_end_sent_q <= 1'b1;
      end
    end
  end

  assign tail_load_ready = !tail_run_q || tail_count_q >= NZC_FRAME_TAIL_LOAD;
  assign tail_estimate = tail_run_q && tail_count_q == NZC_FRAME_TAIL_ESTIMATE && !job_close_q
      && !job_suppress_q;
  assign tail_free = tail_run_q && tail_count_q >= NZC_FRAME_TAIL_CAPTURE;

  // one save register: a capture waits for the previous job's write-back
  assign capture_wait = tail_run_q && tail_count_q >= NZC_FRAME_TAIL_CAPTURE && !captured_q;
  assign capture_fire = capture_wait && !save_pending_q;

  // settings used after the next job's configuration has landed, kept per job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_lock_q <= 1'b0;
      lock_snr_q   <= '0;
    end else begin
      // taken at the earliest capture cycle, because a close job's capture can follow its JOB_END
      if (tail_run_q && tail_count_q == NZC_FRAME_TAIL_CAPTURE) begin
        frame_lock_q <= sync_state[1];
      end
      if (close_step) begin
        lock_snr_q <= cfg_lock_snr;
      end
    end
  end

  // status with the JOB_END
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_q <= '0;
    end else if (close_step) begin
      evt_q <= '0;
      evt_q.ctx_error <= job_lost_q;
      evt_q.los <= job_los;
      evt_q.timing_unlock <= !job_timing_lock && prev_timing_lock_q && !job_fresh
          && !own_state_dbe_q;
      evt_q.frame_loss <= (job_lost_q || job_disc) && sync_state != 2'd0 && !own_state_dbe_q;
    end else begin
      if (step_slip) begin
        evt_q.slip <= 1'b1;
      end
      if (step_frame_loss) begin
        evt_q.frame_loss <= 1'b1;
      end
      if (sample_eq_reset) begin
        evt_q.eq_reset <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_regs_status_valid <= 1'b0;
      frame_regs_status <= '0;
    end else begin
      frame_regs_status_valid <= job_end_fire;
      if (job_end_fire) begin
        frame_regs_status.carrier <= job_carrier;
        frame_regs_status.lock.timing_lock <= job_timing_lock;
        frame_regs_status.lock.carrier_lock <= $signed(snr_value) >= $signed(lock_snr_q);
        frame_regs_status.lock.frame_lock <= frame_lock_q;
        frame_regs_status.evt <= evt_q;
        frame_regs_status.snr <= snr_value;
      end
    end
  end

  // saturation count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_regs_sat <= '0;
    end else begin
      frame_regs_sat <= NZC_SAT_W'(rot_sat[0]) + NZC_SAT_W'(rot_sat[1]) + NZC_SAT_W'(llr_sat)
          + NZC_SAT_W'(scale_done && noise_var_sat);
    end
  end

endmodule

module nzc_timing
  import nzc_pkg::*;
  import nzc_ctx_word_pkg::*;
#(
    parameter bit NZC_HAS_OQPSK = 1'b1,
    parameter int unsigned LEAD_IDX_W = 12
) (
    input logic clk,
    input logic rst_n,

    // job queue and slot
    input  logic     engine_timing_fetch_valid,
    input  nzc_job_t engine_timing_fetch_job,
    output logic     timing_engine_fetch_done,
    input  logic     engine_timing_start,

    // token fields from the filter stage
    input nzc_mod_e mf_timing_modulation,
    input logic     mf_timing_ctx_lost,

    // lead fifo window
    output logic      [LEAD_IDX_W-1:0] timing_mf_index,
    input  nzc_cplx_t [           3:0] mf_timing_window,

    // context bank
    output logic         timing_ctx_req_valid,
    output nzc_ctx_req_t timing_ctx_req,
    input  logic         ctx_timing_req_ready,
    input  logic         ctx_timing_rsp_valid,
    // corrected data needs no sbe
    /* verilator lint_off UNUSEDSIGNAL */
    input  nzc_ctx_rsp_t ctx_timing_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    // timing error of derotated offset-qpsk samples
    input logic           carrier_timing_fb_valid,
    input nzc_timing_fb_t carrier_timing_fb,

    // stage stream
    output logic       timing_eq_valid,
    output nzc_stage_t timing_eq_sample,
    output nzc_token_t timing_eq_token,

    // resume index
    output logic          timing_buf_done_valid,
    output nzc_buf_done_t timing_buf_done,

    // write-back and statistics
    output logic                     timing_engine_saved_valid,
    output logic [NZC_CARRIER_W-1:0] timing_engine_saved_carrier,
    output logic [    NZC_SAT_W-1:0] timing_regs_sat
);

  localparam int unsigned CFG_WORDS = 2;
  localparam int unsigned STATE_WORDS = 3;
  localparam int unsigned SLOT_W = 10;
  localparam int unsigned TAIL_W = 6;
  localparam int unsigned TOKEN_CYCLE = 10;
  localparam int unsigned COPY_CYCLE = 48;
  localparam int unsigned FIRST_CYCLE = NZC_JOB_SWAP;
  localparam int unsigned LOCK_CYCLE = 16;
  localparam int unsigned MU_W = 30;
  localparam int unsigned STEP_W = NZC_STEP_W;
  localparam int unsigned LOOP_W = 32;
  localparam int unsigned ABS_W = NZC_SAMPLE_W + 2;
  localparam int unsigned SUM_AW = 26;
  localparam int unsigned DIFF_AW = 27;
  localparam int unsigned KW = 9;
  localparam int unsigned SHIFT_W = 6;
  localparam int unsigned TRACK_W = 3;

  typedef logic signed [NZC_SAMPLE_W-1:0] sample_t;
  typedef logic signed [LOOP_W-1:0] loop_t;
  typedef logic signed [LOOP_W:0] loop_sum_t;

  typedef struct packed {
    logic [STEP_W-1:0] step;
    logic [15:0] kp;
    logic [15:0] ki;
    logic [SHIFT_W-1:0] kp_shift;
    logic [SHIFT_W-1:0] ki_shift;
    logic [3:0] lock_shift;
    logic [3:0] unlock_shift;
    logic loop_enable;
  } loop_cfg_t;

  typedef enum logic [2:0] {
    NEXT_EMPTY,
    NEXT_LOAD,
    NEXT_PREP,
    NEXT_FULL,
    NEXT_USED
  } next_state_e;

  // prefetched set
  next_state_e next_state_q;
  nzc_job_t next_job_q;
  logic next_fresh_q;
  logic next_lost_q;
  logic next_bad_q;
  loop_cfg_t next_cfg_q;
  logic [TRACK_W-1:0] next_kp_track_q;
  logic [TRACK_W-1:0] next_ki_track_q;
  loop_t next_lim_q;
  logic [MU_W-1:0] next_mu_q;
  logic next_lock_q;
  loop_t next_integ_q;
  loop_t next_v_q;
  nzc_cplx_t next_centre_q;
  logic [STEP_W-1:0] next_step_q;
  logic [2:0] fetch_issued_q;
  logic [2:0] fetch_answered_q;
  logic [2:0] fetch_total;
  nzc_timing_ctx_word_t rsp_word;
  loop_t rsp_low;
  loop_t rsp_high;

  // slot
  logic in_slot_q;
  logic [SLOT_W-1:0] slot_q;
  logic tail_q;
  logic [TAIL_W-1:0] tail_cycle_q;
  logic slot_end;
  logic loop_copy;
  logic loop_capture;
  logic [NZC_CARRIER_W-1:0] job_carrier_q;
  logic [NZC_BUF_IDX_W-1:0] job_resume_q;
  logic job_close_q;

  // active loop set
  loop_cfg_t cfg_q;
  loop_t lim_q;
  nzc_mod_e loop_modulation_q;
  logic [NZC_CARRIER_W-1:0] loop_carrier_q;
  logic loop_close_q;
  logic loop_owes_q;

  // interpolator control
  logic run;
  logic [KW-1:0] out_index_q;
  logic [MU_W-1:0] mu_q;
  logic [LEAD_IDX_W-1:0] base_q;
  logic [STEP_W-1:0] position_sum;

  // interpolator and stream
  logic interp_valid;
  logic [1:0] interp_tag;
  nzc_cplx_t interp_sample;
  logic [1:0] interp_sat;
  nzc_token_t token_q;
  logic token_pending_q;

  // timing loop
  nzc_cplx_t centre_q;
  logic [STEP_W-1:0] step_q;
  loop_t integ_q;
  loop_t v_q;
  logic error_hit;

  // lock detector
  logic magnitude_valid;
  logic magnitude_centre;
  logic [NZC_SAMPLE_W-1:0] magnitude_value;
  logic l1_valid_q;
  logic [ABS_W-1:0] l1_abs_q;
  logic [SUM_AW-1:0] lock_sum_q;
  logic signed [DIFF_AW-1:0] lock_diff_q;
  logic [SUM_AW-1:0] lock_threshold_q;
  logic lock_q;
  logic oqpsk_job;
  logic fb_accept;
  logic fb_metric_valid_q;
  logic signed [NZC_TIMING_METRIC_W-1:0] fb_metric_q;

  // write-back
  logic save_pending_q;
  logic [1:0] save_word_q;
  logic [NZC_CARRIER_W-1:0] save_carrier_q;
  nzc_timing_ctx_word_t save_data_q[STATE_WORDS];
  logic req_free;
  logic fetch_want;

  function automatic loop_t clamp_loop(input loop_sum_t value, input loop_t limit);
    if (value > loop_sum_t'(limit)) begin
      return limit;
    end else if (value < -loop_sum_t'(limit)) begin
      return -limit;
    end
    return loop_t'(value);
  endfunction

  assign fetch_total = next_fresh_q ? 3'(CFG_WORDS) : 3'(CFG_WORDS + STATE_WORDS);
  assign rsp_word = nzc_timing_ctx_word_t'(ctx_timing_rsp.rdata);
  assign rsp_low = loop_t'(rsp_word.state_filter.integral);
  assign rsp_high = loop_t'(rsp_word.state_filter.v);

  // prefetch into the second set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_state_q <= NEXT_EMPTY;
      next_job_q <= '0;
      next_fresh_q <= 1'b0;
      next_lost_q <= 1'b0;
      next_bad_q <= 1'b0;
      fetch_answered_q <= '0;
    end else begin
      unique case (next_state_q)
        NEXT_EMPTY: begin
          if (engine_timing_fetch_valid) begin
            next_state_q <= NEXT_LOAD;
            next_job_q <= engine_timing_fetch_job;
            next_fresh_q <= engine_timing_fetch_job.flags.epoch |
                engine_timing_fetch_job.flags.ctx_reset;
            next_lost_q <= 1'b0;
            next_bad_q <= 1'b0;
            fetch_answered_q <= '0;
          end
        end
        NEXT_LOAD: begin
          if (ctx_timing_rsp_valid) begin
            fetch_answered_q <= fetch_answered_q + 3'd1;
            if (ctx_timing_rsp.dbe) begin
              next_lost_q <= 1'b1;
              if (fetch_answered_q >= 3'(CFG_WORDS)) begin
                next_bad_q <= 1'b1;
              end
            end
            if (fetch_answered_q + 3'd1 == fetch_total) begin
              next_state_q <= NEXT_PREP;
            end
          end
        end
        NEXT_PREP: next_state_q <= NEXT_FULL;
        NEXT_FULL: begin
          if (engine_timing_start) begin
            next_state_q <= NEXT_USED;
          end
        end
        NEXT_USED: begin
          if (loop_copy) begin
            next_state_q <= NEXT_EMPTY;
          end
        end
        default:   next_state_q <= NEXT_EMPTY;
      endcase
    end
  end

  // prefetched words, initial state on fresh or a state error
  always_ff @(posedge clk) begin
    if (next_state_q == NEXT_EMPTY) begin
      next_mu_q <= '0;
      next_lock_q <= 1'b0;
      next_integ_q <= '0;
      next_v_q <= '0;
      next_centre_q <= '0;
    end else if (next_state_q == NEXT_LOAD && ctx_timing_rsp_valid) begin
      unique case (fetch_answered_q)
        3'd0: begin
          next_cfg_q.step <= rsp_word.cfg_loop.step;
          next_cfg_q.kp <= rsp_word.cfg_loop.kp;
          next_cfg_q.ki <= rsp_word.cfg_loop.ki;
          next_lim_q <= loop_t'(rsp_word.cfg_loop.step >> 6);
        end
        3'd1: begin
          next_cfg_q.kp_shift <= SHIFT_W'(rsp_word.cfg_shift.kp_shift);
          next_cfg_q.ki_shift <= SHIFT_W'(rsp_word.cfg_shift.ki_shift);
          next_kp_track_q <= rsp_word.cfg_shift.kp_track;
          next_ki_track_q <= rsp_word.cfg_shift.ki_track;
          next_cfg_q.lock_shift <= rsp_word.cfg_shift.lock_shift;
          next_cfg_q.unlock_shift <= rsp_word.cfg_shift.unlock_shift;
          next_cfg_q.loop_enable <= rsp_word.cfg_shift.loop_enable;
        end
        3'd2: begin
          next_mu_q   <= rsp_word.state_phase.mu;
          next_lock_q <= rsp_word.state_phase.lock;
        end
        3'd3: begin
          next_integ_q <= clamp_loop(loop_sum_t'(rsp_low), next_lim_q);
          next_v_q <= clamp_loop(loop_sum_t'(rsp_high), next_lim_q);
        end
        3'd4: begin
          next_centre_q <= rsp_word.state_centre.centre;
        end
        default: ;
      endcase
    end else if (next_state_q == NEXT_PREP) begin
      if (next_bad_q) begin
        next_mu_q <= '0;
        next_lock_q <= 1'b0;
        next_integ_q <= '0;
        next_centre_q <= '0;
      end

      // tracking gains for a job that starts locked
      if (next_lock_q && !next_bad_q) begin
        next_cfg_q.kp_shift <= next_cfg_q.kp_shift + SHIFT_W'(next_kp_track_q);
        next_cfg_q.ki_shift <= next_cfg_q.ki_shift + SHIFT_W'(next_ki_track_q);
      end

      next_step_q <= next_cfg_q.step + (next_bad_q ? '0 : STEP_W'(next_v_q));
      if (next_bad_q) begin
        next_v_q <= '0;
      end
    end
  end

  assign timing_engine_fetch_done = next_state_q == NEXT_FULL;

  // slot and tail counters
  assign slot_end = in_slot_q && slot_q == SLOT_W'(NZC_JOB_CYCLES - 1);
  assign loop_copy = in_slot_q && slot_q == SLOT_W'(COPY_CYCLE);
  assign loop_capture = tail_q && tail_cycle_q == TAIL_W'(COPY_CYCLE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_slot_q <= 1'b0;
      slot_q <= '0;
      tail_q <= 1'b0;
      tail_cycle_q <= '0;
      job_carrier_q <= '0;
      job_resume_q <= '0;
      job_close_q <= 1'b1;
    end else begin
      if (engine_timing_start) begin
        in_slot_q <= 1'b1;
        slot_q <= SLOT_W'(1);
        job_carrier_q <= next_job_q.carrier;
        job_resume_q <= next_job_q.resume;
        job_close_q <= next_job_q.flags.close;
      end else if (slot_end) begin
        in_slot_q <= 1'b0;
      end else if (in_slot_q) begin
        slot_q <= slot_q + 1'b1;
      end
      if (slot_end) begin
        tail_q <= 1'b1;
        tail_cycle_q <= '0;
      end else if (loop_capture) begin
        tail_q <= 1'b0;
      end else if (tail_q) begin
        tail_cycle_q <= tail_cycle_q + 1'b1;
      end
    end
  end

  // token, sent in slot cycle 10
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_q <= '0;
      token_pending_q <= 1'b0;
    end else if (engine_timing_start) begin
      token_q.job <= next_job_q;
      token_q.modulation <= mf_timing_modulation;
      token_q.fresh <= next_fresh_q;
      token_q.ctx_lost <= next_lost_q | mf_timing_ctx_lost;
      token_q.timing_lock <= next_lock_q & ~next_fresh_q & ~next_bad_q;
      token_pending_q <= 1'b1;
    end else if (in_slot_q && slot_q == SLOT_W'(TOKEN_CYCLE - 1)) begin
      token_pending_q <= 1'b0;
    end
  end

  // loop set at slot cycle 48, after the old state is captured
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_owes_q <= 1'b0;
      loop_close_q <= 1'b1;
      loop_carrier_q <= '0;
      loop_modulation_q <= NZC_MOD_BPSK;
    end else if (loop_copy) begin
      loop_owes_q <= 1'b1;
      loop_close_q <= job_close_q;
      loop_carrier_q <= job_carrier_q;
      loop_modulation_q <= token_q.modulation;
    end else if (loop_capture) begin
      loop_owes_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (loop_copy) begin
      cfg_q <= next_cfg_q;
      lim_q <= next_lim_q;
    end
  end

  // position: n advances by sum[31:30], mu keeps sum[29:0]
  assign run = in_slot_q && !job_close_q && slot_q >= SLOT_W'(FIRST_CYCLE);
  assign position_sum = {2'b00, mu_q} + step_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_index_q <= '0;
      base_q <= '0;
      mu_q <= '0;
    end else if (engine_timing_start) begin
      out_index_q <= '0;
      base_q <= '0;
    end else if (loop_copy) begin
      mu_q <= next_mu_q;
    end else if (run) begin
      out_index_q <= out_index_q + 1'b1;
      base_q <= base_q + LEAD_IDX_W'(position_sum[STEP_W-1:MU_W]);
      mu_q <= position_sum[MU_W-1:0];
    end
  end

  assign timing_mf_index = base_q;

  nzc_timing_interp #(
      .TAG_W(2)
  ) u_interp (
      .clk                 (clk),
      .rst_n               (rst_n),
      .timing_interp_valid (run),
      .timing_interp_tag   ({out_index_q == KW'(NZC_JOB_OUTPUTS - 1), out_index_q[0]}),
      .timing_interp_window(mf_timing_window),
      .timing_interp_mu    (mu_q[MU_W-1-:16]),
      .interp_timing_valid (interp_valid),
      .interp_timing_tag   (interp_tag),
      .interp_timing_sample(interp_sample),
      .interp_timing_sat   (interp_sat)
  );

  // stage stream: token or sample
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timing_eq_valid  <= 1'b0;
      timing_eq_sample <= '0;
    end else begin
      timing_eq_valid <= 1'b0;
      if (token_pending_q && in_slot_q && slot_q == SLOT_W'(TOKEN_CYCLE - 1)) begin
        timing_eq_valid <= 1'b1;
        timing_eq_sample.tok <= 1'b1;
        timing_eq_sample.last <= token_q.job.flags.close;
        timing_eq_sample.sym <= 1'b0;
        timing_eq_sample.data <= '0;
      end else if (interp_valid) begin
        timing_eq_valid <= 1'b1;
        timing_eq_sample.tok <= 1'b0;
        timing_eq_sample.last <= interp_tag[1];
        timing_eq_sample.sym <= interp_tag[0];
        timing_eq_sample.data <= interp_sample;
      end
    end
  end

  assign timing_eq_token = token_q;

  nzc_timing_loop #(
      .NZC_HAS_OQPSK(NZC_HAS_OQPSK)
  ) u_loop (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .timing_loop_valid       (timing_eq_valid && !timing_eq_sample.tok),
      .timing_loop_centre      (timing_eq_sample.sym),
      .timing_loop_sample      (timing_eq_sample.data),
      .timing_loop_copy        (loop_copy),
      .timing_loop_next_centre (next_centre_q),
      .timing_loop_next_integ  (next_integ_q),
      .timing_loop_next_v      (next_v_q),
      .timing_loop_next_step   (next_step_q),
      .timing_loop_step        (cfg_q.step),
      .timing_loop_kp          (cfg_q.kp),
      .timing_loop_ki          (cfg_q.ki),
      .timing_loop_kp_shift    (cfg_q.kp_shift),
      .timing_loop_ki_shift    (cfg_q.ki_shift),
      .timing_loop_enable      (cfg_q.loop_enable),
      .timing_loop_limit       (lim_q),
      .timing_loop_oqpsk       (loop_modulation_q == NZC_MOD_OQPSK),
      .carrier_timing_err_valid(fb_accept),
      .carrier_timing_err      (carrier_timing_fb.err),
      .loop_timing_step        (step_q),
      .loop_timing_integ       (integ_q),
      .loop_timing_v           (v_q),
      .loop_timing_centre      (centre_q),
      .loop_timing_hit         (error_hit)
  );

  // offset-qpsk feedback of nzc_carrier, taken only for the job the loop holds
  assign oqpsk_job = NZC_HAS_OQPSK && loop_modulation_q == NZC_MOD_OQPSK;
  assign fb_accept = carrier_timing_fb_valid && oqpsk_job && loop_owes_q && !loop_close_q
      && carrier_timing_fb.carrier == loop_carrier_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fb_metric_valid_q <= 1'b0;
    end else begin
      fb_metric_valid_q <= fb_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (fb_accept) begin
      fb_metric_q <= carrier_timing_fb.metric;
    end
  end

  // lock detector over the job's outputs, on offset qpsk with the carrier's metric
  nzc_timing_magnitude u_magnitude (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .timing_magnitude_valid (timing_eq_valid && !timing_eq_sample.tok),
      .timing_magnitude_centre(timing_eq_sample.sym),
      .timing_magnitude_sample(timing_eq_sample.data),
      .magnitude_timing_valid (magnitude_valid),
      .magnitude_timing_centre(magnitude_centre),
      .magnitude_timing_value (magnitude_value)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1_valid_q <= 1'b0;
    end else begin
      l1_valid_q <= timing_eq_valid && !timing_eq_sample.tok;
    end
  end

  // rail sum of the offset-qpsk S
  always_ff @(posedge clk) begin
    l1_abs_q <= ABS_W'(timing_eq_sample.data.re[NZC_SAMPLE_W-1] ?
                      -(ABS_W'(timing_eq_sample.data.re)) : ABS_W'(timing_eq_sample.data.re)) +
        ABS_W'(timing_eq_sample.data.im[NZC_SAMPLE_W-1] ?
              -(ABS_W'(timing_eq_sample.data.im)) : ABS_W'(timing_eq_sample.data.im));
  end

  // the magnitude arrives by tail cycle 13, ahead of the threshold in cycle 15
  always_ff @(posedge clk) begin
    if (loop_copy) begin
      lock_sum_q  <= '0;
      lock_diff_q <= '0;
    end else if (oqpsk_job) begin
      if (l1_valid_q) begin
        lock_sum_q <= lock_sum_q + SUM_AW'(l1_abs_q);
      end
      if (fb_metric_valid_q) begin
        lock_diff_q <= lock_diff_q + DIFF_AW'(fb_metric_q);
      end
    end else if (magnitude_valid) begin
      lock_sum_q <= lock_sum_q + SUM_AW'(magnitude_value);
      lock_diff_q <= magnitude_centre ? lock_diff_q + DIFF_AW'(magnitude_value) :
          lock_diff_q - DIFF_AW'(magnitude_value);
    end
    if (tail_q && tail_cycle_q == TAIL_W'(LOCK_CYCLE - 1)) begin
      lock_threshold_q <= lock_sum_q >> (lock_q ? cfg_q.unlock_shift : cfg_q.lock_shift);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_q <= 1'b0;
    end else if (loop_copy) begin
      lock_q <= next_lock_q;
    end else if (tail_q && tail_cycle_q == TAIL_W'(LOCK_CYCLE) && loop_owes_q && !loop_close_q) begin
      lock_q <= lock_diff_q > $signed({1'b0, lock_threshold_q});
    end
  end

  // resume index at the end of the interpolation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timing_buf_done_valid <= 1'b0;
      timing_buf_done <= '0;
    end else begin
      timing_buf_done_valid <= tail_q && tail_cycle_q == '0;
      if (tail_q && tail_cycle_q == '0) begin
        timing_buf_done.carrier <= job_carrier_q;
        timing_buf_done.resume <= job_close_q ? job_resume_q :
            job_resume_q + NZC_BUF_IDX_W'(base_q);
      end
    end
  end

  // write-back of the old carrier's loop state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      save_pending_q <= 1'b0;
      save_word_q <= '0;
      save_carrier_q <= '0;
    end else if (loop_capture && loop_owes_q && !loop_close_q) begin
      save_pending_q <= 1'b1;
      save_word_q <= '0;
      save_carrier_q <= loop_carrier_q;
    end else if (save_pending_q && req_free) begin
      save_word_q <= save_word_q + 1'b1;
      if (save_word_q == 2'(STATE_WORDS - 1)) begin
        save_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (loop_capture) begin
      save_data_q[0].state_phase  <= '{lock: lock_q, mu: mu_q, default: '0};
      save_data_q[1].state_filter <= '{v: v_q, integral: integ_q};
      save_data_q[2].state_centre <= '{centre: centre_q, default: '0};
    end
  end

  // context port, saves first
  assign req_free   = !timing_ctx_req_valid || ctx_timing_req_ready;
  assign fetch_want = next_state_q == NEXT_LOAD && fetch_issued_q < fetch_total;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timing_ctx_req_valid <= 1'b0;
      timing_ctx_req <= '0;
      fetch_issued_q <= '0;
    end else begin
      if (next_state_q == NEXT_EMPTY) begin
        fetch_issued_q <= '0;
      end
      if (req_free) begin
        timing_ctx_req_valid <= save_pending_q || fetch_want;
        if (save_pending_q) begin
          timing_ctx_req.write <= 1'b1;
          timing_ctx_req.carrier <= save_carrier_q;
          timing_ctx_req.region <= NZC_CTX_STATE;
          timing_ctx_req.word <= NZC_CTX_WORD_IDX_W'(save_word_q);
          timing_ctx_req.wdata <= NZC_CTX_WORD_W'(save_data_q[save_word_q]);
        end else if (fetch_want) begin
          fetch_issued_q <= fetch_issued_q + 3'd1;
          timing_ctx_req.write <= 1'b0;
          timing_ctx_req.carrier <= next_job_q.carrier;
          timing_ctx_req.wdata <= '0;
          if (fetch_issued_q < 3'(CFG_WORDS)) begin
            timing_ctx_req.region <= NZC_CTX_CFG;
            timing_ctx_req.word   <= NZC_CTX_WORD_IDX_W'(fetch_issued_q);
          end else begin
            timing_ctx_req.region <= NZC_CTX_STATE;
            timing_ctx_req.word   <= NZC_CTX_WORD_IDX_W'(fetch_issued_q - 3'(CFG_WORDS));
          end
        end
      end
    end
  end

  // saved: last write accepted, or capture of a close job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timing_engine_saved_valid   <= 1'b0;
      timing_engine_saved_carrier <= '0;
    end else begin
      timing_engine_saved_valid <= 1'b0;
      if (timing_ctx_req_valid && ctx_timing_req_ready && timing_ctx_req.write &&
          timing_ctx_req.word == NZC_CTX_WORD_IDX_W'(STATE_WORDS - 1)) begin
        timing_engine_saved_valid   <= 1'b1;
        timing_engine_saved_carrier <= timing_ctx_req.carrier;
      end else if (loop_capture && loop_owes_q && loop_close_q) begin
        timing_engine_saved_valid   <= 1'b1;
        timing_engine_saved_carrier <= loop_carrier_q;
      end
    end
  end

  // saturation count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timing_regs_sat <= '0;
    end else begin
      timing_regs_sat <= NZC_SAT_W'($countones(interp_sat & {2{interp_valid}})) +
          NZC_SAT_W'(error_hit);
    end
  end

endmodule

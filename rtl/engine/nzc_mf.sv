module nzc_mf
  import nzc_pkg::*;
  import nzc_ctx_word_pkg::*;
#(
    parameter int unsigned LEAD_IDX_W = 12
) (
    input logic clk,
    input logic rst_n,

    // job queue and slot
    input  logic     engine_mf_fetch_valid,
    // only carrier, resume and flags are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  nzc_job_t engine_mf_fetch_job,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     mf_engine_fetch_done,
    input  logic     engine_mf_start,

    // token fields of the prefetched job
    output nzc_mod_e mf_timing_modulation,
    output logic     mf_timing_ctx_lost,

    // sample buffer
    output logic                             mf_buf_rd_valid,
    output nzc_buf_rd_t                      mf_buf_rd,
    input  logic                             buf_mf_rd_valid,
    input  logic        [NZC_BUF_DATA_W-1:0] buf_mf_rd_data,

    // context bank
    output logic         mf_ctx_req_valid,
    output nzc_ctx_req_t mf_ctx_req,
    input  logic         ctx_mf_req_ready,
    input  logic         ctx_mf_rsp_valid,
    // corrected data needs no sbe
    /* verilator lint_off UNUSEDSIGNAL */
    input  nzc_ctx_rsp_t ctx_mf_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    // lead fifo window
    input  logic      [LEAD_IDX_W-1:0] timing_mf_index,
    output nzc_cplx_t [           3:0] mf_timing_window,
    output logic      [LEAD_IDX_W-1:0] mf_timing_count,

    // write-back and statistics
    output logic                     mf_engine_saved_valid,
    output logic [NZC_CARRIER_W-1:0] mf_engine_saved_carrier,
    output logic [    NZC_SAT_W-1:0] mf_regs_sat
);

  localparam int unsigned COEFS = 21;
  localparam int unsigned CFG_WORDS = 8;
  localparam int unsigned COEF_WORDS = 6;
  localparam int unsigned LEAD_DEPTH = 32;
  localparam int unsigned LEAD_PTR_W = 5;
  localparam int unsigned STAGE_WORDS = 3;
  localparam int unsigned STAGE_SAMPLES = STAGE_WORDS * NZC_BUF_WORD_SAMPLES;
  localparam int unsigned JOB_WORDS = 138;
  localparam int unsigned LAST_READ_CYCLE = NZC_JOB_CYCLES - 4;
  localparam int unsigned AGC_COPY_CYCLE = 16;
  localparam int unsigned GAIN_W = 16;
  localparam int unsigned POWER_W = 32;
  localparam int unsigned SLOT_W = 10;
  localparam int unsigned TAIL_W = 5;
  localparam int unsigned IDX_W = LEAD_IDX_W;

  typedef logic signed [NZC_SAMPLE_W-1:0] sample_t;
  typedef logic signed [IDX_W-1:0] idx_t;

  typedef enum logic [1:0] {
    NEXT_EMPTY,
    NEXT_LOAD,
    NEXT_FULL,
    NEXT_USED
  } next_state_e;

  // prefetched set
  next_state_e next_state_q;
  logic [NZC_CARRIER_W-1:0] next_carrier_q;
  logic [NZC_BUF_IDX_W-1:0] next_resume_q;
  logic next_close_q;
  logic next_fresh_q;
  nzc_mod_e next_modulation_q;
  logic next_lost_q;
  logic next_los_q;
  logic next_coarse_q;
  logic next_agc_enable_q;
  logic [3:0] next_agc_step_shift_q;
  logic [POWER_W-1:0] next_agc_target_q;
  logic [POWER_W-1:0] next_tol_q;
  logic [GAIN_W-1:0] next_gain_q;
  logic [COEFS-1:0][NZC_SAMPLE_W-1:0] next_coef_q;
  logic [3:0] fetch_issued_q;
  logic [3:0] fetch_answered_q;
  logic [3:0] fetch_total;
  nzc_mf_ctx_word_t rsp_word;
  nzc_mf_state_gain_t save_word;

  // slot
  logic in_slot_q;
  logic [SLOT_W-1:0] slot_q;
  logic tail_q;
  logic [TAIL_W-1:0] tail_cycle_q;
  logic slot_end;
  logic agc_copy;
  logic agc_capture;

  // active job
  logic [NZC_CARRIER_W-1:0] job_carrier_q;
  logic job_close_q;
  logic [COEFS-1:0][NZC_SAMPLE_W-1:0] coef_q;

  // agc set owner
  logic [NZC_CARRIER_W-1:0] agc_carrier_q;
  logic agc_close_q;
  logic agc_owes_q;

  // buffer reads
  logic [1:0] rd_gap_q;
  logic [7:0] rd_words_q;
  logic [NZC_BUF_ADDR_W-1:0] rd_addr_q;
  logic [NZC_BUF_RD_LATENCY-1:0] rd_flight_q;
  logic [1:0] rd_inflight;
  logic rd_issue;

  // input staging
  nzc_cplx_t [NZC_BUF_WORD_SAMPLES-1:0] stage_q[STAGE_WORDS];
  logic [1:0] stage_wr_q;
  logic [4:0] stage_rd_q;
  logic [4:0] staged_q;
  logic [4:0] staged_d;
  nzc_cplx_t [1:0] stage_pair;
  idx_t pair_index_q;
  idx_t first_index;
  // the word address drops the low bits of the history start
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NZC_BUF_IDX_W-1:0] history_start;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NZC_BUF_IDX_W-1:0] first_offset;

  // filter
  logic run_q;
  logic push;
  logic fir_valid;
  idx_t fir_index;
  nzc_cplx_t [1:0] fir_sample;
  logic [3:0] fir_sat;

  // agc and lead fifo
  logic [GAIN_W-1:0] gain_q;
  nzc_cplx_t lead_q[LEAD_DEPTH];
  logic [IDX_W-1:0] lead_count_q;
  logic write_en;
  logic write_lane0;
  idx_t write_index;
  nzc_cplx_t [1:0] write_sample;
  logic [NZC_SAT_W-1:0] write_sat;

  // write-back
  logic save_pending_q;
  logic [GAIN_W-1:0] save_gain_q;
  logic [NZC_CARRIER_W-1:0] save_carrier_q;
  logic req_free;
  logic fetch_want;

  assign fetch_total = next_fresh_q ? 4'(CFG_WORDS) : 4'(CFG_WORDS + 1);

  // prefetch into the second set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_state_q <= NEXT_EMPTY;
      next_carrier_q <= '0;
      next_resume_q <= '0;
      next_close_q <= 1'b0;
      next_fresh_q <= 1'b0;
      next_lost_q <= 1'b0;
      next_los_q <= 1'b0;
      next_coarse_q <= 1'b0;
      fetch_answered_q <= '0;
    end else begin
      unique case (next_state_q)
        NEXT_EMPTY: begin
          if (engine_mf_fetch_valid) begin
            next_state_q <= NEXT_LOAD;
            next_carrier_q <= engine_mf_fetch_job.carrier;
            next_resume_q <= engine_mf_fetch_job.resume;
            next_close_q <= engine_mf_fetch_job.flags.close;
            next_fresh_q <= engine_mf_fetch_job.flags.epoch | engine_mf_fetch_job.flags.ctx_reset;
            next_lost_q <= 1'b0;
            next_los_q <= engine_mf_fetch_job.flags.los;
            next_coarse_q <= engine_mf_fetch_job.flags.epoch | engine_mf_fetch_job.flags.ctx_reset;
            fetch_answered_q <= '0;
          end
        end
        NEXT_LOAD: begin
          if (ctx_mf_rsp_valid) begin
            fetch_answered_q <= fetch_answered_q + 4'd1;
            if (ctx_mf_rsp.dbe) begin
              next_lost_q <= 1'b1;
            end
            // a state word lost to a double-bit error leaves the initial gain
            if (fetch_answered_q == 4'(CFG_WORDS) && ctx_mf_rsp.dbe) begin
              next_coarse_q <= 1'b1;
            end
            if (fetch_answered_q + 4'd1 == fetch_total) begin
              next_state_q <= NEXT_FULL;
            end
          end
        end
        NEXT_FULL: begin
          if (engine_mf_start) begin
            next_state_q <= NEXT_USED;
          end
        end
        NEXT_USED: begin
          if (agc_copy) begin
            next_state_q <= NEXT_EMPTY;
          end
        end
        default: next_state_q <= NEXT_EMPTY;
      endcase
    end
  end

  // prefetched data words
  assign rsp_word = nzc_mf_ctx_word_t'(ctx_mf_rsp.rdata);

  always_ff @(posedge clk) begin
    if (next_state_q == NEXT_LOAD && ctx_mf_rsp_valid) begin
      if (fetch_answered_q == 4'd0) begin
        next_modulation_q <= rsp_word.cfg_job.modulation;
      end
      if (fetch_answered_q == 4'd1) begin
        next_agc_target_q <= rsp_word.cfg_agc.agc_target;
        next_agc_step_shift_q <= rsp_word.cfg_agc.agc_step_shift;
        next_agc_enable_q <= rsp_word.cfg_agc.agc_enable;
        next_tol_q <= rsp_word.cfg_agc.agc_target >> rsp_word.cfg_agc.agc_tol_shift;
        next_gain_q <= rsp_word.cfg_agc.agc_init_gain;
      end
      for (int word = 0; word < COEF_WORDS - 1; word++) begin
        if (fetch_answered_q == 4'(word + 2)) begin
          for (int part = 0; part < NZC_CTX_WORD_COEFS; part++) begin
            next_coef_q[NZC_CTX_WORD_COEFS*word+part] <= rsp_word.cfg_coef.coef[part];
          end
        end
      end
      if (fetch_answered_q == 4'(COEF_WORDS + 1)) begin
        next_coef_q[COEFS-1] <= rsp_word.cfg_centre.coef;
      end
      // a state word with a double-bit error leaves the initial gain
      if (fetch_answered_q == 4'(CFG_WORDS) && !ctx_mf_rsp.dbe && next_agc_enable_q) begin
        next_gain_q <= rsp_word.state_gain.gain;
      end
    end
  end

  assign mf_engine_fetch_done = next_state_q == NEXT_FULL;
  assign mf_timing_modulation = next_modulation_q;
  assign mf_timing_ctx_lost = next_lost_q;

  // slot and tail counters
  assign slot_end = in_slot_q && slot_q == SLOT_W'(NZC_JOB_CYCLES - 1);
  assign agc_copy = in_slot_q && slot_q == SLOT_W'(AGC_COPY_CYCLE);
  assign agc_capture = tail_q && tail_cycle_q == TAIL_W'(AGC_COPY_CYCLE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_slot_q <= 1'b0;
      slot_q <= '0;
      tail_q <= 1'b0;
      tail_cycle_q <= '0;
    end else begin
      if (engine_mf_start) begin
        in_slot_q <= 1'b1;
        slot_q <= SLOT_W'(1);
      end else if (slot_end) begin
        in_slot_q <= 1'b0;
      end else if (in_slot_q) begin
        slot_q <= slot_q + 1'b1;
      end
      if (slot_end) begin
        tail_q <= 1'b1;
        tail_cycle_q <= '0;
      end else if (agc_capture) begin
        tail_q <= 1'b0;
      end else if (tail_q) begin
        tail_cycle_q <= tail_cycle_q + 1'b1;
      end
    end
  end

  // job and coefficients at slot cycle 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_carrier_q <= '0;
      job_close_q   <= 1'b1;
    end else if (engine_mf_start) begin
      job_carrier_q <= next_carrier_q;
      job_close_q   <= next_close_q;
    end
  end

  always_ff @(posedge clk) begin
    if (engine_mf_start) begin
      coef_q <= next_coef_q;
    end
  end

  // agc set at slot cycle 16, after the old gain is captured
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agc_owes_q <= 1'b0;
      agc_close_q <= 1'b1;
      agc_carrier_q <= '0;
    end else if (agc_copy) begin
      agc_owes_q <= 1'b1;
      agc_close_q <= next_close_q;
      agc_carrier_q <= next_carrier_q;
    end else if (agc_capture) begin
      agc_owes_q <= 1'b0;
    end
  end

  // buffer reads, never inside the last four cycles so none crosses a job
  assign rd_inflight = 2'(rd_flight_q[0]) + 2'(rd_flight_q[1]) + 2'(rd_flight_q[2]);
  assign rd_issue = in_slot_q && !job_close_q && !engine_mf_start &&
      slot_q < SLOT_W'(LAST_READ_CYCLE) && rd_words_q < 8'(JOB_WORDS) && rd_gap_q == 2'd3 &&
      (7'(staged_q) + 7'(rd_inflight) * 7'd8 + 7'd8) <= 7'(STAGE_SAMPLES);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_gap_q <= 2'd3;
      rd_words_q <= '0;
      rd_addr_q <= '0;
      rd_flight_q <= '0;
    end else begin
      rd_flight_q <= {rd_flight_q[NZC_BUF_RD_LATENCY-2:0], rd_issue};
      if (rd_issue) begin
        rd_gap_q <= '0;
      end else if (rd_gap_q != 2'd3) begin
        rd_gap_q <= rd_gap_q + 1'b1;
      end
      if (engine_mf_start) begin
        rd_words_q <= '0;
        rd_addr_q  <= history_start[NZC_BUF_IDX_W-1:3];
      end else if (rd_issue) begin
        rd_words_q <= rd_words_q + 1'b1;
        rd_addr_q  <= rd_addr_q + 1'b1;
      end
    end
  end

  assign mf_buf_rd_valid = rd_issue;
  assign mf_buf_rd.carrier = job_carrier_q;
  assign mf_buf_rd.addr = rd_addr_q;

  // input staging, three words
  assign push = run_q && staged_q >= 5'd2 && !engine_mf_start;
  assign stage_pair[0] = stage_q[stage_rd_q[4:3]][stage_rd_q[2:0]];
  assign stage_pair[1] = stage_q[stage_rd_q[4:3]][stage_rd_q[2:0]+3'd1];

  always_comb begin
    staged_d = staged_q;
    if (push) begin
      staged_d = staged_d - 5'd2;
    end
    if (buf_mf_rd_valid) begin
      staged_d = staged_d + 5'd8;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_wr_q <= '0;
      stage_rd_q <= '0;
      staged_q   <= '0;
    end else if (engine_mf_start) begin
      stage_wr_q <= '0;
      stage_rd_q <= '0;
      staged_q   <= '0;
    end else begin
      staged_q <= staged_d;
      if (buf_mf_rd_valid) begin
        stage_wr_q <= stage_wr_q == 2'(STAGE_WORDS - 1) ? '0 : stage_wr_q + 1'b1;
      end
      if (push) begin
        stage_rd_q <= stage_rd_q == 5'(STAGE_SAMPLES - 2) ? '0 : stage_rd_q + 5'd2;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (buf_mf_rd_valid) begin
      stage_q[stage_wr_q] <= buf_mf_rd_data;
    end
  end

  // filtered index of lane 0 of the next pair, negative before y[r-1]
  assign history_start = next_resume_q - NZC_BUF_IDX_W'(NZC_HISTORY);
  assign first_offset = next_resume_q - NZC_BUF_IDX_W'(1) - {history_start[NZC_BUF_IDX_W-1:3], 3'b000};
  assign first_index = -idx_t'(first_offset);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_index_q <= '0;
    end else if (engine_mf_start) begin
      pair_index_q <= first_index;
    end else if (push) begin
      pair_index_q <= pair_index_q + idx_t'(2);
    end
  end

  // filter runs while the lead fifo can take two more samples
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= in_slot_q && !job_close_q &&
          (13'(lead_count_q) + (run_q ? 13'd2 : 13'd0) + 13'd2) <=
          (13'(timing_mf_index) + 13'(LEAD_DEPTH));
    end
  end

  nzc_mf_fir #(
      .TAG_W(IDX_W),
      .COEFS(COEFS)
  ) u_fir (
      .clk          (clk),
      .rst_n        (rst_n),
      .mf_fir_flush (engine_mf_start),
      .mf_fir_run   (run_q),
      .mf_fir_push  (push),
      .mf_fir_pair  (stage_pair),
      .mf_fir_tag   (pair_index_q),
      .mf_fir_coef  (coef_q),
      .fir_mf_valid (fir_valid),
      .fir_mf_tag   (fir_index),
      .fir_mf_sample(fir_sample),
      .fir_mf_sat   (fir_sat)
  );

  nzc_mf_agc #(
      .IDX_W(IDX_W)
  ) u_agc (
      .clk              (clk),
      .rst_n            (rst_n),
      .mf_agc_flush     (engine_mf_start),
      .mf_agc_run       (run_q),
      .mf_agc_copy      (agc_copy),
      .mf_agc_enable    (next_agc_enable_q),
      .mf_agc_hold      (next_los_q),
      .mf_agc_coarse    (next_coarse_q),
      .mf_agc_step_shift(next_agc_step_shift_q),
      .mf_agc_target    (next_agc_target_q),
      .mf_agc_tolerance (next_tol_q),
      .mf_agc_gain      (next_gain_q),
      .mf_agc_valid     (fir_valid),
      .mf_agc_index     (fir_index),
      .mf_agc_sample    (fir_sample),
      .mf_agc_sat       (fir_sat),
      .agc_mf_valid     (write_en),
      .agc_mf_lane0     (write_lane0),
      .agc_mf_index     (write_index),
      .agc_mf_sample    (write_sample),
      .agc_mf_sat       (write_sat),
      .agc_mf_gain      (gain_q)
  );

  // lead fifo, one slot per filtered index
  always_ff @(posedge clk) begin
    if (write_en) begin
      for (int lane = 0; lane < 2; lane++) begin
        if (lane == 1 || write_lane0) begin
          lead_q[LEAD_PTR_W'(write_index+idx_t'(lane))] <= write_sample[lane];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_count_q <= '0;
    end else if (engine_mf_start) begin
      lead_count_q <= '0;
    end else if (write_en) begin
      lead_count_q <= IDX_W'(write_index + idx_t'(2));
    end
  end

  for (genvar tap = 0; tap < 4; tap++) begin : g_window
    assign mf_timing_window[tap] = lead_q[LEAD_PTR_W'(timing_mf_index+IDX_W'(tap))];
  end

  assign mf_timing_count = lead_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_regs_sat <= '0;
    end else begin
      mf_regs_sat <= write_sat;
    end
  end

  // write-back of the old carrier's gain
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      save_pending_q <= 1'b0;
      save_gain_q <= '0;
      save_carrier_q <= '0;
    end else if (agc_capture && agc_owes_q && !agc_close_q) begin
      save_pending_q <= 1'b1;
      save_gain_q <= gain_q;
      save_carrier_q <= agc_carrier_q;
    end else if (save_pending_q && req_free) begin
      save_pending_q <= 1'b0;
    end
  end

  // context port, saves first
  assign save_word  = '{gain: save_gain_q, default: '0};
  assign req_free   = !mf_ctx_req_valid || ctx_mf_req_ready;
  assign fetch_want = next_state_q == NEXT_LOAD && fetch_issued_q < fetch_total;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_ctx_req_valid <= 1'b0;
      mf_ctx_req <= '0;
      fetch_issued_q <= '0;
    end else begin
      if (next_state_q == NEXT_EMPTY) begin
        fetch_issued_q <= '0;
      end
      if (req_free) begin
        mf_ctx_req_valid <= save_pending_q || fetch_want;
        if (save_pending_q) begin
          mf_ctx_req.write <= 1'b1;
          mf_ctx_req.carrier <= save_carrier_q;
          mf_ctx_req.region <= NZC_CTX_STATE;
          mf_ctx_req.word <= '0;
          mf_ctx_req.wdata <= NZC_CTX_WORD_W'(save_word);
        end else if (fetch_want) begin
          fetch_issued_q <= fetch_issued_q + 4'd1;
          mf_ctx_req.write <= 1'b0;
          mf_ctx_req.carrier <= next_carrier_q;
          mf_ctx_req.wdata <= '0;
          if (fetch_issued_q < 4'(CFG_WORDS)) begin
            mf_ctx_req.region <= NZC_CTX_CFG;
            mf_ctx_req.word   <= NZC_CTX_WORD_IDX_W'(fetch_issued_q);
          end else begin
            mf_ctx_req.region <= NZC_CTX_STATE;
            mf_ctx_req.word   <= '0;
          end
        end
      end
    end
  end

  // saved: write accepted, or capture of a close job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_engine_saved_valid   <= 1'b0;
      mf_engine_saved_carrier <= '0;
    end else begin
      mf_engine_saved_valid <= 1'b0;
      if (mf_ctx_req_valid && ctx_mf_req_ready && mf_ctx_req.write) begin
        mf_engine_saved_valid   <= 1'b1;
        mf_engine_saved_carrier <= mf_ctx_req.carrier;
      end else if (agc_capture && agc_owes_q && agc_close_q) begin
        mf_engine_saved_valid   <= 1'b1;
        mf_engine_saved_carrier <= agc_carrier_q;
      end
    end
  end

endmodule

module nzc_engine
  import nzc_pkg::*;
#(
    parameter bit NZC_HAS_EQ = 1'b1,
    parameter bit NZC_HAS_OQPSK = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // job queue
    input logic     buf_engine_job_valid,
    input nzc_job_t buf_engine_job,

    // scheduler
    output logic                     engine_sched_start,
    output logic                     engine_sched_busy,
    output logic                     engine_sched_release_valid,
    output logic [NZC_CARRIER_W-1:0] engine_sched_release_carrier,

    // sample buffer
    output logic                               engine_buf_rd_valid,
    output nzc_buf_rd_t                        engine_buf_rd,
    input  logic                               buf_engine_rd_valid,
    input  logic          [NZC_BUF_DATA_W-1:0] buf_engine_rd_data,
    output logic                               engine_buf_done_valid,
    output nzc_buf_done_t                      engine_buf_done,

    // context store, one port per bank
    output logic         [NZC_CTX_BANKS-1:0] engine_ctx_req_valid,
    output nzc_ctx_req_t [NZC_CTX_BANKS-1:0] engine_ctx_req,
    // the EQ bank port is idle in a build without the equalizer
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [NZC_CTX_BANKS-1:0] ctx_engine_req_ready,
    input  logic         [NZC_CTX_BANKS-1:0] ctx_engine_rsp_valid,
    input  nzc_ctx_rsp_t [NZC_CTX_BANKS-1:0] ctx_engine_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    // output and status
    output logic                                                 engine_dma_valid,
    output nzc_eng_out_t                                         engine_dma_out,
    output logic                                                 engine_regs_status_valid,
    output nzc_eng_status_t                                      engine_regs_status,
    output logic            [NZC_SAT_SOURCES-1:0][NZC_SAT_W-1:0] engine_regs_sat
);

  localparam int unsigned LEAD_IDX_W = 12;
  localparam int unsigned SLOT_W = 10;
  localparam int unsigned CARRIERS = NZC_MAX_CARRIERS;
  localparam int unsigned STAGES = 5;
  localparam int unsigned STAGE_MF = 0;
  localparam int unsigned STAGE_TIMING = 1;
  localparam int unsigned STAGE_EQ = 2;
  localparam int unsigned STAGE_CARRIER = 3;
  localparam int unsigned STAGE_FRAME = 4;

  // job queue and slot
  logic queue_valid_q;
  nzc_job_t queue_job_q;
  logic in_slot_q;
  logic [SLOT_W-1:0] slot_q;
  logic start;
  logic mf_engine_fetch_done;
  logic timing_engine_fetch_done;

  // stage 1 to 2
  nzc_mod_e mf_timing_modulation;
  logic mf_timing_ctx_lost;
  logic [LEAD_IDX_W-1:0] timing_mf_index;
  nzc_cplx_t [3:0] mf_timing_window;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LEAD_IDX_W-1:0] mf_timing_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // stage 2 out
  logic timing_eq_valid;
  nzc_stage_t timing_eq_sample;
  nzc_token_t timing_eq_token;
  logic eq_carrier_valid;
  nzc_stage_t eq_carrier_sample;
  nzc_token_t eq_carrier_token;
  logic carrier_timing_fb_valid;
  nzc_timing_fb_t carrier_timing_fb;
  logic carrier_eq_err_valid;
  nzc_eq_err_t carrier_eq_err;

  // stage 4 and 5
  logic carrier_frame_valid;
  nzc_stage_t carrier_frame_sample;
  nzc_token_t carrier_frame_token;
  logic frame_carrier_fb_valid;
  nzc_frame_fb_t frame_carrier_fb;

  // write-back reports
  logic mf_engine_saved_valid;
  logic [NZC_CARRIER_W-1:0] mf_engine_saved_carrier;
  logic timing_engine_saved_valid;
  logic [NZC_CARRIER_W-1:0] timing_engine_saved_carrier;
  logic eq_engine_saved_valid;
  logic [NZC_CARRIER_W-1:0] eq_engine_saved_carrier;
  logic carrier_engine_saved_valid;
  logic [NZC_CARRIER_W-1:0] carrier_engine_saved_carrier;
  logic frame_engine_saved_valid;
  logic [NZC_CARRIER_W-1:0] frame_engine_saved_carrier;
  logic [STAGES-1:0][CARRIERS-1:0] saved_q;
  logic [CARRIERS-1:0] saved_all;
  logic [CARRIERS-1:0] release_pick;

  // saturation
  logic [NZC_SAT_W-1:0] mf_regs_sat;
  logic [NZC_SAT_W-1:0] timing_regs_sat;
  logic [NZC_SAT_W-1:0] eq_regs_sat;
  logic [NZC_SAT_W-1:0] carrier_regs_sat;
  logic [NZC_SAT_W-1:0] frame_regs_sat;

  assign start = queue_valid_q && mf_engine_fetch_done && timing_engine_fetch_done && !in_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_valid_q <= 1'b0;
    end else if (buf_engine_job_valid) begin
      queue_valid_q <= 1'b1;
    end else if (start) begin
      queue_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (buf_engine_job_valid) begin
      queue_job_q <= buf_engine_job;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_slot_q <= 1'b0;
      slot_q <= '0;
    end else if (start) begin
      in_slot_q <= 1'b1;
      slot_q <= SLOT_W'(1);
    end else if (in_slot_q && slot_q == SLOT_W'(NZC_JOB_CYCLES - 1)) begin
      in_slot_q <= 1'b0;
    end else if (in_slot_q) begin
      slot_q <= slot_q + 1'b1;
    end
  end

  assign engine_sched_start = start;
  assign engine_sched_busy  = start || in_slot_q;

  // stage 1
  nzc_mf #(
      .LEAD_IDX_W(LEAD_IDX_W)
  ) u_mf (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .engine_mf_fetch_valid  (queue_valid_q),
      .engine_mf_fetch_job    (queue_job_q),
      .mf_engine_fetch_done   (mf_engine_fetch_done),
      .engine_mf_start        (start),
      .mf_timing_modulation   (mf_timing_modulation),
      .mf_timing_ctx_lost     (mf_timing_ctx_lost),
      .mf_buf_rd_valid        (engine_buf_rd_valid),
      .mf_buf_rd              (engine_buf_rd),
      .buf_mf_rd_valid        (buf_engine_rd_valid),
      .buf_mf_rd_data         (buf_engine_rd_data),
      .mf_ctx_req_valid       (engine_ctx_req_valid[NZC_BANK_MF]),
      .mf_ctx_req             (engine_ctx_req[NZC_BANK_MF]),
      .ctx_mf_req_ready       (ctx_engine_req_ready[NZC_BANK_MF]),
      .ctx_mf_rsp_valid       (ctx_engine_rsp_valid[NZC_BANK_MF]),
      .ctx_mf_rsp             (ctx_engine_rsp[NZC_BANK_MF]),
      .timing_mf_index        (timing_mf_index),
      .mf_timing_window       (mf_timing_window),
      .mf_timing_count        (mf_timing_count),
      .mf_engine_saved_valid  (mf_engine_saved_valid),
      .mf_engine_saved_carrier(mf_engine_saved_carrier),
      .mf_regs_sat            (mf_regs_sat)
  );

  // stage 2
  nzc_timing #(
      .NZC_HAS_OQPSK(NZC_HAS_OQPSK),
      .LEAD_IDX_W   (LEAD_IDX_W)
  ) u_timing (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .engine_timing_fetch_valid  (queue_valid_q),
      .engine_timing_fetch_job    (queue_job_q),
      .timing_engine_fetch_done   (timing_engine_fetch_done),
      .engine_timing_start        (start),
      .mf_timing_modulation       (mf_timing_modulation),
      .mf_timing_ctx_lost         (mf_timing_ctx_lost),
      .timing_mf_index            (timing_mf_index),
      .mf_timing_window           (mf_timing_window),
      .timing_ctx_req_valid       (engine_ctx_req_valid[NZC_BANK_TIMING]),
      .timing_ctx_req             (engine_ctx_req[NZC_BANK_TIMING]),
      .ctx_timing_req_ready       (ctx_engine_req_ready[NZC_BANK_TIMING]),
      .ctx_timing_rsp_valid       (ctx_engine_rsp_valid[NZC_BANK_TIMING]),
      .ctx_timing_rsp             (ctx_engine_rsp[NZC_BANK_TIMING]),
      .carrier_timing_fb_valid    (carrier_timing_fb_valid),
      .carrier_timing_fb          (carrier_timing_fb),
      .timing_eq_valid            (timing_eq_valid),
      .timing_eq_sample           (timing_eq_sample),
      .timing_eq_token            (timing_eq_token),
      .timing_buf_done_valid      (engine_buf_done_valid),
      .timing_buf_done            (engine_buf_done),
      .timing_engine_saved_valid  (timing_engine_saved_valid),
      .timing_engine_saved_carrier(timing_engine_saved_carrier),
      .timing_regs_sat            (timing_regs_sat)
  );

  // stage 3
  if (NZC_HAS_EQ) begin : g_eq
    nzc_eq #(
        .NZC_HAS_OQPSK(NZC_HAS_OQPSK)
    ) u_eq (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .timing_eq_valid        (timing_eq_valid),
        .timing_eq_sample       (timing_eq_sample),
        .timing_eq_token        (timing_eq_token),
        .eq_carrier_valid       (eq_carrier_valid),
        .eq_carrier_sample      (eq_carrier_sample),
        .eq_carrier_token       (eq_carrier_token),
        .carrier_eq_err_valid   (carrier_eq_err_valid),
        .carrier_eq_err         (carrier_eq_err),
        .eq_ctx_req_valid       (engine_ctx_req_valid[NZC_BANK_EQ]),
        .eq_ctx_req             (engine_ctx_req[NZC_BANK_EQ]),
        .ctx_eq_req_ready       (ctx_engine_req_ready[NZC_BANK_EQ]),
        .ctx_eq_rsp_valid       (ctx_engine_rsp_valid[NZC_BANK_EQ]),
        .ctx_eq_rsp             (ctx_engine_rsp[NZC_BANK_EQ]),
        .eq_engine_saved_valid  (eq_engine_saved_valid),
        .eq_engine_saved_carrier(eq_engine_saved_carrier),
        .eq_regs_sat            (eq_regs_sat)
    );
  end else begin : g_no_eq
    logic unused_eq_err;
    assign unused_eq_err = carrier_eq_err_valid || |carrier_eq_err;
    assign eq_carrier_valid = timing_eq_valid;
    assign eq_carrier_sample = timing_eq_sample;
    assign eq_carrier_token = timing_eq_token;
    assign engine_ctx_req_valid[NZC_BANK_EQ] = 1'b0;
    assign engine_ctx_req[NZC_BANK_EQ] = '0;
    assign eq_engine_saved_valid = 1'b0;
    assign eq_engine_saved_carrier = '0;
    assign eq_regs_sat = '0;
  end

  // stage 4
  nzc_carrier #(
      .NZC_HAS_EQ   (NZC_HAS_EQ),
      .NZC_HAS_OQPSK(NZC_HAS_OQPSK)
  ) u_carrier (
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
      .carrier_ctx_req_valid       (engine_ctx_req_valid[NZC_BANK_CARRIER]),
      .carrier_ctx_req             (engine_ctx_req[NZC_BANK_CARRIER]),
      .ctx_carrier_req_ready       (ctx_engine_req_ready[NZC_BANK_CARRIER]),
      .ctx_carrier_rsp_valid       (ctx_engine_rsp_valid[NZC_BANK_CARRIER]),
      .ctx_carrier_rsp             (ctx_engine_rsp[NZC_BANK_CARRIER]),
      .carrier_engine_saved_valid  (carrier_engine_saved_valid),
      .carrier_engine_saved_carrier(carrier_engine_saved_carrier),
      .carrier_regs_sat            (carrier_regs_sat)
  );

  // stage 5
  nzc_frame u_frame (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .carrier_frame_valid       (carrier_frame_valid),
      .carrier_frame_sample      (carrier_frame_sample),
      .carrier_frame_token       (carrier_frame_token),
      .frame_carrier_fb_valid    (frame_carrier_fb_valid),
      .frame_carrier_fb          (frame_carrier_fb),
      .frame_ctx_req_valid       (engine_ctx_req_valid[NZC_BANK_FRAME]),
      .frame_ctx_req             (engine_ctx_req[NZC_BANK_FRAME]),
      .ctx_frame_req_ready       (ctx_engine_req_ready[NZC_BANK_FRAME]),
      .ctx_frame_rsp_valid       (ctx_engine_rsp_valid[NZC_BANK_FRAME]),
      .ctx_frame_rsp             (ctx_engine_rsp[NZC_BANK_FRAME]),
      .frame_dma_valid           (engine_dma_valid),
      .frame_dma_out             (engine_dma_out),
      .frame_engine_saved_valid  (frame_engine_saved_valid),
      .frame_engine_saved_carrier(frame_engine_saved_carrier),
      .frame_regs_status_valid   (engine_regs_status_valid),
      .frame_regs_status         (engine_regs_status),
      .frame_regs_sat            (frame_regs_sat)
  );

  // release once every stage has saved the carrier; without the equalizer its bit is not waited for
  assign saved_all = saved_q[STAGE_MF] & saved_q[STAGE_TIMING] & (saved_q[STAGE_EQ] | {CARRIERS{!NZC_HAS_EQ}})
      & saved_q[STAGE_CARRIER] & saved_q[STAGE_FRAME];
  assign release_pick = saved_all & (~saved_all + 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      saved_q <= '0;
      engine_sched_release_valid <= 1'b0;
      engine_sched_release_carrier <= '0;
    end else begin
      engine_sched_release_valid <= |saved_all;
      for (int carrier = 0; carrier < CARRIERS; carrier++) begin
        if (release_pick[carrier]) begin
          engine_sched_release_carrier <= NZC_CARRIER_W'(carrier);
        end
        if (release_pick[carrier]) begin
          for (int stage = 0; stage < STAGES; stage++) begin
            saved_q[stage][carrier] <= 1'b0;
          end
        end
      end
      if (mf_engine_saved_valid) begin
        saved_q[STAGE_MF][mf_engine_saved_carrier] <= 1'b1;
      end
      if (timing_engine_saved_valid) begin
        saved_q[STAGE_TIMING][timing_engine_saved_carrier] <= 1'b1;
      end
      if (eq_engine_saved_valid) begin
        saved_q[STAGE_EQ][eq_engine_saved_carrier] <= 1'b1;
      end
      if (carrier_engine_saved_valid) begin
        saved_q[STAGE_CARRIER][carrier_engine_saved_carrier] <= 1'b1;
      end
      if (frame_engine_saved_valid) begin
        saved_q[STAGE_FRAME][frame_engine_saved_carrier] <= 1'b1;
      end
    end
  end

  // saturation per source
  always_comb begin
    engine_regs_sat = '0;
    engine_regs_sat[NZC_SAT_MF] = mf_regs_sat;
    engine_regs_sat[NZC_SAT_TIMING] = timing_regs_sat;
    engine_regs_sat[NZC_SAT_EQ] = eq_regs_sat;
    engine_regs_sat[NZC_SAT_CARRIER] = carrier_regs_sat;
    engine_regs_sat[NZC_SAT_FRAME] = frame_regs_sat;
  end

endmodule

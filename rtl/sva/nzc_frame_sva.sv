module nzc_frame_sva
  import nzc_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 carrier_frame_valid,
    input nzc_stage_t           carrier_frame_sample,
    input logic                 frame_ctx_req_valid,
    input nzc_ctx_req_t         frame_ctx_req,
    input logic                 ctx_frame_req_ready,
    input logic                 frame_dma_valid,
    input nzc_eng_out_t         frame_dma_out,
    input logic                 frame_engine_saved_valid,
    input logic                 frame_regs_status_valid,
    input logic                 frame_carrier_fb_valid,
    input nzc_frame_fb_t        frame_carrier_fb,
    input logic                 pilot_phase_valid,
    input logic                 pilot_check,
    input logic          [22:0] pilot_part_re,
    input logic          [22:0] pilot_part_im,
    input logic          [22:0] uw_part_re,
    input logic          [22:0] uw_part_im,
    input logic          [ 2:0] head_q,
    input logic                 llr_valid,
    input nzc_out_llr_t         llr_entry,
    input logic                 hard_mismatch,
    input logic                 rq_push,
    input logic                 rq_valid_q,
    input logic                 capture_fire,
    input logic                 rsp_fire,
    input logic          [ 4:0] rsp_word,
    input logic                 tail_run_q,
    input logic                 captured_q,
    input logic                 payload_s8,
    input logic                 sym_s8,
    input logic                 scale_ready_q,
    input logic                 corr_valid_s7,
    input logic                 corr_full_s7,
    input logic                 corr_search_s7,
    input logic          [ 1:0] sync_state,
    input logic          [ 1:0] sync_seg,
    input logic          [ 6:0] sync_pos,
    input logic          [12:0] sync_ch,
    input logic          [16:0] sync_pay,
    input logic          [ 3:0] sync_miss,
    input logic                 step_release,
    input logic                 step_open,
    input logic                 step_open_back,
    input logic                 step_payload,
    input logic                 step_frame_start,
    input logic                 step_fb,
    input logic                 rot_apply,
    input logic                 sync_load,
    input logic                 sync_force_search,
    input logic                 sync_force_init,
    input logic          [ 7:0] cfg_uw_len,
    input logic          [16:0] cfg_payload_len,
    input logic          [ 6:0] cfg_pilot_len,
    input logic          [12:0] cfg_pilot_spacing,
    input logic          [ 3:0] cfg_max_miss
);

  localparam logic [2:0] HEAD_RUN = 3'd5;
  localparam logic [2:0] HEAD_CLOSE = 3'd4;

  logic [23:0] since_check_q;
  logic [23:0] check_bound;
  logic job_open_q;
  logic sync_free;

  assign sync_free = !sync_load && !sync_force_search && !sync_force_init;

  // the checker samples from the third cycle after reset on
  logic [1:0] armed_count_q;
  logic armed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_count_q <= '0;
    end else if (armed_count_q != 2'd3) begin
      armed_count_q <= armed_count_q + 1'b1;
    end
  end

  assign armed_q = armed_count_q == 2'd3;

  // every LLR: sign is the hard decision, magnitude 1 to 31
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q) llr_valid |-> !hard_mismatch);
  for (genvar b = 0; b < 3; b++) begin : g_llr
    assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      llr_valid && b < int'(llr_entry.count) |-> llr_entry.llr[b] != '0 && llr_entry.llr[b] != 6'h20);
  end

  // records are two entries back to back
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
    frame_dma_valid && frame_dma_out.kind == NZC_OUT_REC_LO |=> frame_dma_valid
        && frame_dma_out.kind == NZC_OUT_REC_HI);
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
    frame_dma_valid && frame_dma_out.kind == NZC_OUT_REC_HI |-> $past(
      frame_dma_valid && frame_dma_out.kind == NZC_OUT_REC_LO
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q) rq_push |-> !rq_valid_q);

  // one JOB_END per job, as its last entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_open_q <= 1'b0;
    end else if (head_q == HEAD_CLOSE) begin
      job_open_q <= 1'b1;
    end else if (frame_dma_valid && frame_dma_out.kind == NZC_OUT_JOB_END) begin
      job_open_q <= 1'b0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !armed_q) frame_dma_valid |-> job_open_q);
  // a state word of the next job never arrives before the capture of the previous one
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
    rsp_fire && rsp_word[4] |-> !tail_run_q || captured_q);
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q) capture_fire |=> !capture_fire);
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q) frame_regs_status_valid |-> $past(
      frame_dma_valid && frame_dma_out.kind == NZC_OUT_JOB_END
  ));

  // the status of a job carries its own SNR
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
    frame_dma_valid && frame_dma_out.kind == NZC_OUT_JOB_END |-> scale_ready_q);

  // the job's LLR scale is ready before its first payload symbol
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q) payload_s8 && sym_s8 |-> scale_ready_q);

  // samples only after the job's loads and closing
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
    carrier_frame_valid && !carrier_frame_sample.tok |-> head_q == HEAD_RUN);

  // context requests held until accepted
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
    frame_ctx_req_valid && !ctx_frame_req_ready |=> frame_ctx_req_valid && $stable(
      frame_ctx_req
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
    frame_ctx_req_valid && frame_ctx_req.write |-> frame_ctx_req.region == NZC_CTX_STATE
        && frame_ctx_req.word < 10);
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
    frame_engine_saved_valid |=> !frame_engine_saved_valid);
  // a unique word feeds back its rotation and the next span, a pilot block its phase as well
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
    frame_carrier_fb_valid |-> frame_carrier_fb.rotate == (frame_carrier_fb.rotation != '0)
        && (frame_carrier_fb.pilot || frame_carrier_fb.phase == '0)
        && (frame_carrier_fb.span != '0 || frame_carrier_fb.gap == '0));
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
    pilot_phase_valid == pilot_check);

  // synchronizer progress, as proved in formal/nzc_frame.sby
  assign check_bound = 24'(cfg_uw_len) + 24'(cfg_payload_len)
      + 24'(cfg_pilot_len) * (24'(cfg_payload_len) + 24'd1) + 24'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_check_q <= '0;
    end else if (!sync_free || sync_state == 2'd0 || (corr_valid_s7 && step_release)) begin
      since_check_q <= '0;
    end else if (corr_valid_s7) begin
      since_check_q <= since_check_q + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !armed_q || head_q != HEAD_RUN) since_check_q <= check_bound);
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q || head_q != HEAD_RUN)
    sync_state == 2'd3 |-> sync_miss < cfg_max_miss);
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q || head_q != HEAD_RUN)
    sync_state != 2'd0 && sync_seg == 2'd0 |-> 8'(sync_pos) < cfg_uw_len);
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q || head_q != HEAD_RUN)
    sync_state != 2'd0 && sync_seg == 2'd2 |-> sync_pos < cfg_pilot_len);
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q || head_q != HEAD_RUN)
    sync_state != 2'd0 |-> sync_pay <= cfg_payload_len);
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
    sync_free && corr_valid_s7 && sync_state == 2'd1 && step_release |=> sync_state != 2'd1);
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
    sync_free && sync_state == 2'd0 |=> sync_state == 2'd0 || $past(
      corr_valid_s7 && corr_full_s7 && corr_search_s7 && step_open
  ));

  // a check symbol taken as payload leads its frame, and is turned with the symbols behind it
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
    corr_valid_s7 && step_open_back |-> step_open && step_payload && step_frame_start);
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
    corr_valid_s7 && step_fb && step_payload |=> rot_apply);

  // the saved block sum is the OR of the two, so one of them must be zero
  assert property (@(posedge clk) disable iff (!rst_n)
    {pilot_part_re, pilot_part_im} == '0 || {uw_part_re, uw_part_im} == '0);

endmodule

bind nzc_frame nzc_frame_sva u_nzc_frame_sva (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .carrier_frame_valid     (carrier_frame_valid),
    .carrier_frame_sample    (carrier_frame_sample),
    .frame_ctx_req_valid     (frame_ctx_req_valid),
    .frame_ctx_req           (frame_ctx_req),
    .ctx_frame_req_ready     (ctx_frame_req_ready),
    .frame_dma_valid         (frame_dma_valid),
    .frame_dma_out           (frame_dma_out),
    .frame_engine_saved_valid(frame_engine_saved_valid),
    .frame_regs_status_valid (frame_regs_status_valid),
    .frame_carrier_fb_valid  (frame_carrier_fb_valid),
    .frame_carrier_fb        (frame_carrier_fb),
    .pilot_phase_valid       (pilot_phase_valid),
    .pilot_check             (pilot_check),
    .pilot_part_re           (pilot_part_re),
    .pilot_part_im           (pilot_part_im),
    .uw_part_re              (uw_part_re),
    .uw_part_im              (uw_part_im),
    .head_q                  (head_q),
    .llr_valid               (llr_valid),
    .llr_entry               (llr_entry),
    .hard_mismatch           (hard_mismatch),
    .rq_push                 (rq_push),
    .rq_valid_q              (rq_valid_q),
    .capture_fire            (capture_fire),
    .rsp_fire                (rsp_fire),
    .rsp_word                (rsp_word),
    .tail_run_q              (tail_run_q),
    .captured_q              (captured_q),
    .payload_s8              (payload_s8),
    .sym_s8                  (sym_valid_s8),
    .scale_ready_q           (scale_ready_q),
    .corr_valid_s7           (corr_valid_s7),
    .corr_full_s7            (corr_full_s7),
    .corr_search_s7          (corr_search_s7),
    .sync_state              (sync_state),
    .sync_seg                (sync_seg),
    .sync_pos                (sync_pos),
    .sync_ch                 (sync_ch),
    .sync_pay                (sync_pay),
    .sync_miss               (sync_miss),
    .step_release            (step_release),
    .step_open               (step_open),
    .step_open_back          (step_open_back),
    .step_payload            (step_payload),
    .step_frame_start        (step_frame_start),
    .step_fb                 (step_fb),
    .rot_apply               (rot_apply),
    .sync_load               (sync_load),
    .sync_force_search       (sync_force_search),
    .sync_force_init         (sync_force_init),
    .cfg_uw_len              (cfg_q.uw_len),
    .cfg_payload_len         (cfg_q.payload_len),
    .cfg_pilot_len           (cfg_q.pilot_len),
    .cfg_pilot_spacing       (cfg_q.pilot_spacing),
    .cfg_max_miss            (cfg_q.max_miss)
);

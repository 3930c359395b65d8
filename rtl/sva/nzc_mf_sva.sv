module nzc_mf_sva
  import nzc_pkg::*;
#(
    parameter int unsigned LEAD_IDX_W = 12
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          engine_mf_start,
    input logic                          mf_engine_fetch_done,
    input logic                          mf_buf_rd_valid,
    input logic                          buf_mf_rd_valid,
    input logic                          in_slot_q,
    input logic         [LEAD_IDX_W-1:0] lead_count_q,
    input logic         [LEAD_IDX_W-1:0] timing_mf_index,
    input logic         [           4:0] staged_q,
    input logic                          q4_done_q,
    input logic                          agc_enable,
    input logic signed  [LEAD_IDX_W-1:0] q4_end_q,
    input logic signed  [LEAD_IDX_W-1:0] fir_index,
    input logic                          fir_valid,
    input logic                          mf_ctx_req_valid,
    input nzc_ctx_req_t                  mf_ctx_req,
    input logic                          ctx_mf_req_ready
);

  logic run_q;

  // checks start one cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  localparam int unsigned LEAD_DEPTH = 32;

  // buffer port: one read in four cycles, data three cycles later
  a_read_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q) mf_buf_rd_valid |=> !mf_buf_rd_valid [* 3]);
  a_read_data_expected :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q) buf_mf_rd_valid |-> $past(
      mf_buf_rd_valid, NZC_BUF_RD_LATENCY
  ));
  a_staging_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q) staged_q <= 5'd24);

  // lead fifo never overwrites the interpolator's window
  a_lead_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q)
      in_slot_q |-> (13'(lead_count_q) <= 13'(timing_mf_index) + 13'(LEAD_DEPTH)));

  // agc: a new gain is scheduled before its switch point reaches the gain stage
  a_gain_in_time :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q)
      q4_done_q && agc_enable && fir_valid |-> fir_index + 2 <= q4_end_q + 33);

  a_start_prefetched :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q) engine_mf_start |-> mf_engine_fetch_done);

  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q)
      mf_ctx_req_valid && !ctx_mf_req_ready |=> mf_ctx_req_valid && $stable(
      mf_ctx_req
  ));

endmodule

bind nzc_mf nzc_mf_sva #(
    .LEAD_IDX_W(LEAD_IDX_W)
) u_mf_sva (
    .clk                 (clk),
    .rst_n               (rst_n),
    .engine_mf_start     (engine_mf_start),
    .mf_engine_fetch_done(mf_engine_fetch_done),
    .mf_buf_rd_valid     (mf_buf_rd_valid),
    .buf_mf_rd_valid     (buf_mf_rd_valid),
    .in_slot_q           (in_slot_q),
    .lead_count_q        (lead_count_q),
    .timing_mf_index     (timing_mf_index),
    .staged_q            (staged_q),
    .q4_done_q           (u_agc.q4_done_q),
    .agc_enable          (u_agc.agc_enable_q),
    .q4_end_q            (u_agc.q4_end_q),
    .fir_index           (fir_index),
    .fir_valid           (fir_valid),
    .mf_ctx_req_valid    (mf_ctx_req_valid),
    .mf_ctx_req          (mf_ctx_req),
    .ctx_mf_req_ready    (ctx_mf_req_ready)
);

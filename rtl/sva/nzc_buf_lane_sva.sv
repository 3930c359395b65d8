module nzc_buf_lane_sva
  import nzc_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           engine_lane_rd_valid_s1,
    input logic                           write_force,
    input logic                           sched_lane_grant,
    input logic                           lane_sched_ready,
    input logic [          NZC_AGE_W-1:0] lane_sched_age,
    input logic                           engine_lane_done_valid,
    input logic                           done_en,
    input logic [      NZC_BUF_IDX_W-1:0] done_delta,
    input logic [                   11:0] head_threshold,
    input logic                           write_en,
    input logic                           need_new,
    input logic [           NZC_TS_W-1:0] ingest_lane_timestamp,
    input logic [           NZC_TS_W-1:0] last_base_ts,
    input logic [           NZC_HB_W-1:0] last_hb_count,
    input logic [NZC_SAMPLE_NUMBER_W-1:0] last_number,
    input logic [        NZC_BUF_IDX_W:0] occ_q,
    input logic [                    2:0] count_q,
    input logic                           chain_wait,
    input logic                           chain_close,
    input logic                           last_open,
    input logic                           sample_gap,
    input logic                           sample_epoch,
    input logic                           regs_epoch,
    input logic                           stop_en,
    input logic                           reuse_en,
    input logic                           judge_pop,
    input logic                           grant_close,
    input logic                           grant_data,
    input logic                           first_job,
    input logic [      NZC_JOB_SEQ_W-1:0] seq_q,
    input logic                           ctx_flag
);

  // a close job owes one report, which the lane ignores
  logic close_owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_owed_q <= 1'b0;
    end else if (sched_lane_grant && chain_close) begin
      close_owed_q <= 1'b1;
    end else if (engine_lane_done_valid) begin
      close_owed_q <= 1'b0;
    end
  end

  // reads never lose the port
  assert property (@(posedge clk) disable iff (!rst_n) !(engine_lane_rd_valid_s1 && write_force));

  // ready handshake
  assert property (@(posedge clk) disable iff (!rst_n) sched_lane_grant |-> lane_sched_ready);
  assert property (@(posedge clk) disable iff (!rst_n)
                   lane_sched_ready && !sched_lane_grant |=> lane_sched_ready);
  assert property (@(posedge clk) disable iff (!rst_n)
                   lane_sched_ready && !sched_lane_grant |=> $stable(
      lane_sched_age
  ));
  assert property (@(posedge clk) disable iff (!rst_n) sched_lane_grant |=> !lane_sched_ready);

  // resume indices from the engine
  assert property (@(posedge clk) disable iff (!rst_n)
                   engine_lane_done_valid |-> chain_wait != close_owed_q);
  assert property (@(posedge clk) disable iff (!rst_n) sched_lane_grant |-> !close_owed_q);
  assert property (@(posedge clk) disable iff (!rst_n)
                   done_en |-> 12'(done_delta) <= head_threshold);

  // periodic tuner output inside a segment
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_en && !need_new |->
                   ingest_lane_timestamp == last_base_ts + (NZC_TS_W'(last_number) << (last_hb_count + 2)));

  // bookkeeping bounds
  assert property (@(posedge clk) disable iff (!rst_n) occ_q <= 13'(NZC_BUF_SAMPLES));
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= 3'd4);

  // segment ends
  c_close_gap :
  cover property (@(posedge clk) disable iff (!rst_n) last_open && write_en && sample_gap);
  c_close_epoch :
  cover property (@(posedge clk) disable iff (!rst_n)
    last_open && (regs_epoch || (write_en && sample_epoch)));
  c_close_stop :
  cover property (@(posedge clk) disable iff (!rst_n) last_open && stop_en);
  c_record_reused :
  cover property (@(posedge clk) disable iff (!rst_n) reuse_en);
  c_head_removed :
  cover property (@(posedge clk) disable iff (!rst_n) judge_pop);

  // jobs
  c_close_job :
  cover property (@(posedge clk) disable iff (!rst_n) grant_close);
  c_first_job :
  cover property (@(posedge clk) disable iff (!rst_n) grant_data && first_job);
  c_seq_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) sched_lane_grant && seq_q == '1);
  c_ctx_reset_flag :
  cover property (@(posedge clk) disable iff (!rst_n) sched_lane_grant && ctx_flag);

endmodule

bind nzc_buf_lane nzc_buf_lane_sva u_nzc_buf_lane_sva (
    .clk(clk),
    .rst_n(rst_n),
    .engine_lane_rd_valid_s1(engine_lane_rd_valid_s1),
    .write_force(write_force),
    .sched_lane_grant(sched_lane_grant),
    .lane_sched_ready(lane_sched_ready),
    .lane_sched_age(lane_sched_age),
    .engine_lane_done_valid(engine_lane_done_valid),
    .done_en(done_en),
    .done_delta(done_delta),
    .head_threshold(seg_q[head_q].threshold),
    .write_en(write_en),
    .need_new(need_new),
    .ingest_lane_timestamp(ingest_lane_timestamp),
    .last_base_ts(seg_q[last_idx].base_ts),
    .last_hb_count(seg_q[last_idx].hb_count),
    .last_number            ((count_q == 3'd1) ? base_q + 32'(seg_q[last_idx].length)
                                             : 32'(seg_q[last_idx].length)),
    .occ_q(occ_q),
    .count_q(count_q),
    .chain_wait(chain_q == CHAIN_WAIT),
    .chain_close(chain_q == CHAIN_CLOSE),
    .last_open(last_open),
    .sample_gap(tuner_lane_valid && tuner_lane_sample.gap),
    .sample_epoch(tuner_lane_valid && tuner_lane_sample.epoch),
    .regs_epoch(regs_lane_epoch),
    .stop_en(stop_en),
    .reuse_en(reuse_en),
    .judge_pop(judge_pop),
    .grant_close(grant_close),
    .grant_data(grant_data),
    .first_job(first_q),
    .seq_q(seq_q),
    .ctx_flag(ctx_flag)
);

module nzc_engine_sva
  import nzc_pkg::*;
#(
    parameter bit NZC_HAS_EQ = 1'b1
) (
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              buf_engine_job_valid,
    input logic                                              queue_valid_q,
    input logic                                              engine_sched_start,
    input logic                                              engine_sched_busy,
    input logic                                              engine_sched_release_valid,
    input logic [   NZC_CARRIER_W-1:0]                       engine_sched_release_carrier,
    input logic [NZC_MAX_CARRIERS-1:0]                       saved_all,
    input logic [                 4:0][NZC_MAX_CARRIERS-1:0] saved_q,
    input logic                                              mf_engine_saved_valid,
    input logic [   NZC_CARRIER_W-1:0]                       mf_engine_saved_carrier,
    input logic                                              timing_engine_saved_valid,
    input logic [   NZC_CARRIER_W-1:0]                       timing_engine_saved_carrier,
    input logic                                              eq_engine_saved_valid,
    input logic [   NZC_CARRIER_W-1:0]                       eq_engine_saved_carrier,
    input logic                                              carrier_engine_saved_valid,
    input logic [   NZC_CARRIER_W-1:0]                       carrier_engine_saved_carrier,
    input logic                                              frame_engine_saved_valid,
    input logic [   NZC_CARRIER_W-1:0]                       frame_engine_saved_carrier,
    input logic                                              timing_run,
    input logic [                11:0]                       timing_mf_index,
    input logic [                11:0]                       mf_timing_count,
    input logic                                              eq_req_valid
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

  logic [9:0] busy_run_q;
  logic [NZC_MAX_CARRIERS-1:0] saved_all_q;

  // one queued job, slots of exactly 576 cycles
  a_queue_single :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q)
      buf_engine_job_valid |-> !queue_valid_q || engine_sched_start);
  a_start_queued :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q) engine_sched_start |-> queue_valid_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_run_q <= '0;
    end else if (engine_sched_start) begin
      busy_run_q <= 10'd1;
    end else if (engine_sched_busy) begin
      busy_run_q <= busy_run_q + 1'b1;
    end else begin
      busy_run_q <= '0;
    end
  end

  a_busy_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q)
      engine_sched_busy |-> engine_sched_start || (busy_run_q != '0 && busy_run_q < 10'd576));
  a_busy_full :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q)
      busy_run_q != '0 && busy_run_q < 10'd576 |-> engine_sched_busy);
  a_start_at_slot_end :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q)
      engine_sched_start |-> busy_run_q == '0 || busy_run_q == 10'd576);

  // the interpolator never reads past the lead fifo
  a_window_available :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q)
      timing_run |-> 13'(mf_timing_count) >= 13'(timing_mf_index) + 13'd4);

  // each stage saves a carrier once, release only after all of them
  a_mf_saved_once :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q)
      mf_engine_saved_valid |-> !saved_q[0][mf_engine_saved_carrier]);
  a_timing_saved_once :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q)
      timing_engine_saved_valid |-> !saved_q[1][timing_engine_saved_carrier]);
  a_eq_saved_once :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q)
      eq_engine_saved_valid |-> !saved_q[2][eq_engine_saved_carrier]);
  a_carrier_saved_once :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q)
      carrier_engine_saved_valid |-> !saved_q[3][carrier_engine_saved_carrier]);
  a_frame_saved_once :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q)
      frame_engine_saved_valid |-> !saved_q[4][frame_engine_saved_carrier]);
  always_ff @(posedge clk) saved_all_q <= saved_all;

  a_release_saved :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q)
      engine_sched_release_valid |-> saved_all_q[engine_sched_release_carrier]);

  // no equalizer traffic in a build without it
  if (!NZC_HAS_EQ) begin : g_no_eq
    a_eq_idle :
    assert property (@(posedge clk) disable iff (!rst_n || !run_q)
        !eq_req_valid && !eq_engine_saved_valid);
  end

endmodule

bind nzc_engine nzc_engine_sva #(
    .NZC_HAS_EQ(NZC_HAS_EQ)
) u_engine_sva (
    .clk                         (clk),
    .rst_n                       (rst_n),
    .buf_engine_job_valid        (buf_engine_job_valid),
    .queue_valid_q               (queue_valid_q),
    .engine_sched_start          (engine_sched_start),
    .engine_sched_busy           (engine_sched_busy),
    .engine_sched_release_valid  (engine_sched_release_valid),
    .engine_sched_release_carrier(engine_sched_release_carrier),
    .saved_all                   (saved_all),
    .saved_q                     (saved_q),
    .mf_engine_saved_valid       (mf_engine_saved_valid),
    .mf_engine_saved_carrier     (mf_engine_saved_carrier),
    .timing_engine_saved_valid   (timing_engine_saved_valid),
    .timing_engine_saved_carrier (timing_engine_saved_carrier),
    .eq_engine_saved_valid       (eq_engine_saved_valid),
    .eq_engine_saved_carrier     (eq_engine_saved_carrier),
    .carrier_engine_saved_valid  (carrier_engine_saved_valid),
    .carrier_engine_saved_carrier(carrier_engine_saved_carrier),
    .frame_engine_saved_valid    (frame_engine_saved_valid),
    .frame_engine_saved_carrier  (frame_engine_saved_carrier),
    .timing_run                  (u_timing.run),
    .timing_mf_index             (timing_mf_index),
    .mf_timing_count             (mf_timing_count),
    .eq_req_valid                (engine_ctx_req_valid[NZC_BANK_EQ])
);

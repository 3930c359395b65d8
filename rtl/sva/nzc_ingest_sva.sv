module nzc_ingest_sva
  import nzc_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             s_axis_tready,
    input logic                             regs_ingest_clear,
    input nzc_beat_t                        ingest_tuner_beat,
    input logic             [ NZC_TS_W-1:0] ingest_all_timestamp,
    input nzc_ingest_stat_t                 ingest_regs_stat,
    input logic                             ingest_regs_gap,
    input logic             [NZC_SAT_W-1:0] ingest_regs_sat,
    input logic                             gap_start_s1,
    input logic             [          1:0] phase_s1,
    input logic                             power_window_end
);

  // high from the first rising edge out of reset on, so the checks skip the cycle in which the
  // pipeline still shows reset values
  logic run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // the stream is never stalled out of reset and never accepted in reset
  assert property (@(posedge clk) s_axis_tready == rst_n);

  // reset values in the first cycle out of reset; earlier edges may still see the random
  // power-up state of a simulation that starts with rst_n already low
  assert property (@(posedge clk) rst_n && !run_q |->
    ingest_tuner_beat.gap && ingest_tuner_beat.ovr == '0 && ingest_tuner_beat.smp == '0 &&
    ingest_all_timestamp == '0 && ingest_regs_stat == '0 && !ingest_regs_gap && ingest_regs_sat == '0);

  // gap beats carry nothing
  assert property (@(posedge clk) disable iff (!rst_n || !run_q)
    ingest_tuner_beat.gap |-> ingest_tuner_beat.smp == '0 && ingest_tuner_beat.ovr == '0 &&
    ingest_regs_sat == '0);
  assert property (@(posedge clk) disable iff (!rst_n || !run_q) ingest_regs_gap |-> ingest_tuner_beat.gap);
  assert property (@(posedge clk) disable iff (!rst_n || !run_q) ingest_regs_sat <= NZC_SAT_W'(4));

  // time advances by two every cycle
  assert property (@(posedge clk) disable iff (!rst_n || !run_q) ingest_all_timestamp == $past(
      ingest_all_timestamp
  ) + NZC_TS_W'(2));

  // counters never wrap and move only up, except on a clear
  assert property (@(posedge clk) disable iff (!rst_n || !run_q) !$past(
      regs_ingest_clear
  ) |-> ingest_regs_stat.ovr_count >= $past(
      ingest_regs_stat.ovr_count
  ) && ingest_regs_stat.gap_count >= $past(
      ingest_regs_stat.gap_count
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !run_q) !$past(
      regs_ingest_clear
  ) |-> ingest_regs_stat.ovr_count - $past(
      ingest_regs_stat.ovr_count
  ) <= NZC_COUNT_W'(2) && ingest_regs_stat.gap_count - $past(
      ingest_regs_stat.gap_count
  ) <= NZC_COUNT_W'(1));

  // a gap start follows a valid beat or the fill
  assert property (@(posedge clk) disable iff (!rst_n || !run_q) ingest_regs_gap |-> !$past(
      ingest_tuner_beat.gap
  ) || !$past(
      ingest_regs_gap
  ));

  // gap start by phase of the four-beat dc group
  c_gap_phase0 :
  cover property (@(posedge clk) disable iff (!rst_n) gap_start_s1 && phase_s1 == 2'd0);
  c_gap_phase1 :
  cover property (@(posedge clk) disable iff (!rst_n) gap_start_s1 && phase_s1 == 2'd1);
  c_gap_phase2 :
  cover property (@(posedge clk) disable iff (!rst_n) gap_start_s1 && phase_s1 == 2'd2);
  c_gap_phase3 :
  cover property (@(posedge clk) disable iff (!rst_n) gap_start_s1 && phase_s1 == 2'd3);

  // overrange, saturation and power
  c_overrange_sample0 :
  cover property (@(posedge clk) disable iff (!rst_n || !run_q)
    !ingest_tuner_beat.gap && ingest_tuner_beat.ovr[0]);
  c_overrange_sample1 :
  cover property (@(posedge clk) disable iff (!rst_n || !run_q)
    !ingest_tuner_beat.gap && ingest_tuner_beat.ovr[1]);
  c_dc_saturation :
  cover property (@(posedge clk) disable iff (!rst_n || !run_q) ingest_regs_sat != '0);
  c_power_window_end :
  cover property (@(posedge clk) disable iff (!rst_n) power_window_end);

endmodule

bind nzc_ingest nzc_ingest_sva u_nzc_ingest_sva (
    .clk                 (clk),
    .rst_n               (rst_n),
    .s_axis_tready       (s_axis_tready),
    .regs_ingest_clear   (regs_ingest_clear),
    .ingest_tuner_beat   (ingest_tuner_beat),
    .ingest_all_timestamp(ingest_all_timestamp),
    .ingest_regs_stat    (ingest_regs_stat),
    .ingest_regs_gap     (ingest_regs_gap),
    .ingest_regs_sat     (ingest_regs_sat),
    .gap_start_s1        (gap_start_s1),
    .phase_s1            (phase_s1),
    .power_window_end    (u_power.valid_p2 && u_power.window_last)
);

module nzc_tuner_sva
  import nzc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic run,
    input logic regs_tuner_epoch,
    input logic [NZC_HB_W-1:0] hb_count,
    input logic flush,
    input logic tuner_buf_valid,
    input logic tuner_buf_epoch,
    input logic tuner_buf_gap,
    input logic tuner_buf_ovr,
    input logic tuner_buf_los,
    input logic tuner_regs_los,
    input logic [NZC_SAT_W-1:0] tuner_regs_sat,
    input logic sincos_mixer_valid_s3,
    input logic signed [NZC_SAMPLE_W-1:0] sincos_mixer_cos_s3[NZC_BEAT_SAMPLES],
    input logic signed [NZC_SAMPLE_W-1:0] sincos_mixer_sin_s3[NZC_BEAT_SAMPLES]
);

  localparam int unsigned GAP_W = NZC_HB_MAX + 3;

  logic [NZC_HB_W-1:0] stage_count;
  logic seen_q;
  logic [GAP_W-1:0] since_q;

  assign stage_count = (hb_count == '0) ? NZC_HB_W'(1) :
                       (hb_count > NZC_HB_W'(NZC_HB_MAX)) ? NZC_HB_W'(NZC_HB_MAX) : hb_count;

  // run cycles since the last output of this epoch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q  <= 1'b0;
      since_q <= '0;
    end else if (flush) begin
      seen_q  <= 1'b0;
      since_q <= '0;
    end else if (run) begin
      if (tuner_buf_valid) begin
        seen_q  <= 1'b1;
        since_q <= GAP_W'(1);
      end else if (since_q != '1) begin
        since_q <= since_q + 1'b1;
      end
    end
  end

  a_valid_needs_run :
  assert property (@(posedge clk) disable iff (!rst_n) tuner_buf_valid |-> run && !flush);

  a_exact_cadence :
  assert property (@(posedge clk) disable iff (!rst_n)
    tuner_buf_valid && seen_q |-> since_q == (GAP_W'(1) << (stage_count + 1'b1)));

  a_no_late_output :
  assert property (@(posedge clk) disable iff (!rst_n)
    run && seen_q && !flush |-> since_q <= (GAP_W'(1) << (stage_count + 1'b1)));

  a_epoch_first_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    tuner_buf_valid |-> tuner_buf_epoch == !seen_q);

  a_los_copy :
  assert property (@(posedge clk) disable iff (!rst_n) tuner_buf_los == tuner_regs_los);

  a_sat_bound :
  assert property (@(posedge clk) disable iff (!rst_n) tuner_regs_sat <= NZC_SAT_W'(6));

  for (genvar lane = 0; lane < NZC_BEAT_SAMPLES; lane++) begin : g_lane
    // the sine and cosine registers are not reset, so only values computed from a phase are checked
    a_nco_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      sincos_mixer_valid_s3 |->
      sincos_mixer_cos_s3[lane] != -16'sd32768 && sincos_mixer_sin_s3[lane] != -16'sd32768);
  end

  c_epoch_output :
  cover property (@(posedge clk) tuner_buf_valid && tuner_buf_epoch);
  c_gap_output :
  cover property (@(posedge clk) tuner_buf_valid && tuner_buf_gap);
  c_los_rise :
  cover property (@(posedge clk) $rose(tuner_buf_los));
  c_los_fall :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(tuner_buf_los));
  c_ovr_output :
  cover property (@(posedge clk) tuner_buf_valid && tuner_buf_ovr);
  c_epoch_stop :
  cover property (@(posedge clk) disable iff (!rst_n) regs_tuner_epoch && !run);

  // output rate by halfband count
  c_k1 :
  cover property (@(posedge clk) tuner_buf_valid && hb_count == NZC_HB_W'(1));
  c_k2 :
  cover property (@(posedge clk) tuner_buf_valid && hb_count == NZC_HB_W'(2));
  c_k3 :
  cover property (@(posedge clk) tuner_buf_valid && hb_count == NZC_HB_W'(3));
  c_k4 :
  cover property (@(posedge clk) tuner_buf_valid && hb_count == NZC_HB_W'(4));
  c_k5 :
  cover property (@(posedge clk) tuner_buf_valid && hb_count == NZC_HB_W'(5));
  c_k6 :
  cover property (@(posedge clk) tuner_buf_valid && hb_count == NZC_HB_W'(6));
  c_k7 :
  cover property (@(posedge clk) tuner_buf_valid && hb_count == NZC_HB_W'(7));
  c_k8 :
  cover property (@(posedge clk) tuner_buf_valid && hb_count == NZC_HB_W'(8));

endmodule

bind nzc_tuner nzc_tuner_sva u_nzc_tuner_sva (
    .clk                  (clk),
    .rst_n                (rst_n),
    .run                  (run),
    .regs_tuner_epoch     (regs_tuner_epoch),
    .hb_count             (cfg_q.hb_count),
    .flush                (flush),
    .tuner_buf_valid      (tuner_buf_valid),
    .tuner_buf_epoch      (tuner_buf_sample.epoch),
    .tuner_buf_gap        (tuner_buf_sample.gap),
    .tuner_buf_ovr        (tuner_buf_sample.ovr),
    .tuner_buf_los        (tuner_buf_los),
    .tuner_regs_los       (tuner_regs_stat.los),
    .tuner_regs_sat       (tuner_regs_sat),
    .sincos_mixer_valid_s3(beat_tag_q[BEAT_DELAY-3].valid),
    .sincos_mixer_cos_s3  (sincos_mixer_cos_s3),
    .sincos_mixer_sin_s3  (sincos_mixer_sin_s3)
);

module nzc_tuner_m3_miter
  import nzc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input nzc_beat_t ingest_tuner_beat,
    input nzc_tuner_cfg_t regs_tuner_cfg,
    input logic regs_tuner_epoch
);

  logic started_q = 1'b0;

  logic gold_valid;
  nzc_tsmp_t gold_sample;
  logic gold_los;
  nzc_tuner_stat_t gold_stat;
  logic [NZC_SAT_W-1:0] gold_sat;
  logic mutant_valid;
  nzc_tsmp_t mutant_sample;
  logic mutant_los;
  nzc_tuner_stat_t mutant_stat;
  logic [NZC_SAT_W-1:0] mutant_sat;

  nzc_tuner u_gold (
      .clk              (clk),
      .rst_n            (rst_n),
      .ingest_tuner_beat(ingest_tuner_beat),
      .regs_tuner_cfg   (regs_tuner_cfg),
      .regs_tuner_epoch (regs_tuner_epoch),
      .tuner_buf_valid  (gold_valid),
      .tuner_buf_sample (gold_sample),
      .tuner_buf_los    (gold_los),
      .tuner_regs_stat  (gold_stat),
      .tuner_regs_sat   (gold_sat)
  );

  nzc_tuner_mutant u_mutant (
      .clk              (clk),
      .rst_n            (rst_n),
      .ingest_tuner_beat(ingest_tuner_beat),
      .regs_tuner_cfg   (regs_tuner_cfg),
      .regs_tuner_epoch (regs_tuner_epoch),
      .tuner_buf_valid  (mutant_valid),
      .tuner_buf_sample (mutant_sample),
      .tuner_buf_los    (mutant_los),
      .tuner_regs_stat  (mutant_stat),
      .tuner_regs_sat   (mutant_sat)
  );

  // both copies start in reset
  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // outputs in the fan-out of out_valid_s8, defined only while valid
  always_comb begin
    if (started_q) begin
      assert (gold_valid == mutant_valid);
      assert (!gold_valid || gold_sample.epoch == mutant_sample.epoch);
      assert (!gold_valid || gold_sample.gap == mutant_sample.gap);
      assert (!gold_valid || gold_sample.ovr == mutant_sample.ovr);
    end
  end

  // lemmas: the control state outside that fan-out is the same in both copies
  always_comb begin
    if (started_q) begin
      assert (u_gold.cfg_q == u_mutant.cfg_q);
      assert (u_gold.epoch_q == u_mutant.epoch_q);
      assert (u_gold.present_en_q == u_mutant.present_en_q);
      assert (u_gold.init_flush_q == u_mutant.init_flush_q);
      assert (u_gold.beat_q.gap == u_mutant.beat_q.gap);
      assert (u_gold.beat_q.ovr == u_mutant.beat_q.ovr);
      assert (u_gold.beat_odd_q == u_mutant.beat_odd_q);
      for (int p = 1; p <= 6; p++) begin
        assert (u_gold.beat_tag_q[p] == u_mutant.beat_tag_q[p]);
      end
      assert (u_gold.epoch_pending_q == u_mutant.epoch_pending_q);

      assert (u_gold.u_fir.go_q == u_mutant.u_fir.go_q);
      assert (u_gold.u_fir.go_gap_q == u_mutant.u_fir.go_gap_q);
      assert (u_gold.u_fir.go_ovr_q == u_mutant.u_fir.go_ovr_q);
      assert (u_gold.u_fir.even_gap_q == u_mutant.u_fir.even_gap_q);
      assert (u_gold.u_fir.even_ovr_q == u_mutant.u_fir.even_ovr_q);
      assert (u_gold.u_fir.valid_q == u_mutant.u_fir.valid_q);
      assert (u_gold.u_fir.gap_q == u_mutant.u_fir.gap_q);
      assert (u_gold.u_fir.ovr_q == u_mutant.u_fir.ovr_q);
      assert (u_gold.u_fir.fir_hb_valid_s7 == u_mutant.u_fir.fir_hb_valid_s7);
      assert (u_gold.u_fir.fir_hb_gap_s7 == u_mutant.u_fir.fir_hb_gap_s7);
      assert (u_gold.u_fir.fir_hb_ovr_s7 == u_mutant.u_fir.fir_hb_ovr_s7);

      assert (u_gold.u_hb.slot_q == u_mutant.u_hb.slot_q);
      assert (u_gold.u_hb.next_odd_q == u_mutant.u_hb.next_odd_q);
      assert (u_gold.u_hb.pair_valid_q == u_mutant.u_hb.pair_valid_q);
      assert (u_gold.u_hb.pair_gap_q == u_mutant.u_hb.pair_gap_q);
      assert (u_gold.u_hb.pair_ovr_q == u_mutant.u_hb.pair_ovr_q);
      assert (u_gold.u_hb.even_gap_q == u_mutant.u_hb.even_gap_q);
      assert (u_gold.u_hb.even_ovr_q == u_mutant.u_hb.even_ovr_q);
      for (int i = 0; i < NZC_HB_MAX; i++) begin
        assert (u_gold.u_hb.fill_q[i] == u_mutant.u_hb.fill_q[i]);
      end
      for (int p = 1; p <= 7; p++) begin
        assert (u_gold.u_hb.tag_q[p] == u_mutant.u_hb.tag_q[p]);
      end

      assert (u_gold.u_out_gain.valid_s1 == u_mutant.u_out_gain.valid_s1);
      assert (u_gold.u_out_gain.gain_out_valid_s2 == u_mutant.u_out_gain.gain_out_valid_s2);
    end
  end

  // lemmas: the mutated register differs only after a flush, before any sample reaches the gain output
  always_comb begin
    if (started_q) begin
      assert (u_gold.out_valid_s8 == u_gold.u_out_gain.valid_s1);
      assert (!u_gold.out_valid_s8 || (u_gold.out_gap_s8 == u_mutant.out_gap_s8 &&
                                       u_gold.out_ovr_s8 == u_mutant.out_ovr_s8));
      assert (u_gold.out_valid_s8 == u_mutant.out_valid_s8 ||
              (u_mutant.out_valid_s8 && !u_gold.u_out_gain.gain_out_valid_s2));
      assert ((u_gold.out_gap_s9 == u_mutant.out_gap_s9 && u_gold.out_ovr_s9 == u_mutant.out_ovr_s9) ||
              !u_gold.u_out_gain.gain_out_valid_s2);
    end
  end

endmodule

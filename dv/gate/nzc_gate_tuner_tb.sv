module nzc_gate_tuner_tb;
  import nzc_pkg::*;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned CHECK_CYCLES = 600;

  logic clk;
  logic rst_n;
  nzc_beat_t ingest_tuner_beat;
  nzc_tuner_cfg_t regs_tuner_cfg;
  logic regs_tuner_epoch;
  logic tuner_buf_valid;
  nzc_tsmp_t tuner_buf_sample;
  logic tuner_buf_los;
  nzc_tuner_stat_t tuner_regs_stat;
  logic [NZC_SAT_W-1:0] tuner_regs_sat;

  nzc_tuner u_tuner (
      .clk              (clk),
      .rst_n            (rst_n),
      .ingest_tuner_beat(ingest_tuner_beat),
      .regs_tuner_cfg   (regs_tuner_cfg),
      .regs_tuner_epoch (regs_tuner_epoch),
      .tuner_buf_valid  (tuner_buf_valid),
      .tuner_buf_sample (tuner_buf_sample),
      .tuner_buf_los    (tuner_buf_los),
      .tuner_regs_stat  (tuner_regs_stat),
      .tuner_regs_sat   (tuner_regs_sat)
  );

  // a started carrier one halfband down, with a loss-of-signal filter that passes its input
  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    ingest_tuner_beat = '0;
    regs_tuner_cfg = '0;
    regs_tuner_epoch = 1'b0;
  end

  always #1111 clk = ~clk;

  int unsigned errors = 0;
  int unsigned samples = 0;

  // sample values are data and are not checked; their flags are checked with the valid
  task automatic check_known(input string phase, input int unsigned cycle);
    if ($isunknown(
            tuner_buf_valid
        ) || (tuner_buf_valid && $isunknown(
            {tuner_buf_sample.epoch, tuner_buf_sample.gap, tuner_buf_sample.ovr}
        )) || $isunknown(
            tuner_buf_los
        ) || $isunknown(
            tuner_regs_stat
        ) || $isunknown(
            tuner_regs_sat
        )) begin
      errors++;
      $display("ERROR: unknown output %s cycle %0d: valid %b flags %b los %b stat %h sat %h",
               phase, cycle, tuner_buf_valid, {tuner_buf_sample.epoch, tuner_buf_sample.gap,
                                               tuner_buf_sample.ovr}, tuner_buf_los,
               tuner_regs_stat, tuner_regs_sat);
    end
  endtask

  // the first sample of the epoch carries its flag, and no later one does
  always @(posedge clk) begin
    if (rst_n && tuner_buf_valid === 1'b1) begin
      if (tuner_buf_sample.epoch !== (samples == 0)) begin
        errors++;
        $display("ERROR: sample %0d has epoch flag %b", samples, tuner_buf_sample.epoch);
      end
      samples++;
    end
  end

  initial begin
    @(posedge clk);
    #1;
    check_known("in reset", 0);
    repeat (RESET_CYCLES) @(posedge clk);
    #500;
    rst_n = 1'b1;

    // start in the first cycle after reset
    regs_tuner_epoch = 1'b1;
    regs_tuner_cfg.enable = 1'b1;
    regs_tuner_cfg.freq = 32'h0123_4567;
    regs_tuner_cfg.hb_count = NZC_HB_W'(1);
    regs_tuner_cfg.gain_shift = 4'd2;
    regs_tuner_cfg.los_window_log2 = 4'd2;
    regs_tuner_cfg.los_assert = NZC_LOS_LEVEL_W'(1);
    regs_tuner_cfg.los_release = NZC_LOS_LEVEL_W'(2);
    regs_tuner_cfg.los_coef[11] = NZC_LOS_COEF_W'(1 << 14);
    for (int unsigned cycle = 1; cycle <= CHECK_CYCLES; cycle++) begin
      ingest_tuner_beat.smp[0].re = 16'(cycle * 613);
      ingest_tuner_beat.smp[0].im = 16'(-cycle * 211);
      ingest_tuner_beat.smp[1].re = 16'(cycle * 97);
      ingest_tuner_beat.smp[1].im = 16'(cycle * 1409);
      @(posedge clk);
      #1;
      regs_tuner_epoch = 1'b0;
      check_known("after reset", cycle);
    end
    if (samples == 0) begin
      errors++;
      $display("ERROR: no sample in %0d cycles after the start", CHECK_CYCLES);
    end
    if (errors == 0)
      $display(
          "PASS: control outputs known in reset and for %0d cycles after it, %0d samples",
          CHECK_CYCLES,
          samples
      );
    else $display("FAIL: %0d errors", errors);
    $finish;
  end
endmodule

module nzc_gate_ingest_tb;
  import nzc_pkg::*;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned CHECK_CYCLES = 64;

  logic clk;
  logic rst_n;
  logic [NZC_AXIS_DATA_W-1:0] s_axis_tdata;
  logic s_axis_tvalid;
  logic s_axis_tready;
  nzc_ingest_cfg_t regs_ingest_cfg;
  logic regs_ingest_clear;
  nzc_beat_t ingest_tuner_beat;
  logic [NZC_TS_W-1:0] ingest_all_timestamp;
  nzc_ingest_stat_t ingest_regs_stat;
  logic ingest_regs_gap;
  logic [NZC_SAT_W-1:0] ingest_regs_sat;

  nzc_ingest u_ingest (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_axis_tdata        (s_axis_tdata),
      .s_axis_tvalid       (s_axis_tvalid),
      .s_axis_tready       (s_axis_tready),
      .regs_ingest_cfg     (regs_ingest_cfg),
      .regs_ingest_clear   (regs_ingest_clear),
      .ingest_tuner_beat   (ingest_tuner_beat),
      .ingest_all_timestamp(ingest_all_timestamp),
      .ingest_regs_stat    (ingest_regs_stat),
      .ingest_regs_gap     (ingest_regs_gap),
      .ingest_regs_sat     (ingest_regs_sat)
  );

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    s_axis_tdata = '0;
    s_axis_tvalid = 1'b0;
    regs_ingest_cfg = '0;
    regs_ingest_cfg.dc_enable = 1'b1;
    regs_ingest_cfg.dc_shift = 4'd8;
    regs_ingest_cfg.power_window_log2 = 5'd4;
    regs_ingest_cfg.ovr_level = 16'h7000;
    regs_ingest_clear = 1'b0;
  end

  always #1111 clk = ~clk;

  int unsigned errors = 0;

  // the samples of the beat are data, and every other output is control or status
  task automatic check_known(input string phase, input int unsigned cycle);
    if ($isunknown(
            s_axis_tready
        ) || $isunknown(
            ingest_tuner_beat.gap
        ) || $isunknown(
            ingest_tuner_beat.ovr
        ) || $isunknown(
            ingest_all_timestamp
        ) || $isunknown(
            ingest_regs_stat
        ) || $isunknown(
            ingest_regs_gap
        ) || $isunknown(
            ingest_regs_sat
        )) begin
      errors++;
      $display(
          "ERROR: unknown output %s cycle %0d: tready %b gap %b ovr %b timestamp %h stat %h sat %h",
          phase, cycle, s_axis_tready, ingest_tuner_beat.gap, ingest_tuner_beat.ovr,
          ingest_all_timestamp, ingest_regs_stat, ingest_regs_sat);
    end
  endtask

  // a stream of beats from the first cycle after reset, with one full-scale sample every fourth beat
  initial begin
    @(posedge clk);
    #1;
    check_known("in reset", 0);
    if (s_axis_tready !== 1'b0) begin
      errors++;
      $display("ERROR: tready %b in reset", s_axis_tready);
    end
    repeat (RESET_CYCLES) @(posedge clk);
    #500;
    rst_n = 1'b1;
    s_axis_tvalid = 1'b1;
    s_axis_tdata = {16'sd1200, -16'sd800, 16'sd300, 16'sd2000};
    for (int unsigned cycle = 1; cycle <= CHECK_CYCLES; cycle++) begin
      @(posedge clk);
      if (s_axis_tready !== 1'b1) begin
        errors++;
        $display("ERROR: beat of cycle %0d not accepted, tready %b", cycle, s_axis_tready);
      end
      #1;
      check_known("after reset", cycle);
      s_axis_tdata = (cycle % 4 == 0) ? {16'sh7fff, 16'sh7fff, -16'sd40, 16'sd90} :
          {16'(cycle * 37), 16'(cycle * 11), 16'(-cycle * 5), 16'(cycle * 3)};
      s_axis_tvalid = (cycle != 20);
    end
    if (errors == 0)
      $display(
          "PASS: control outputs known in reset and for %0d cycles after it, every beat accepted",
          CHECK_CYCLES
      );
    else $display("FAIL: %0d errors", errors);
    $finish;
  end
endmodule

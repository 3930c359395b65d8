module nzc_tb_ingest_check
  import nzc_pkg::*;
  import nzc_tb_pkg::*;
  import nzc_model_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic             [NZC_AXIS_DATA_W-1:0] s_axis_tdata,
    input logic                                   s_axis_tvalid,
    input logic                                   s_axis_tready,
    input nzc_ingest_cfg_t                        regs_ingest_cfg,
    input logic                                   regs_ingest_clear,
    input nzc_beat_t                              ingest_tuner_beat,
    input logic             [       NZC_TS_W-1:0] ingest_all_timestamp,
    input nzc_ingest_stat_t                       ingest_regs_stat,
    input logic                                   ingest_regs_gap,
    input logic             [      NZC_SAT_W-1:0] ingest_regs_sat
);

  chandle model;
  longint unsigned beats;
  bit enabled = 1'b1;

  initial begin
    if ($test$plusargs("no_ingest_check")) enabled = 1'b0;
    model = nzc_model_ingest_new();
  end

  always @(posedge clk) begin
    bit [66:0] beat;
    bit [127:0] stat;
    longint timestamp;
    int gap_start;
    int sat;
    if (rst_n !== 1'b1) begin
      nzc_model_ingest_clear(model);
    end else if (enabled) begin
      nzc_model_ingest_step(model, int'(regs_ingest_cfg.dc_enable), int'(regs_ingest_cfg.dc_shift),
                            int'(regs_ingest_cfg.power_window_log2),
                            int'(regs_ingest_cfg.ovr_level), int'(regs_ingest_clear),
                            int'(s_axis_tvalid), longint'(s_axis_tdata), beat, timestamp, gap_start,
                            sat, stat);
      if (s_axis_tready !== 1'b1) nzc_tb_report::error("ingest: s_axis_tready low out of reset");
      if (ingest_tuner_beat !== nzc_beat_t'(beat))
        nzc_tb_report::error($sformatf(
                             "ingest: beat %0d is %h, model %h", beats, ingest_tuner_beat, beat));
      if (ingest_all_timestamp !== 64'(timestamp))
        nzc_tb_report::error($sformatf(
                             "ingest: timestamp %0d, model %0d", ingest_all_timestamp, timestamp));
      if (ingest_regs_gap !== (gap_start != 0) || int'(ingest_regs_sat) != sat)
        nzc_tb_report::error($sformatf(
                             "ingest: gap %b sat %0d, model %0d %0d",
                             ingest_regs_gap,
                             ingest_regs_sat,
                             gap_start,
                             sat
                             ));
      if (ingest_regs_stat !== nzc_ingest_stat_t'(stat))
        nzc_tb_report::error($sformatf("ingest: stat %h, model %h", ingest_regs_stat, stat));
      beats++;
      nzc_tb_report::count("ingest");
    end
  end

endmodule

module nzc_tb_tuner_check
  import nzc_pkg::*;
  import nzc_tb_pkg::*;
  import nzc_model_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input nzc_beat_t       ingest_tuner_beat,
    input nzc_tuner_cfg_t  regs_tuner_cfg,
    input logic            regs_tuner_epoch,
    input logic            tuner_buf_valid,
    input nzc_tsmp_t       tuner_buf_sample,
    input logic            tuner_buf_los,
    input nzc_tuner_stat_t tuner_regs_stat
);

  chandle model;
  longint unsigned samples;
  bit enabled = 1'b1;

  initial begin
    if ($test$plusargs("no_tuner_check")) enabled = 1'b0;
    model = nzc_model_tuner_new();
  end

  always @(posedge clk) begin
    bit [34:0] expected;
    int exp_valid;
    int exp_los;
    int exp_power;
    if (rst_n !== 1'b1) begin
      nzc_model_tuner_clear(model);
    end else if (enabled) begin
      exp_valid = nzc_model_tuner_step(
        model,
        int'(regs_tuner_cfg.enable),
        int'(regs_tuner_cfg.freq),
        int'(regs_tuner_cfg.hb_count),
        int'(regs_tuner_cfg.gain_shift),
        int'(regs_tuner_cfg.los_window_log2),
        int'(regs_tuner_cfg.los_assert),
        int'(regs_tuner_cfg.los_release),
        regs_tuner_cfg.los_coef,
        int'(regs_tuner_epoch),
        ingest_tuner_beat,
        expected,
        exp_los,
        exp_power
      );
      if (tuner_buf_valid !== (exp_valid != 0)) begin
        nzc_tb_report::error($sformatf("tuner %m: valid %b, model %0d", tuner_buf_valid, exp_valid
                             ));
      end else if (tuner_buf_valid && tuner_buf_sample !== nzc_tsmp_t'(expected)) begin
        nzc_tb_report::error(
            $sformatf("tuner %m: sample %0d is %h, model %h", samples, tuner_buf_sample, expected));
      end
      if (tuner_buf_valid) begin
        samples++;
        nzc_tb_report::count("tuner");
      end
      if (tuner_buf_los !== (exp_los != 0))
        nzc_tb_report::error($sformatf("tuner %m: los %b, model %0d", tuner_buf_los, exp_los));
      if (tuner_regs_stat.power !== exp_power[NZC_LOS_LEVEL_W-1:0])
        nzc_tb_report::error($sformatf(
                             "tuner %m: power %0d, model %0d", tuner_regs_stat.power, exp_power));
    end
  end

endmodule

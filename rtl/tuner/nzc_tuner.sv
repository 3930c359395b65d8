module nzc_tuner
  import nzc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input nzc_beat_t ingest_tuner_beat,
    input nzc_tuner_cfg_t regs_tuner_cfg,
    input logic regs_tuner_epoch,
    output logic tuner_buf_valid,
    output nzc_tsmp_t tuner_buf_sample,
    output logic tuner_buf_los,
    output nzc_tuner_stat_t tuner_regs_stat,
    output logic [NZC_SAT_W-1:0] tuner_regs_sat
);

  localparam int unsigned MIX_W = 18;
  localparam int unsigned DATA_W = 20;
  localparam int unsigned BEAT_DELAY = 6;

  typedef struct packed {
    logic valid;
    logic odd;
    logic gap;
    logic ovr;
  } beat_tag_t;

  nzc_tuner_cfg_t cfg_q;
  logic epoch_q;
  logic present_en_q;
  nzc_beat_t beat_q;

  logic run;
  logic flush;
  logic init_flush_q;
  logic beat_odd_q;
  logic beat_odd;

  beat_tag_t beat_tag_q[1:BEAT_DELAY];
  nzc_cplx_t [NZC_BEAT_SAMPLES-1:0] beat_smp_q[1:BEAT_DELAY-3];

  logic [NZC_NCO_W-9:0] nco_sincos_phase0_s1;
  logic [NZC_NCO_W-9:0] nco_sincos_phase1_s1;
  logic signed [NZC_SAMPLE_W-1:0] sincos_mixer_cos_s3[NZC_BEAT_SAMPLES];
  logic signed [NZC_SAMPLE_W-1:0] sincos_mixer_sin_s3[NZC_BEAT_SAMPLES];
  logic signed [MIX_W-1:0] mixer_fir_re_s6[NZC_BEAT_SAMPLES];
  logic signed [MIX_W-1:0] mixer_fir_im_s6[NZC_BEAT_SAMPLES];

  logic fir_hb_valid;
  logic fir_hb_gap;
  logic fir_hb_ovr;
  logic signed [DATA_W-1:0] fir_hb_re;
  logic signed [DATA_W-1:0] fir_hb_im;

  logic hb_out_valid;
  logic hb_out_gap;
  logic hb_out_ovr;
  logic signed [DATA_W-1:0] hb_out_re;
  logic signed [DATA_W-1:0] hb_out_im;
  logic [1:0] hb_sat_count;

  logic gain_out_valid;
  logic out_gap_s9;
  logic out_ovr_s9;
  nzc_cplx_t gain_out_sample;
  logic [1:0] gain_out_sat_count;
  logic fir_los_valid;
  nzc_cplx_t fir_los_sample;
  logic [1:0] fir_sat_count;

  logic out_gap_s8;
  logic out_ovr_s8;
  logic out_valid_s8;
  logic epoch_pending_q;
  logic los_level;
  logic [NZC_LOS_LEVEL_W-1:0] los_power;

  // every input is registered, so no output depends on an input of the same cycle and the whole
  // unit acts one cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= '0;
      epoch_q <= 1'b0;
      present_en_q <= 1'b0;
    end else begin
      cfg_q <= regs_tuner_cfg;
      epoch_q <= regs_tuner_epoch;
      present_en_q <= regs_tuner_cfg.enable && !regs_tuner_epoch;
    end
  end

  always_ff @(posedge clk) begin
    beat_q <= ingest_tuner_beat;
  end

  // a disabled tuner holds every register
  assign run   = cfg_q.enable;
  assign flush = epoch_q || init_flush_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_flush_q <= 1'b1;
    end else begin
      init_flush_q <= 1'b0;
    end
  end

  // beat numbering within the epoch
  assign beat_odd = flush ? 1'b0 : beat_odd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_odd_q <= 1'b0;
    end else if (run || flush) begin
      beat_odd_q <= run ? !beat_odd : 1'b0;
    end
  end

  // beat and flag delay to the mixer and fir
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 1; p <= BEAT_DELAY; p++) beat_tag_q[p] <= '0;
    end else if (run || flush) begin
      beat_tag_q[1].valid <= run;
      beat_tag_q[1].odd   <= beat_odd;
      beat_tag_q[1].gap   <= beat_q.gap;
      beat_tag_q[1].ovr   <= |beat_q.ovr;
      for (int p = 2; p <= BEAT_DELAY; p++) begin
        beat_tag_q[p] <= flush ? '0 : beat_tag_q[p-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (run) begin
      beat_smp_q[1] <= beat_q.smp;
      for (int p = 2; p <= BEAT_DELAY - 3; p++) beat_smp_q[p] <= beat_smp_q[p-1];
    end
  end

  // nco
  nzc_tuner_nco u_nco (
      .clk                 (clk),
      .rst_n               (rst_n),
      .run                 (run),
      .flush               (flush),
      .regs_nco_freq       (cfg_q.freq),
      .nco_sincos_phase0_s1(nco_sincos_phase0_s1),
      .nco_sincos_phase1_s1(nco_sincos_phase1_s1)
  );

  nzc_tuner_sincos u_sincos0 (
      .clk                (clk),
      .run                (run),
      .nco_sincos_phase   (nco_sincos_phase0_s1),
      .sincos_mixer_cos_s2(sincos_mixer_cos_s3[0]),
      .sincos_mixer_sin_s2(sincos_mixer_sin_s3[0])
  );

  nzc_tuner_sincos u_sincos1 (
      .clk                (clk),
      .run                (run),
      .nco_sincos_phase   (nco_sincos_phase1_s1),
      .sincos_mixer_cos_s2(sincos_mixer_cos_s3[1]),
      .sincos_mixer_sin_s2(sincos_mixer_sin_s3[1])
  );

  // mixers
  nzc_tuner_mixer u_mixer0 (
      .clk              (clk),
      .run              (run),
      .beat_mixer_sample(beat_smp_q[BEAT_DELAY-3][0]),
      .sincos_mixer_cos (sincos_mixer_cos_s3[0]),
      .sincos_mixer_sin (sincos_mixer_sin_s3[0]),
      .mixer_fir_re_s3  (mixer_fir_re_s6[0]),
      .mixer_fir_im_s3  (mixer_fir_im_s6[0])
  );

  nzc_tuner_mixer u_mixer1 (
      .clk              (clk),
      .run              (run),
      .beat_mixer_sample(beat_smp_q[BEAT_DELAY-3][1]),
      .sincos_mixer_cos (sincos_mixer_cos_s3[1]),
      .sincos_mixer_sin (sincos_mixer_sin_s3[1]),
      .mixer_fir_re_s3  (mixer_fir_re_s6[1]),
      .mixer_fir_im_s3  (mixer_fir_im_s6[1])
  );

  // decimate by 4
  nzc_tuner_fir u_fir (
      .clk            (clk),
      .rst_n          (rst_n),
      .run            (run),
      .flush          (flush),
      .mixer_fir_valid(beat_tag_q[BEAT_DELAY].valid),
      .mixer_fir_odd  (beat_tag_q[BEAT_DELAY].odd),
      .mixer_fir_gap  (beat_tag_q[BEAT_DELAY].gap),
      .mixer_fir_ovr  (beat_tag_q[BEAT_DELAY].ovr),
      .mixer_fir_re0  (mixer_fir_re_s6[0]),
      .mixer_fir_im0  (mixer_fir_im_s6[0]),
      .mixer_fir_re1  (mixer_fir_re_s6[1]),
      .mixer_fir_im1  (mixer_fir_im_s6[1]),
      .fir_hb_valid_s7(fir_hb_valid),
      .fir_hb_gap_s7  (fir_hb_gap),
      .fir_hb_ovr_s7  (fir_hb_ovr),
      .fir_hb_re_s7   (fir_hb_re),
      .fir_hb_im_s7   (fir_hb_im)
  );

  // folded halfband cascade
  nzc_tuner_hb u_hb (
      .clk            (clk),
      .rst_n          (rst_n),
      .run            (run),
      .flush          (flush),
      .hb_count       (cfg_q.hb_count),
      .fir_hb_valid   (fir_hb_valid),
      .fir_hb_gap     (fir_hb_gap),
      .fir_hb_ovr     (fir_hb_ovr),
      .fir_hb_re      (fir_hb_re),
      .fir_hb_im      (fir_hb_im),
      .hb_out_valid_s7(hb_out_valid),
      .hb_out_gap_s7  (hb_out_gap),
      .hb_out_ovr_s7  (hb_out_ovr),
      .hb_out_re_s7   (hb_out_re),
      .hb_out_im_s7   (hb_out_im),
      .hb_sat_count_s7(hb_sat_count)
  );

  // output gain
  nzc_tuner_gain u_out_gain (
      .clk               (clk),
      .rst_n             (rst_n),
      .run               (run),
      .flush             (flush),
      .regs_gain_shift   (cfg_q.gain_shift),
      .hb_gain_valid     (hb_out_valid),
      .hb_gain_re        (hb_out_re),
      .hb_gain_im        (hb_out_im),
      .gain_out_valid_s2 (gain_out_valid),
      .gain_out_sample_s2(gain_out_sample),
      .gain_sat_count_s2 (gain_out_sat_count)
  );

  // loss of signal, measured through a filter matched to the carrier
  nzc_tuner_los_fir u_los_fir (
      .clk              (clk),
      .rst_n            (rst_n),
      .run              (run),
      .flush            (flush),
      .regs_los_coef    (cfg_q.los_coef),
      .out_fir_valid    (tuner_buf_valid),
      .out_fir_sample   (gain_out_sample),
      .fir_los_valid_s5 (fir_los_valid),
      .fir_los_sample_s5(fir_los_sample),
      .fir_sat_count_q  (fir_sat_count)
  );

  nzc_tuner_los u_los (
      .clk                 (clk),
      .rst_n               (rst_n),
      .run                 (run),
      .flush               (flush),
      .regs_los_window_log2(cfg_q.los_window_log2),
      .regs_los_assert     (cfg_q.los_assert),
      .regs_los_release    (cfg_q.los_release),
      .fir_los_valid       (fir_los_valid),
      .fir_los_sample      (fir_los_sample),
      .los_out_level_q     (los_level),
      .los_out_power_q     (los_power)
  );

  // flags follow the gain pipeline
  always_ff @(posedge clk) begin
    if (run && hb_out_valid) begin
      out_gap_s8 <= hb_out_gap;
      out_ovr_s8 <= hb_out_ovr;
    end
  end

  always_ff @(posedge clk) begin
    if (run && out_valid_s8) begin
      out_gap_s9 <= out_gap_s8;
      out_ovr_s9 <= out_ovr_s8;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_s8 <= 1'b0;
    end else if (flush) begin
      out_valid_s8 <= 1'b0;
    end else if (run) begin
      out_valid_s8 <= hb_out_valid;
    end
  end

  // epoch marks the first sample after a flush
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_pending_q <= 1'b1;
    end else if (flush) begin
      epoch_pending_q <= 1'b1;
    end else if (run && gain_out_valid) begin
      epoch_pending_q <= 1'b0;
    end
  end

  // saturation count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tuner_regs_sat <= '0;
    end else begin
      if (run && !flush) begin
        tuner_regs_sat <= NZC_SAT_W'(hb_sat_count) + NZC_SAT_W'(gain_out_sat_count) +
            NZC_SAT_W'(fir_sat_count);
      end else begin
        tuner_regs_sat <= '0;
      end
    end
  end

  // nothing of the old epoch leaves in the flush cycle
  // present_en_q is a copy of run && !flush with a fan-out of one, to keep the flush tree off the
  // output path
  assign tuner_buf_valid = present_en_q && gain_out_valid;
  assign tuner_buf_sample.epoch = epoch_pending_q;
  assign tuner_buf_sample.gap = out_gap_s9;
  assign tuner_buf_sample.ovr = out_ovr_s9;
  assign tuner_buf_sample.smp = gain_out_sample;
  assign tuner_buf_los = los_level;
  assign tuner_regs_stat.los = los_level;
  assign tuner_regs_stat.power = los_power;

endmodule

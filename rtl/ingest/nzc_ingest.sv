module nzc_ingest
  import nzc_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic             [NZC_AXIS_DATA_W-1:0] s_axis_tdata,
    input  logic                                   s_axis_tvalid,
    output logic                                   s_axis_tready,
    input  nzc_ingest_cfg_t                        regs_ingest_cfg,
    input  logic                                   regs_ingest_clear,
    output nzc_beat_t                              ingest_tuner_beat,
    output logic             [       NZC_TS_W-1:0] ingest_all_timestamp,
    output nzc_ingest_stat_t                       ingest_regs_stat,
    output logic                                   ingest_regs_gap,
    output logic             [      NZC_SAT_W-1:0] ingest_regs_sat
);

  localparam int unsigned SAMPLES = NZC_BEAT_SAMPLES;
  localparam int unsigned SAMPLE_W = NZC_SAMPLE_W;
  localparam int unsigned PAIR_W = SAMPLE_W + 1;
  localparam int unsigned GROUP_W = SAMPLE_W + 3;
  localparam int unsigned MAGNITUDE_W = SAMPLE_W + 1;
  localparam int unsigned DIFF_W = SAMPLE_W + 1;
  localparam int unsigned TS_HALF_W = NZC_TS_W / 2;
  localparam logic signed [SAMPLE_W-1:0] SAMPLE_MAX = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  localparam logic signed [SAMPLE_W-1:0] SAMPLE_MIN = {1'b1, {(SAMPLE_W - 1) {1'b0}}};
  localparam logic [NZC_COUNT_W-1:0] COUNT_MAX = '1;

  typedef enum logic {
    RAIL_I = 1'b0,
    RAIL_Q = 1'b1
  } rail_e;

  // the stream is never stalled, so ready follows the reset
  assign s_axis_tready = rst_n;

  // configuration
  nzc_ingest_cfg_t cfg_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= '0;
    end else begin
      cfg_q <= regs_ingest_cfg;
    end
  end

  // stage 1: capture
  logic last_valid_q;
  logic [1:0] phase_q;
  logic valid_s1;
  logic gap_start_s1;
  logic [1:0] phase_s1;
  nzc_cplx_t [SAMPLES-1:0] smp_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= 1'b1;
      phase_q <= '0;
      valid_s1 <= 1'b0;
      gap_start_s1 <= 1'b0;
      phase_s1 <= '0;
    end else begin
      last_valid_q <= s_axis_tvalid;
      phase_q <= phase_q + 1'b1;
      valid_s1 <= s_axis_tvalid;
      gap_start_s1 <= !s_axis_tvalid && last_valid_q;
      phase_s1 <= phase_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < SAMPLES; index++) begin
      smp_s1[index].re <= s_axis_tvalid ? s_axis_tdata[32*index+:SAMPLE_W] : '0;
      smp_s1[index].im <= s_axis_tvalid ? s_axis_tdata[32*index+SAMPLE_W+:SAMPLE_W] : '0;
    end
  end

  // stage 2: pair sums and magnitudes
  logic valid_s2;
  logic gap_start_s2;
  logic [1:0] phase_s2;
  nzc_cplx_t [SAMPLES-1:0] smp_s2;
  logic signed [PAIR_W-1:0] pair_s2[2];
  logic [MAGNITUDE_W-1:0] magnitude_s2[SAMPLES][2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      gap_start_s2 <= 1'b0;
      phase_s2 <= '0;
    end else begin
      valid_s2 <= valid_s1;
      gap_start_s2 <= gap_start_s1;
      phase_s2 <= phase_s1;
    end
  end

  always_ff @(posedge clk) begin
    smp_s2 <= smp_s1;
    pair_s2[RAIL_I] <= PAIR_W'(smp_s1[0].re) + PAIR_W'(smp_s1[1].re);
    pair_s2[RAIL_Q] <= PAIR_W'(smp_s1[0].im) + PAIR_W'(smp_s1[1].im);
    for (int index = 0; index < SAMPLES; index++) begin
      magnitude_s2[index][RAIL_I] <= smp_s1[index].re[SAMPLE_W-1] ?
          MAGNITUDE_W'(-MAGNITUDE_W'(smp_s1[index].re)) : MAGNITUDE_W'(smp_s1[index].re);
      magnitude_s2[index][RAIL_Q] <= smp_s1[index].im[SAMPLE_W-1] ?
          MAGNITUDE_W'(-MAGNITUDE_W'(smp_s1[index].im)) : MAGNITUDE_W'(smp_s1[index].im);
    end
  end

  // stage 3: group sums and overrange
  logic valid_s3;
  logic gap_start_s3;
  logic [SAMPLES-1:0] ovr_s3;
  nzc_cplx_t [SAMPLES-1:0] smp_s3;
  logic signed [GROUP_W-1:0] group_sum_q[2];
  logic group_complete_q;
  logic group_complete_next;
  logic group_update_s3;

  assign group_complete_next = (phase_s2 == 2'd0 || group_complete_q) && valid_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
      gap_start_s3 <= 1'b0;
      ovr_s3 <= '0;
      group_complete_q <= 1'b0;
      group_update_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
      gap_start_s3 <= gap_start_s2;
      group_complete_q <= group_complete_next;
      group_update_s3 <= phase_s2 == 2'd3 && group_complete_next;
      for (int index = 0; index < SAMPLES; index++) begin
        ovr_s3[index] <= valid_s2 &&
            (magnitude_s2[index][RAIL_I] >= MAGNITUDE_W'(cfg_q.ovr_level) ||
             magnitude_s2[index][RAIL_Q] >= MAGNITUDE_W'(cfg_q.ovr_level));
      end
    end
  end

  always_ff @(posedge clk) begin
    smp_s3 <= smp_s2;
    for (int rail = 0; rail < 2; rail++) begin
      group_sum_q[rail] <= (phase_s2 == 2'd0 ? '0 : group_sum_q[rail]) + GROUP_W'(pair_s2[rail]);
    end
  end

  // dc estimate per rail
  logic signed [SAMPLE_W-1:0] dc_estimate[2];

  for (genvar rail = 0; rail < 2; rail++) begin : g_dc
    nzc_ingest_dc u_dc (
        .clk            (clk),
        .rst_n          (rst_n),
        .group_update_s3(group_update_s3),
        .group_sum_s3   (group_sum_q[rail]),
        .dc_shift       (cfg_q.dc_shift),
        .dc_estimate    (dc_estimate[rail])
    );
  end

  // stages 4 to 6: wait for the loop
  logic [2:0] valid_dly_q;
  logic [2:0] gap_start_dly_q;
  logic [SAMPLES-1:0] ovr_dly_q[3];
  nzc_cplx_t [SAMPLES-1:0] smp_dly_q[3];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_dly_q <= '0;
      gap_start_dly_q <= '0;
      for (int stage = 0; stage < 3; stage++) begin
        ovr_dly_q[stage] <= '0;
      end
    end else begin
      valid_dly_q <= {valid_dly_q[1:0], valid_s3};
      gap_start_dly_q <= {gap_start_dly_q[1:0], gap_start_s3};
      ovr_dly_q[0] <= ovr_s3;
      ovr_dly_q[1] <= ovr_dly_q[0];
      ovr_dly_q[2] <= ovr_dly_q[1];
    end
  end

  always_ff @(posedge clk) begin
    smp_dly_q[0] <= smp_s3;
    smp_dly_q[1] <= smp_dly_q[0];
    smp_dly_q[2] <= smp_dly_q[1];
  end

  // stage 7: correction and saturation
  logic valid_s6;
  nzc_cplx_t [SAMPLES-1:0] smp_s6;
  logic signed [SAMPLE_W-1:0] value_s6[SAMPLES][2];
  logic signed [DIFF_W-1:0] corrected[SAMPLES][2];
  logic [SAMPLES-1:0][1:0] saturated;
  nzc_cplx_t [SAMPLES-1:0] smp_next;
  logic [NZC_SAT_W-1:0] sat_next;

  assign valid_s6 = valid_dly_q[2];
  assign smp_s6   = smp_dly_q[2];

  always_comb begin
    sat_next = '0;
    for (int index = 0; index < SAMPLES; index++) begin
      value_s6[index][RAIL_I] = smp_s6[index].re;
      value_s6[index][RAIL_Q] = smp_s6[index].im;
      for (int rail = 0; rail < 2; rail++) begin
        corrected[index][rail] = DIFF_W'(value_s6[index][rail]) - DIFF_W'(dc_estimate[rail]);
        saturated[index][rail] = cfg_q.dc_enable && valid_s6 &&
            corrected[index][rail][DIFF_W-1] != corrected[index][rail][DIFF_W-2];
        sat_next += NZC_SAT_W'(saturated[index][rail]);
      end
    end

    for (int index = 0; index < SAMPLES; index++) begin
      smp_next[index] = '0;
      if (valid_s6 && !cfg_q.dc_enable) begin
        smp_next[index] = smp_s6[index];
      end else if (valid_s6) begin
        smp_next[index].re = saturated[index][RAIL_I] ?
            (corrected[index][RAIL_I][DIFF_W-1] ? SAMPLE_MIN : SAMPLE_MAX) :
            corrected[index][RAIL_I][SAMPLE_W-1:0];
        smp_next[index].im = saturated[index][RAIL_Q] ?
            (corrected[index][RAIL_Q][DIFF_W-1] ? SAMPLE_MIN : SAMPLE_MAX) :
            corrected[index][RAIL_Q][SAMPLE_W-1:0];
      end
    end
  end

  nzc_beat_t beat_s7;
  logic gap_start_s7;
  logic [NZC_SAT_W-1:0] sat_s7;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_s7 <= '{gap: 1'b1, default: '0};
      gap_start_s7 <= 1'b0;
      sat_s7 <= '0;
    end else begin
      beat_s7.gap <= !valid_s6;
      beat_s7.ovr <= ovr_dly_q[2];
      beat_s7.smp <= smp_next;
      gap_start_s7 <= gap_start_dly_q[2];
      sat_s7 <= sat_next;
    end
  end

  assign ingest_tuner_beat = beat_s7;
  assign ingest_regs_gap   = gap_start_s7;
  assign ingest_regs_sat   = sat_s7;

  // timestamp, split so that each half is one 32-bit add
  logic [TS_HALF_W-1:0] ts_low_q;
  logic [TS_HALF_W-1:0] ts_high_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ts_low_q  <= '0;
      ts_high_q <= '0;
    end else begin
      ts_low_q <= ts_low_q + TS_HALF_W'(2);
      if (ts_low_q == {{(TS_HALF_W - 1) {1'b1}}, 1'b0}) begin
        ts_high_q <= ts_high_q + 1'b1;
      end
    end
  end

  assign ingest_all_timestamp = {ts_high_q, ts_low_q};

  // counters
  logic [NZC_COUNT_W-1:0] ovr_count_q;
  logic [NZC_COUNT_W-1:0] gap_count_q;
  logic [  NZC_COUNT_W:0] ovr_count_next;
  logic [  NZC_COUNT_W:0] gap_count_next;

  assign ovr_count_next = (regs_ingest_clear ? '0 : {1'b0, ovr_count_q}) +
      (NZC_COUNT_W + 1)'(beat_s7.ovr[0]) + (NZC_COUNT_W + 1)'(beat_s7.ovr[1]);
  assign gap_count_next = (regs_ingest_clear ? '0 : {1'b0, gap_count_q}) +
      (NZC_COUNT_W + 1)'(gap_start_s7);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ovr_count_q <= '0;
      gap_count_q <= '0;
    end else begin
      ovr_count_q <= ovr_count_next[NZC_COUNT_W] ? COUNT_MAX : ovr_count_next[NZC_COUNT_W-1:0];
      gap_count_q <= gap_count_next[NZC_COUNT_W] ? COUNT_MAX : gap_count_next[NZC_COUNT_W-1:0];
    end
  end

  // wideband power
  logic [NZC_COUNT_W-1:0] power;

  nzc_ingest_power u_power (
      .clk        (clk),
      .rst_n      (rst_n),
      .beat_valid (!beat_s7.gap),
      .beat_smp   (beat_s7.smp),
      .window_log2(cfg_q.power_window_log2),
      .power      (power)
  );

  assign ingest_regs_stat.dc.re = dc_estimate[RAIL_I];
  assign ingest_regs_stat.dc.im = dc_estimate[RAIL_Q];
  assign ingest_regs_stat.power = power;
  assign ingest_regs_stat.ovr_count = ovr_count_q;
  assign ingest_regs_stat.gap_count = gap_count_q;

endmodule

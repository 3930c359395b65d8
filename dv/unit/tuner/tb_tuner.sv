module tb_tuner;
  import nzc_pkg::*;

  import "DPI-C" function int nzc_tuner_model_load(input string path);
  import "DPI-C" function void nzc_tuner_model_reset();
  import "DPI-C" function int nzc_tuner_model_step(
    input int enable,
    input int unsigned freq,
    input int hb_count,
    input int gain_shift,
    input int los_window_log2,
    input int los_assert,
    input int los_release,
    input int los_coef_words[6],
    input int epoch,
    input int xr0,
    input int xi0,
    input int xr1,
    input int xi1,
    input int gap,
    input int ovr0,
    input int ovr1,
    output int re,
    output int im,
    output int flag_epoch,
    output int flag_gap,
    output int flag_ovr,
    output int los,
    output int power
  );
  import "DPI-C" function longint nzc_tuner_model_saturations();
  import "DPI-C" function void nzc_tuner_model_sincos(
    input int unsigned phase,
    output int cos_out,
    output int sin_out
  );
  import "DPI-C" function void nzc_spec_clear();
  import "DPI-C" function void nzc_spec_push(
    input int re,
    input int im
  );
  import "DPI-C" function void nzc_spec_tone(input int bin);
  import "DPI-C" function void nzc_spec_run();
  import "DPI-C" function real nzc_spec_level(input int bin);
  import "DPI-C" function real nzc_spec_spur();
  import "DPI-C" function int nzc_spec_peak();

  localparam real SAMPLE_RATE = 900.0e6;
  localparam real TWO_PI = 6.283185307179586;
  localparam longint WATCHDOG_CYCLES = 4_000_000;
  localparam int TONES_MAX = 6;

  logic clk;
  logic rst_n;
  nzc_beat_t beat;
  nzc_tuner_cfg_t cfg;
  logic epoch;
  logic tuner_buf_valid;
  nzc_tsmp_t tuner_buf_sample;
  logic tuner_buf_los;
  nzc_tuner_stat_t tuner_regs_stat;
  logic [NZC_SAT_W-1:0] tuner_regs_sat;

  nzc_tuner u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .ingest_tuner_beat(beat),
      .regs_tuner_cfg   (cfg),
      .regs_tuner_epoch (epoch),
      .tuner_buf_valid  (tuner_buf_valid),
      .tuner_buf_sample (tuner_buf_sample),
      .tuner_buf_los    (tuner_buf_los),
      .tuner_regs_stat  (tuner_regs_stat),
      .tuner_regs_sat   (tuner_regs_sat)
  );

  // stimulus state
  string test_name;
  int errors;
  longint cycles;
  longint run_cycle;
  longint checked_outputs;
  longint dut_sat_total;
  longint last_valid_cycle;
  longint gap_outputs;
  longint ovr_outputs;
  longint epoch_outputs;
  bit capture_on;
  int capture_skip;
  int capture_left;
  int unsigned rng_state;

  int tone_count;
  real tone_freq[TONES_MAX];
  real tone_amp[TONES_MAX];
  real noise_amp;
  real gap_rate;
  real ovr_rate;
  longint stim_sample;

  // clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("NZC_RESULT FAIL %s watchdog after %0d cycles", test_name, cycles);
      $finish;
    end
  end

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic real urand();
    return real'(rnd()) / 4294967296.0;
  endfunction

  function automatic int clip16(real value);
    longint rounded;
    rounded = longint'(value);
    if (rounded > 32767) return 32767;
    if (rounded < -32768) return -32768;
    return int'(rounded);
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 10) $display("error at cycle %0d (run cycle %0d): %s", cycles, run_cycle, what);
  endtask

  function automatic int unsigned nco_word(real freq_hz);
    real word;
    word = freq_hz / SAMPLE_RATE * 4294967296.0;
    if (word < 0) word += 4294967296.0;
    return 32'(longint'(word));
  endfunction

  function automatic real nco_hz(int unsigned word);
    longint signed_word;
    signed_word = (word >= 32'h8000_0000) ? longint'(word) - 64'sh1_0000_0000 : longint'(word);
    return real'(signed_word) * SAMPLE_RATE / 4294967296.0;
  endfunction

  // one sample of the tone mix at absolute sample index n
  task automatic make_sample(input longint n, output int re, output int im);
    real sum_re;
    real sum_im;
    real angle;
    sum_re = 0.0;
    sum_im = 0.0;
    for (int t = 0; t < tone_count; t++) begin
      angle = TWO_PI * (tone_freq[t] / SAMPLE_RATE) * real'(n);
      sum_re += tone_amp[t] * $cos(angle);
      sum_im += tone_amp[t] * $sin(angle);
    end
    if (noise_amp > 0.0) begin
      sum_re += noise_amp * (2.0 * urand() - 1.0);
      sum_im += noise_amp * (2.0 * urand() - 1.0);
    end
    re = clip16(sum_re);
    im = clip16(sum_im);
  endtask

  // outputs of the current cycle against the block model, which takes this cycle's inputs
  task automatic check_cycle();
    int exp_valid;
    int re;
    int im;
    int ep;
    int gp;
    int ov;
    int los;
    int power;
    int coef_words[6];
    bit run;
    run = cfg.enable;
    dut_sat_total += longint'(tuner_regs_sat);
    for (int word = 0; word < 6; word++) coef_words[word] = int'(cfg.los_coef[2*word+:2]);
    exp_valid = nzc_tuner_model_step(
        int'(cfg.enable),
        cfg.freq,
        int'(cfg.hb_count),
        int'(cfg.gain_shift),
        int'(cfg.los_window_log2),
        int'(cfg.los_assert),
        int'(cfg.los_release),
        coef_words,
        int'(epoch),
        int'(beat.smp[0].re),
        int'(beat.smp[0].im),
        int'(beat.smp[1].re),
        int'(beat.smp[1].im),
        int'(beat.gap),
        int'(beat.ovr[0]),
        int'(beat.ovr[1]),
        re,
        im,
        ep,
        gp,
        ov,
        los,
        power
    );
    if (tuner_buf_valid && !run) fail("valid while disabled");
    if (tuner_buf_valid != (exp_valid != 0)) begin
      fail($sformatf("valid %0b, model %0d", tuner_buf_valid, exp_valid));
    end else if (tuner_buf_valid) begin
      checked_outputs++;
      if (tuner_buf_sample.smp.re != 16'(re) || tuner_buf_sample.smp.im != 16'(im)) begin
        fail($sformatf(
             "sample %0d,%0d model %0d,%0d",
             tuner_buf_sample.smp.re,
             tuner_buf_sample.smp.im,
             re,
             im
             ));
      end
      if (tuner_buf_sample.epoch != ep[0] || tuner_buf_sample.gap != gp[0] ||
          tuner_buf_sample.ovr != ov[0]) begin
        fail($sformatf(
             "flags e%0d g%0d o%0d, model e%0d g%0d o%0d",
             tuner_buf_sample.epoch,
             tuner_buf_sample.gap,
             tuner_buf_sample.ovr,
             ep,
             gp,
             ov
             ));
      end
      gap_outputs += longint'(tuner_buf_sample.gap);
      ovr_outputs += longint'(tuner_buf_sample.ovr);
      epoch_outputs += longint'(tuner_buf_sample.epoch);
      if (capture_on) begin
        if (capture_skip > 0) begin
          capture_skip--;
        end else if (capture_left > 0) begin
          nzc_spec_push(int'(tuner_buf_sample.smp.re), int'(tuner_buf_sample.smp.im));
          capture_left--;
        end
      end
    end
    if (tuner_buf_los != los[0] || tuner_regs_stat.los != los[0] ||
        tuner_regs_stat.power != 16'(power)) begin
      fail($sformatf(
           "los %0d power %0d, model los %0d power %0d",
           tuner_buf_los,
           tuner_regs_stat.power,
           los,
           power
           ));
    end
  endtask

  // drive one cycle: beat from the tone mix, epoch as given
  task automatic step(input bit flush_in);
    int re0;
    int im0;
    int re1;
    int im1;
    bit gap;
    logic [1:0] ovr;
    gap = (gap_rate > 0.0) && (urand() < gap_rate);
    ovr[0] = (ovr_rate > 0.0) && (urand() < ovr_rate);
    ovr[1] = (ovr_rate > 0.0) && (urand() < ovr_rate);
    make_sample(stim_sample, re0, im0);
    make_sample(stim_sample + 1, re1, im1);
    stim_sample += 2;
    if (gap) begin
      re0 = 0;
      im0 = 0;
      re1 = 0;
      im1 = 0;
      ovr = 2'b00;
    end
    beat.gap = gap;
    beat.ovr = ovr;
    beat.smp[0].re = 16'(re0);
    beat.smp[0].im = 16'(im0);
    beat.smp[1].re = 16'(re1);
    beat.smp[1].im = 16'(im1);
    epoch = flush_in;
    if (flush_in) run_cycle = 0;
    #1;
    check_cycle();
    @(negedge clk);
    if (cfg.enable) run_cycle++;
  endtask

  task automatic run_cycles(input longint count);
    for (longint c = 0; c < count; c++) step(1'b0);
  endtask

  task automatic configure(input int k, input real centre_hz, input int gain, input int wlog,
                           input int las, input int lrel);
    cfg.enable = 1'b1;
    cfg.freq = nco_word(centre_hz);
    cfg.hb_count = NZC_HB_W'(k);
    cfg.gain_shift = 4'(gain);
    cfg.los_window_log2 = 4'(wlog);
    cfg.los_assert = 16'(las);
    cfg.los_release = 16'(lrel);
    cfg.los_coef = '0;
    cfg.los_coef[NZC_LOS_COEFS-1] = 16'h4000;
  endtask

  // loss-of-signal coefficients by the rule of the specification, from the coefficient generator
  task automatic set_los_coef(input real samples_per_symbol, input real rolloff);
    string path;
    int fd;
    int value;
    path = $sformatf("tuner_%s_los.coef", test_name);
    if ($system($sformatf(
            "python3 \"$NZC_ROOT/dv/gen/nzc_tuner_coef.py\" --los %f %f > %s",
            samples_per_symbol,
            rolloff,
            path
        )) != 0) begin
      fail("coefficient generator failed");
      return;
    end
    fd = $fopen(path, "r");
    for (int t = 0; t < NZC_LOS_COEFS; t++) begin
      if (fd == 0 || $fscanf(fd, "%d", value) != 1) begin
        fail("cannot read the loss-of-signal coefficients");
        break;
      end
      cfg.los_coef[t] = 16'(value);
    end
    if (fd != 0) $fclose(fd);
    $write("los coefficients for %.2f samples a symbol, roll-off %.2f:", samples_per_symbol, rolloff);
    for (int t = 0; t < NZC_LOS_COEFS; t++) begin
      logic signed [NZC_LOS_COEF_W-1:0] coef;
      coef = cfg.los_coef[t];
      $write(" %0d", coef);
    end
    $display("");
  endtask

  // tables from the coefficient generator, one file a run because runs share the build folder
  task automatic load_taps(input int k);
    string path;
    int status;
    path = $sformatf("tuner_%s_k%0d.taps", test_name, k);
    status = $system($sformatf("python3 \"$NZC_ROOT/dv/gen/nzc_tuner_coef.py\" --taps %s", path));
    if (status != 0 || nzc_tuner_model_load(path) == 0) begin
      $display("NZC_RESULT FAIL %s cannot write or load the tuner tables (%0d)", test_name, status);
      $finish;
    end
    nzc_tuner_model_reset();
  endtask

  // checks that the run compared something and that model and dut agree on totals
  task automatic close_run(input longint min_outputs);
    if (checked_outputs < min_outputs) begin
      fail($sformatf(
           "only %0d outputs compared, expected at least %0d", checked_outputs, min_outputs));
    end
  endtask

  task automatic check_sat_totals();
    if (dut_sat_total != nzc_tuner_model_saturations()) begin
      fail($sformatf("saturation total %0d, model %0d", dut_sat_total, nzc_tuner_model_saturations()));
    end
    $display("saturations counted %0d", dut_sat_total);
  endtask

  // tone through every k: level, spurs and alias rejection
  task automatic test_tone();
    real worst_alias;
    real worst_sfdr;
    real level_error;
    for (int k = 1; k <= NZC_HB_MAX; k++) begin
      real out_rate;
      real centre;
      int  n;
      int  bin_in;
      int  bin_alias;
      int  bin_fir;
      real level_in;
      real level_a;
      real level_b;
      real level_c;
      real spur;
      real sfdr;
      real alias_min;
      n = (k <= 6) ? 1024 : 512;
      out_rate = 225.0e6 / real'(1 << k);
      centre = (k % 2 == 1) ? 123.456e6 : -87.654e6;
      configure(k, centre, 0, 4, 0, 0);
      centre = nco_hz(cfg.freq);
      bin_in = int'(0.123 * n);
      bin_alias = int'(0.337 * n);
      bin_fir = int'(0.25 * n);
      tone_count = 4;
      tone_amp[0] = 8000.0;
      tone_freq[0] = centre + out_rate * real'(bin_in) / real'(n);
      tone_amp[1] = 8000.0;
      tone_freq[1] = centre + out_rate * (1.0 - real'(bin_alias) / real'(n));
      tone_amp[2] = 8000.0;
      tone_freq[2] = centre - out_rate * (1.0 - real'(bin_alias) / real'(n));
      tone_amp[3] = 8000.0;
      tone_freq[3] = centre + out_rate * (real'(1 << k) - real'(bin_fir) / real'(n));
      noise_amp = 0.0;
      nzc_spec_clear();
      nzc_spec_tone(bin_in);
      nzc_spec_tone(-bin_alias);
      nzc_spec_tone(bin_alias);
      nzc_spec_tone(-bin_fir);
      capture_on   = 1'b1;
      capture_skip = 64;
      capture_left = n;
      stim_sample  = 0;
      step(1'b1);
      while (capture_left > 0) step(1'b0);
      capture_on = 1'b0;
      nzc_spec_run();
      level_in = nzc_spec_level(bin_in);
      level_a = nzc_spec_level(-bin_alias);
      level_b = nzc_spec_level(bin_alias);
      level_c = nzc_spec_level(-bin_fir);
      spur = nzc_spec_spur();
      sfdr = level_in - spur;
      alias_min = level_in - ((level_a > level_b) ? level_a : level_b);
      if (level_in - level_c < alias_min) alias_min = level_in - level_c;
      level_error = level_in - 20.0 * $log10(8000.0 / 32768.0);
      $write("k %0d: tone %.2f dBFS (error %.3f dB), ", k, level_in, level_error);
      $display("alias rejection %.1f dB (halfband %.1f/%.1f, fir %.1f), sfdr %.1f dBc", alias_min,
               level_in - level_a, level_in - level_b, level_in - level_c, sfdr);
      if (level_error > 0.1 || level_error < -0.1) fail($sformatf("k %0d tone level", k));
      if (alias_min < 60.0) fail($sformatf("k %0d alias rejection %.1f dB", k, alias_min));
      if (sfdr < 70.0) fail($sformatf("k %0d sfdr %.1f dBc", k, sfdr));
      if (k == 1 || alias_min < worst_alias) worst_alias = alias_min;
      if (k == 1 || sfdr < worst_sfdr) worst_sfdr = sfdr;
    end
    $display("tone: worst alias rejection %.1f dB, worst sfdr %.1f dBc over k = 1..8", worst_alias,
             worst_sfdr);
    close_run(8 * 512);
  endtask

  // random traffic, bit-exact against the model
  task automatic test_bitexact(input int k);
    longint length;
    length = (k <= 4) ? 60000 : 400000;
    configure(k, 37.5e6, 6, 2, 900, 1400);
    set_los_coef(3.0, 0.25);
    tone_count = 2;
    tone_freq[0] = nco_hz(cfg.freq) + 0.07 * 225.0e6 / real'(1 << k);
    tone_amp[0] = 9000.0;
    tone_freq[1] = -201.0e6;
    tone_amp[1] = 14000.0;
    noise_amp = 6000.0;
    gap_rate = 0.01;
    ovr_rate = 0.005;
    stim_sample = 0;
    step(1'b1);
    for (int segment = 0; segment < 8; segment++) begin
      tone_amp[0] = (segment % 2 == 0) ? 9000.0 : 300.0;
      run_cycles(length / 8);
    end
    gap_rate   = 0.0;
    ovr_rate   = 0.0;
    tone_count = 0;
    noise_amp  = 0.0;
    run_cycles(2000 + (longint'(1) << (k + 3)) * 2);
    check_sat_totals();
    $display("bitexact k %0d: %0d outputs, %0d with gap, %0d with ovr", k, checked_outputs,
             gap_outputs, ovr_outputs);
    if (gap_outputs == 0 || ovr_outputs == 0) fail("no flagged output was exercised");
    if (dut_sat_total == 0) fail("no saturation was exercised");
    close_run(length >> (k + 2));
  endtask

  // nco phases of both lanes and the nco spectrum
  task automatic test_nco();
    int unsigned words[4];
    real worst;
    words[0] = 32'h1357_9BDF;
    words[1] = 32'hC0FF_EE01;
    words[2] = 32'h0000_0001;
    words[3] = 32'h7FFF_FFFF;
    worst = 200.0;
    for (int w = 0; w < 4; w++) begin
      int  cos_model;
      int  sin_model;
      int  compared;
      real sfdr;
      int  peak;
      configure(3, 0.0, 0, 4, 0, 0);
      cfg.freq   = words[w];
      tone_count = 0;
      noise_amp  = 0.0;
      nzc_spec_clear();
      compared = 0;
      step(1'b1);
      // lane i of beat b carries phase (2b + i) * freq
      for (int c = 1; c < 4096 + 8; c++) begin
        if (run_cycle >= 4) begin
          for (int lane = 0; lane < 2; lane++) begin
            int unsigned phase;
            logic signed [15:0] dut_cos;
            logic signed [15:0] dut_sin;
            phase = 32'(2 * (run_cycle - 4) + lane) * words[w];
            nzc_tuner_model_sincos(phase, cos_model, sin_model);
            dut_cos = (lane == 0) ? u_dut.u_sincos0.sincos_mixer_cos_s2 :
                u_dut.u_sincos1.sincos_mixer_cos_s2;
            dut_sin = (lane == 0) ? u_dut.u_sincos0.sincos_mixer_sin_s2 :
                u_dut.u_sincos1.sincos_mixer_sin_s2;
            if (dut_cos != 16'(cos_model) || dut_sin != 16'(sin_model)) begin
              fail($sformatf(
                   "nco lane %0d beat %0d: %0d %0d, model %0d %0d",
                   lane,
                   run_cycle - 4,
                   dut_cos,
                   dut_sin,
                   cos_model,
                   sin_model
                   ));
            end
            if (compared < 4096) begin
              nzc_spec_push(int'(dut_cos), -int'(dut_sin));
              compared++;
            end
          end
        end
        step(1'b0);
      end
      nzc_spec_run();
      peak = nzc_spec_peak();
      nzc_spec_tone(peak);
      sfdr = nzc_spec_level(peak) - nzc_spec_spur();
      if (w < 2) begin
        $display("nco word 0x%08h: %0d samples compared, sfdr %.1f dBc", words[w], compared, sfdr);
      end else begin
        $display("nco word 0x%08h: %0d samples compared", words[w], compared);
      end
      if (w < 2 && sfdr < 70.0) fail($sformatf("nco sfdr %.1f dBc", sfdr));
      if (w < 2 && sfdr < worst) worst = sfdr;
      if (compared < 4096) fail("nco comparison incomplete");
    end
    $display("nco: worst sfdr %.1f dBc", worst);
  endtask

  // loss of signal: assert and release latency, bit-exact against the model
  task automatic test_los(input int mode);
    int k;
    int wlog;
    int las;
    int lrel;
    real out_rate;
    real centre;
    real symbols_per_cycle;
    longint change_cycle;
    longint assert_latency;
    longint release_latency;
    real full_amp;
    k = 3;
    wlog = (mode == 1) ? 5 : 7;
    out_rate = 225.0e6 / real'(1 << k);
    // 2 samples a symbol, 4 in the near-neighbour case
    symbols_per_cycle = 1.0 / real'(1 << (k + 1)) / ((mode == 2) ? 4.0 : 2.0);
    case (mode)
      0: begin
        las  = 600;
        lrel = 1200;
      end
      1: begin
        las  = 150;
        lrel = 300;
      end
      default: begin
        las  = 244;
        lrel = 390;
      end
    endcase
    configure(k, 250.0e6, 0, wlog, las, lrel);
    if (mode == 2) set_los_coef(4.0, 0.2);
    else set_los_coef(2.0, 0.35);
    centre = nco_hz(cfg.freq);
    tone_count = 1;
    tone_freq[0] = centre + 0.05 * out_rate;
    tone_amp[0] = (mode == 0) ? 8000.0 : 4000.0;
    if (mode == 1) begin
      tone_count   = 3;
      tone_freq[1] = centre + 0.42 * out_rate;
      tone_freq[2] = centre - 0.42 * out_rate;
      tone_amp[1]  = 8000.0;
      tone_amp[2]  = 8000.0;
    end else if (mode == 2) begin
      tone_count   = 3;
      tone_freq[1] = centre + 0.20 * out_rate;
      tone_freq[2] = centre - 0.22 * out_rate;
      tone_amp[1]  = 8000.0;
      tone_amp[2]  = 8000.0;
    end
    noise_amp   = 50.0;
    stim_sample = 0;
    step(1'b1);
    run_cycles(30000);
    if (tuner_buf_los) fail("los asserted with the carrier present");

    // fade by 30 dB
    tone_amp[0] = tone_amp[0] / 31.6;
    change_cycle = run_cycle;
    assert_latency = -1;
    for (int c = 0; c < 60000 && assert_latency < 0; c++) begin
      step(1'b0);
      if (tuner_buf_los) assert_latency = run_cycle - change_cycle;
    end
    if (assert_latency < 0) begin
      fail($sformatf(
           "los never asserted after the fade (power %0d, assert below %0d)",
           tuner_regs_stat.power,
           las
           ));
    end else begin
      $display("los assert latency %0d cycles = %.1f symbols (power %0d)", assert_latency,
               real'(assert_latency) * symbols_per_cycle, tuner_regs_stat.power);
      if (real'(assert_latency) * symbols_per_cycle > 512.0)
        fail("los assert later than 512 symbols");
      run_cycles(10000);

      // a level inside the hysteresis band keeps the state
      full_amp = tone_amp[0] * 31.6;
      tone_amp[0] = $sqrt(real'(las + lrel) / 2.0 * 32768.0);
      for (int c = 0; c < 20000; c++) begin
        step(1'b0);
        if (!tuner_buf_los) begin
          fail($sformatf(
               "los released inside the hysteresis band (power %0d)", tuner_regs_stat.power));
          break;
        end
      end
      $display("power inside the hysteresis band %0d, los held", tuner_regs_stat.power);
      tone_amp[0] = full_amp;
      change_cycle = run_cycle;
      release_latency = -1;
      for (int c = 0; c < 60000 && release_latency < 0; c++) begin
        step(1'b0);
        if (!tuner_buf_los) release_latency = run_cycle - change_cycle;
      end
      if (release_latency < 0) fail("los never released");
      else
        $display(
            "los release latency %0d cycles = %.1f symbols (power %0d)",
            release_latency,
            real'(release_latency) * symbols_per_cycle,
            tuner_regs_stat.power
        );
    end
    close_run(1000);
  endtask

  // epoch flush, retune, stop and start
  task automatic test_epoch();
    longint valid_while_stopped;
    configure(2, 60.0e6, 2, 3, 100, 200);
    tone_count = 1;
    tone_freq[0] = 61.0e6;
    tone_amp[0] = 12000.0;
    noise_amp = 500.0;
    stim_sample = 0;
    step(1'b1);
    run_cycles(5000);

    // retune in mid-stream
    cfg.freq = nco_word(-30.0e6);
    cfg.hb_count = 4'd5;
    tone_freq[0] = -29.9e6;
    step(1'b1);
    run_cycles(9000);

    // stop, then start with a new setting
    cfg.enable = 1'b0;
    valid_while_stopped = 0;
    for (int c = 0; c < 3000; c++) begin
      step(1'b0);
      valid_while_stopped += longint'(tuner_buf_valid);
    end
    if (valid_while_stopped != 0) fail("output while stopped");
    cfg.enable = 1'b1;
    cfg.hb_count = 4'd1;
    cfg.freq = nco_word(61.0e6);
    tone_freq[0] = 61.2e6;
    step(1'b1);
    run_cycles(3000);

    // epoch while disabled, enable in a later cycle
    cfg.enable = 1'b0;
    run_cycles(50);
    cfg.hb_count = 4'd3;
    step(1'b1);
    run_cycles(20);
    cfg.enable = 1'b1;
    run_cycles(4000);

    // a gap of enable inside an epoch only pauses the tuner
    cfg.enable = 1'b0;
    run_cycles(37);
    cfg.enable = 1'b1;
    run_cycles(4000);
    $display("epoch: %0d outputs, %0d marked epoch", checked_outputs, epoch_outputs);
    if (epoch_outputs != 4) fail($sformatf("%0d epoch marks, expected 4", epoch_outputs));
    close_run(1000);
  endtask

  // RETUNE of a running tuner to a new halfband count, down and up, at random points of the cadence
  task automatic test_retune();
    int counts[8] = '{6, 1, 8, 2, 5, 3, 7, 1};
    int epochs;
    configure(counts[0], 40.0e6, 2, 3, 100, 200);
    tone_count = 1;
    tone_freq[0] = 41.0e6;
    tone_amp[0] = 10000.0;
    noise_amp = 500.0;
    stim_sample = 0;
    step(1'b1);
    epochs = 1;
    run_cycles(3000 + longint'(rnd() % 500));
    for (int i = 1; i < 8; i++) begin
      cfg.hb_count = NZC_HB_W'(counts[i]);
      cfg.freq = nco_word(40.0e6 + 1.0e6 * real'(i));
      tone_freq[0] = 40.3e6 + 1.0e6 * real'(i);
      step(1'b1);
      epochs++;
      run_cycles((longint'(1) << (counts[i] + 1)) * 64 + longint'(rnd() % 300));
    end
    $display("retune: %0d outputs, %0d marked epoch", checked_outputs, epoch_outputs);
    if (epoch_outputs != epochs) fail($sformatf("%0d epoch marks, expected %0d", epoch_outputs, epochs));
    close_run(300);
  endtask

  // a tuner never started keeps the power-up values of its sine and cosine registers, which can be any
  // value, -32768 included; they are set here as a random initial state may leave them
  task automatic test_power_up();
    cfg.enable = 1'b0;
    u_dut.u_sincos0.sin_coarse_s2 = 16'sh8000;
    u_dut.u_sincos0.sin_step_s2 = '0;
    u_dut.u_sincos0.cos_coarse_s2 = 16'sh8000;
    u_dut.u_sincos0.cos_step_s2 = '0;
    u_dut.u_sincos1.sin_coarse_s2 = 16'sh8000;
    u_dut.u_sincos1.sin_step_s2 = '0;
    u_dut.u_sincos1.cos_coarse_s2 = 16'sh8000;
    u_dut.u_sincos1.cos_step_s2 = '0;
    run_cycles(200);
    for (int lane = 0; lane < NZC_BEAT_SAMPLES; lane++) begin
      if (u_dut.sincos_mixer_cos_s3[lane] != -16'sd32768 ||
          u_dut.sincos_mixer_sin_s3[lane] != -16'sd32768)
        fail($sformatf("lane %0d: sine and cosine %0d %0d, not the value set", lane,
                       u_dut.sincos_mixer_sin_s3[lane], u_dut.sincos_mixer_cos_s3[lane]));
    end
    configure(2, -70.0e6, 1, 3, 0, 0);
    tone_count = 1;
    tone_freq[0] = -69.5e6;
    tone_amp[0] = 10000.0;
    stim_sample = 0;
    step(1'b1);
    run_cycles(4000);
    close_run(400);
  endtask

  // stream gaps, cadence across them
  task automatic test_gap();
    configure(2, -120.0e6, 1, 3, 0, 0);
    tone_count = 1;
    tone_freq[0] = -119.0e6;
    tone_amp[0] = 10000.0;
    noise_amp = 1000.0;
    gap_rate = 0.003;
    stim_sample = 0;
    step(1'b1);
    run_cycles(20000);
    gap_rate = 0.3;
    run_cycles(200);
    gap_rate = 0.0;
    run_cycles(2000);
    $display("gap: %0d outputs, %0d with gap", checked_outputs, gap_outputs);
    if (gap_outputs == 0) fail("no gap flag seen");
    close_run(2000);
  endtask

  // exact cadence within an epoch
  always @(posedge clk) begin
    if (epoch) begin
      last_valid_cycle <= -1;
    end else if (tuner_buf_valid) begin
      if (last_valid_cycle >= 0 &&
          run_cycle - last_valid_cycle != (longint'(1) << (cfg.hb_count + 1))) begin
        fail($sformatf("output spacing %0d cycles", run_cycle - last_valid_cycle));
      end
      last_valid_cycle <= run_cycle;
    end
  end

  initial begin
    int k;
    errors = 0;
    cycles = 0;
    run_cycle = 0;
    checked_outputs = 0;
    dut_sat_total = 0;
    gap_outputs = 0;
    ovr_outputs = 0;
    epoch_outputs = 0;
    last_valid_cycle = -1;
    capture_on = 1'b0;
    tone_count = 0;
    noise_amp = 0.0;
    gap_rate = 0.0;
    ovr_rate = 0.0;
    rng_state = 32'h1234_5678;
    if (!$value$plusargs("test=%s", test_name)) test_name = "tone";
    if (!$value$plusargs("k=%d", k)) k = 1;
    load_taps(k);
    beat = '0;
    cfg = '0;
    epoch = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    case (test_name)
      "tone": test_tone();
      "bitexact": begin
        test_name = $sformatf("bitexact_k%0d", k);
        test_bitexact(k);
      end
      "nco": test_nco();
      "los": test_los(0);
      "los_neighbours": test_los(1);
      "los_neighbours_near": test_los(2);
      "epoch": test_epoch();
      "gap": test_gap();
      "retune": test_retune();
      "power_up": test_power_up();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    if (errors == 0) $display("NZC_RESULT PASS %s", test_name);
    else $display("NZC_RESULT FAIL %s %0d errors", test_name, errors);
    $finish;
  end

endmodule

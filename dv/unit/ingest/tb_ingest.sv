module tb_ingest;

  import nzc_pkg::*;

  import "DPI-C" function void nzc_ingest_dpi_reset();
  import "DPI-C" function void nzc_ingest_dpi_set_counts(
    int unsigned ovr,
    int unsigned gap
  );
  import "DPI-C" function void nzc_ingest_dpi_outputs(
    output int gap,
    output int ovr,
    output int i0,
    output int q0,
    output int i1,
    output int q1,
    output longint unsigned timestamp,
    output int dc_i,
    output int dc_q,
    output int unsigned power,
    output int unsigned ovr_total,
    output int unsigned gap_total,
    output int gap_start,
    output int sat
  );
  import "DPI-C" function void nzc_ingest_dpi_inputs(
    int tvalid,
    longint unsigned tdata,
    int dc_enable,
    int dc_shift,
    int window_log2,
    int ovr_level,
    int clear
  );

  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned LATENCY = 7;
  localparam int unsigned POWER_DELAY = 7;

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

  nzc_ingest u_dut (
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

  // stimulus settings, read by the driver at every falling edge
  string run_name = "ingest";
  int dc_shift = 4;
  int window_log2 = 4;
  int dc_level[2];
  int noise;
  int spike_percent;
  int gap_percent;
  int gap_max;
  int gap_left;
  int force_valid;
  logic random_cfg;
  logic power_check;

  // checking state
  logic started = 1'b0;
  int errors;
  longint cycle;
  int ovr_expected;
  int gap_runs_expected;
  logic last_driven_valid;

  // independent power check
  longint unsigned power_sum;
  longint power_index;
  int unsigned power_expected;
  int unsigned power_pending[$];
  longint power_pending_cycle[$];
  int power_updates;
  int sat_cycles;
  int clear_cycles;
  int gap_pulses;

  initial begin
    clk = 1'b0;
    #30;
    forever #5 clk = ~clk;
  end

  task automatic fail(input string what);
    if (errors < 20) begin
      $display("error: cycle %0d: %s", cycle, what);
    end
    errors++;
  endtask

  function automatic logic [15:0] make_sample(input bit rail);
    int value;
    value = dc_level[rail] + $signed($urandom_range(2 * noise)) - noise;
    if (spike_percent != 0 && $urandom_range(99) < spike_percent) begin
      value = $urandom_range(1) != 0 ? 32767 - $urandom_range(100) : -32768 + $urandom_range(100);
    end
    if (value > 32767) begin
      value = 32767;
    end
    if (value < -32768) begin
      value = -32768;
    end
    return 16'(value);
  endfunction

  function automatic int magnitude(input logic [15:0] value);
    int signed_value;
    signed_value = int'($signed(value));
    return signed_value < 0 ? -signed_value : signed_value;
  endfunction

  // compare every output with the reference model, in reset check the reset values
  task automatic check_outputs();
    int gap;
    int ovr;
    int value[4];
    longint unsigned timestamp;
    int dc_i;
    int dc_q;
    int unsigned power;
    int unsigned ovr_total;
    int unsigned gap_total;
    int gap_start;
    int sat;
    logic [15:0] got[4];

    if (!rst_n) begin
      if (s_axis_tready !== 1'b0 || ingest_tuner_beat !== nzc_beat_t
'{gap: 1'b1, default: '0}
          || ingest_all_timestamp !== '0 || ingest_regs_stat !== '0 || ingest_regs_gap !== 1'b0 ||
              ingest_regs_sat !== '0) begin
        fail("outputs not at reset values in reset");
      end
      return;
    end

    nzc_ingest_dpi_outputs(gap, ovr, value[0], value[1], value[2], value[3], timestamp, dc_i, dc_q,
                           power, ovr_total, gap_total, gap_start, sat);
    got[0] = ingest_tuner_beat.smp[0].re;
    got[1] = ingest_tuner_beat.smp[0].im;
    got[2] = ingest_tuner_beat.smp[1].re;
    got[3] = ingest_tuner_beat.smp[1].im;
    if (s_axis_tready !== 1'b1) begin
      fail("tready low out of reset");
    end
    if (ingest_tuner_beat.gap !== 1'(gap) || ingest_tuner_beat.ovr !== 2'(ovr)) begin
      fail($sformatf(
           "gap %b ovr %b, model %0d %0d", ingest_tuner_beat.gap, ingest_tuner_beat.ovr, gap, ovr));
    end
    for (int index = 0; index < 4; index++) begin
      if (got[index] !== 16'(value[index])) begin
        fail($sformatf("value %0d is %0d, model %0d", index, $signed(got[index]), value[index]));
      end
    end
    if (ingest_all_timestamp !== timestamp) begin
      fail($sformatf("timestamp %0d, model %0d", ingest_all_timestamp, timestamp));
    end
    if (ingest_regs_stat.dc.re !== 16'(dc_i) || ingest_regs_stat.dc.im !== 16'(dc_q)) begin
      fail($sformatf(
           "dc %0d %0d, model %0d %0d", ingest_regs_stat.dc.re, ingest_regs_stat.dc.im, dc_i, dc_q
           ));
    end
    if (ingest_regs_stat.power !== power) begin
      fail($sformatf("power %0d, model %0d", ingest_regs_stat.power, power));
    end
    if (ingest_regs_stat.ovr_count !== ovr_total || ingest_regs_stat.gap_count !== gap_total) begin
      fail($sformatf(
           "counts %0d %0d, model %0d %0d",
           ingest_regs_stat.ovr_count,
           ingest_regs_stat.gap_count,
           ovr_total,
           gap_total
           ));
    end
    if (ingest_regs_gap !== 1'(gap_start) || ingest_regs_sat !== NZC_SAT_W'(sat)) begin
      fail($sformatf(
           "gap pulse %b sat %0d, model %0d %0d", ingest_regs_gap, ingest_regs_sat, gap_start, sat
           ));
    end
  endtask

  // power from the output beats, kept beside the model so a window error shared with the RTL still shows
  task automatic check_power();
    longint unsigned beat_power;
    longint unsigned mask;
    if (!rst_n) begin
      power_sum = 0;
      power_index = 0;
      power_expected = 0;
      power_pending.delete();
      power_pending_cycle.delete();
      return;
    end
    if (power_pending_cycle.size() != 0 && cycle >= power_pending_cycle[0]) begin
      power_expected = power_pending.pop_front();
      void'(power_pending_cycle.pop_front());
      power_updates += int'(power_check);
    end
    if (power_check && ingest_regs_stat.power !== power_expected) begin
      fail($sformatf("power %0d, independent %0d", ingest_regs_stat.power, power_expected));
    end
    if (!ingest_tuner_beat.gap) begin
      beat_power = 0;
      for (int index = 0; index < NZC_BEAT_SAMPLES; index++) begin
        beat_power += longint'($signed(
            ingest_tuner_beat.smp[index].re
        )) * longint'($signed(
            ingest_tuner_beat.smp[index].re
        ));
        beat_power += longint'($signed(
            ingest_tuner_beat.smp[index].im
        )) * longint'($signed(
            ingest_tuner_beat.smp[index].im
        ));
      end
      power_sum += beat_power;
      power_index++;
      mask = (64'd1 << window_log2) - 1;
      if (power_index == longint'(mask + 1)) begin
        power_pending.push_back(32'(power_sum >> (window_log2 + 1)));
        power_pending_cycle.push_back(cycle + longint'(POWER_DELAY));
        power_sum   = 0;
        power_index = 0;
      end
    end
  endtask

  // testbench process, blocking on purpose
  // verilator lint_off BLKSEQ
  always @(negedge clk) begin
    logic [15:0] sample[4];
    logic valid;

    if (started) begin
      check_outputs();
      check_power();
      sat_cycles += int'(rst_n && ingest_regs_sat != 0);
      gap_pulses += int'(rst_n && ingest_regs_gap);
      clear_cycles += int'(rst_n && regs_ingest_clear);
    end

    // the timestamp advances by two every cycle, gaps included
    if (started && rst_n && ingest_all_timestamp !== 64'(2 * cycle)) begin
      fail($sformatf("timestamp %0d", ingest_all_timestamp));
    end

    // next beat
    if (force_valid >= 0) begin
      valid = 1'(force_valid);
    end else if (gap_left > 0) begin
      valid = 1'b0;
      gap_left--;
    end else if (gap_percent != 0 && $urandom_range(99) < gap_percent) begin
      valid = 1'b0;
      gap_left = $urandom_range(gap_max - 1);
    end else begin
      valid = 1'b1;
    end
    for (int index = 0; index < 4; index++) begin
      sample[index] = make_sample(1'(index % 2));
    end
    s_axis_tvalid = valid;
    s_axis_tdata  = {sample[3], sample[2], sample[1], sample[0]};
    if (random_cfg && $urandom_range(63) == 0) begin
      regs_ingest_cfg.dc_enable = 1'($urandom_range(1));
      regs_ingest_cfg.dc_shift = 4'($urandom_range(15));
      regs_ingest_cfg.power_window_log2 = 5'($urandom_range(6));
      regs_ingest_cfg.ovr_level = 16'($urandom_range(65535));
    end
    regs_ingest_clear = random_cfg && $urandom_range(255) == 0;

    if (rst_n && started) begin
      if (valid) begin
        for (int index = 0; index < NZC_BEAT_SAMPLES; index++) begin
          if (magnitude(
                  sample[2*index]
              ) >= int'(regs_ingest_cfg.ovr_level) || magnitude(
                  sample[2*index+1]
              ) >= int'(regs_ingest_cfg.ovr_level)) begin
            ovr_expected++;
          end
        end
      end else if (last_driven_valid) begin
        gap_runs_expected++;
      end
      last_driven_valid = valid;
      nzc_ingest_dpi_inputs(int'(valid), s_axis_tdata, int'(regs_ingest_cfg.dc_enable),
                            int'(regs_ingest_cfg.dc_shift), int'(regs_ingest_cfg.power_window_log2),
                            int'(regs_ingest_cfg.ovr_level), int'(regs_ingest_clear));
      cycle++;
    end
  end
  // verilator lint_on BLKSEQ

  task automatic cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic apply_reset(input int length);
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    repeat (length) @(posedge clk);
    // release just after a rising edge, as the reset synchronizer does
    #1;
    rst_n = 1'b1;
    nzc_ingest_dpi_reset();
    cycle = 0;
    last_driven_valid = 1'b1;
    started = 1'b1;
  endtask

  // estimate progress after a step, against the first-order loop
  task automatic dc_step();
    int start_i;
    int start_q;
    int target[2];
    int groups;
    real moved;
    real expected;
    longint output_sum;
    int output_count;

    noise = 4;
    dc_level[0] = 500;
    dc_level[1] = -300;
    cycles(64 * (2 ** dc_shift) + 200);
    start_i = int'($signed(ingest_regs_stat.dc.re));
    start_q = int'($signed(ingest_regs_stat.dc.im));
    if (start_i < 500 - 4 || start_i > 500 + 4 || start_q < -300 - 4 || start_q > -300 + 4) begin
      fail($sformatf("dc estimate %0d %0d before the step", start_i, start_q));
    end

    // step, then one time constant of groups
    target[0] = 6000;
    target[1] = -4000;
    dc_level[0] = target[0];
    dc_level[1] = target[1];
    groups = 2 ** dc_shift;
    cycles(4 * groups + 10);
    moved = real'(int'($signed(ingest_regs_stat.dc.re)) - start_i) / real'(target[0] - start_i);
    expected = 1.0 - (1.0 - 1.0 / real'(2 ** dc_shift)) ** groups;
    $display("dc step: %0.3f of the step after %0d groups, first-order loop %0.3f", moved, groups,
             expected);
    if (moved < expected - 0.06 || moved > expected + 0.06) begin
      fail($sformatf("dc settling %0.3f, expected %0.3f", moved, expected));
    end

    // settled: estimate on the level, output mean near zero
    cycles(4 * 16 * groups + 100);
    if (int'($signed(
            ingest_regs_stat.dc.re
        )) - target[0] > 4 || int'($signed(
            ingest_regs_stat.dc.re
        )) - target[0] < -4 || int'($signed(
            ingest_regs_stat.dc.im
        )) - target[1] > 4 || int'($signed(
            ingest_regs_stat.dc.im
        )) - target[1] < -4) begin
      fail($sformatf(
           "dc estimate %0d %0d after settling",
           $signed(
               ingest_regs_stat.dc.re
           ),
           $signed(
               ingest_regs_stat.dc.im
           )
           ));
    end
    output_sum   = 0;
    output_count = 0;
    repeat (512) begin
      @(negedge clk);
      #1;
      if (!ingest_tuner_beat.gap) begin
        output_sum += longint'($signed(
            ingest_tuner_beat.smp[0].re
        )) + longint'($signed(
            ingest_tuner_beat.smp[1].re
        ));
        output_count += 2;
      end
    end
    if (output_sum > 4 * output_count || output_sum < -4 * output_count) begin
      fail($sformatf("output mean %0d / %0d after settling", output_sum, output_count));
    end
  endtask

  // the beat of the first cycle after reset leaves seven cycles later, uncorrected
  task automatic reset_in_traffic();
    logic [NZC_AXIS_DATA_W-1:0] first_data;
    logic first_ok;
    noise = 3000;
    gap_percent = 0;
    force_valid = 1;
    cycles(100);
    apply_reset(3);
    @(negedge clk);
    #1;
    first_data = s_axis_tdata;
    repeat (LATENCY) @(negedge clk);
    first_ok = ingest_tuner_beat.gap == 1'b0 && ingest_all_timestamp == 64'(2 * LATENCY);
    for (int index = 0; index < NZC_BEAT_SAMPLES; index++) begin
      first_ok &= ingest_tuner_beat.smp[index].re == first_data[32*index+:16];
      first_ok &= ingest_tuner_beat.smp[index].im == first_data[32*index+16+:16];
    end
    if (!first_ok) begin
      fail("first beat after reset");
    end
    force_valid = -1;
  endtask

  task automatic counter_saturation();
    // the deposit is a jump that the counter checks would flag
    $assertoff(0, u_dut.u_nzc_ingest_sva);
    @(negedge clk);
    #1;
    u_dut.ovr_count_q = 32'hffff_fffd;
    u_dut.gap_count_q = 32'hffff_fffe;
    nzc_ingest_dpi_set_counts(32'hffff_fffd, 32'hffff_fffe);
    cycles(2);
    $asserton(0, u_dut.u_nzc_ingest_sva);
    spike_percent = 30;
    gap_percent = 10;
    gap_max = 3;
    cycles(200);
    if (ingest_regs_stat.ovr_count !== '1 || ingest_regs_stat.gap_count !== '1) begin
      fail("counters did not stop at all ones");
    end
  endtask

  initial begin
    int ovr_start;
    int gap_start;
    int runs_start;
    int ovr_count_start;

    void'($value$plusargs("run=%s", run_name));
    void'($value$plusargs("dc_shift=%d", dc_shift));
    void'($value$plusargs("window=%d", window_log2));
    errors = 0;
    cycle = 0;
    noise = 2000;
    dc_level[0] = 0;
    dc_level[1] = 0;
    spike_percent = 0;
    gap_percent = 0;
    gap_max = 1;
    gap_left = 0;
    force_valid = -1;
    random_cfg = 1'b0;
    power_check = 1'b1;
    power_updates = 0;
    sat_cycles = 0;
    clear_cycles = 0;
    gap_pulses = 0;
    ovr_expected = 0;
    gap_runs_expected = 0;
    last_driven_valid = 1'b1;
    regs_ingest_cfg.dc_enable = 1'b1;
    regs_ingest_cfg.dc_shift = 4'(dc_shift);
    regs_ingest_cfg.power_window_log2 = 5'(window_log2);
    regs_ingest_cfg.ovr_level = 16'd30000;
    regs_ingest_clear = 1'b0;
    s_axis_tvalid = 1'b0;
    s_axis_tdata = '0;
    rst_n = 1'b1;
    #10 rst_n = 1'b0;
    nzc_ingest_dpi_reset();
    repeat (4) @(posedge clk);
    apply_reset(0);

    // dc removal
    dc_step();

    // overrange and saturation against a count of the driven samples
    ovr_start = ovr_expected;
    ovr_count_start = int'(ingest_regs_stat.ovr_count);
    noise = 20000;
    spike_percent = 5;
    cycles(3000);
    spike_percent = 0;
    noise = 100;
    cycles(20);
    if (int'(ingest_regs_stat.ovr_count) - ovr_count_start != ovr_expected - ovr_start ||
        ovr_expected == ovr_start) begin
      fail($sformatf(
           "overrange count %0d, driven %0d",
           int'(ingest_regs_stat.ovr_count) - ovr_count_start,
           ovr_expected - ovr_start
           ));
    end

    // gaps of one cycle, then of many
    gap_start = int'(ingest_regs_stat.gap_count);
    runs_start = gap_runs_expected;
    noise = 2000;
    gap_percent = 10;
    gap_max = 1;
    cycles(2000);
    gap_max = 40;
    cycles(4000);
    gap_percent = 0;
    gap_left = 0;
    cycles(20);
    $display("gaps: %0d runs", gap_runs_expected - runs_start);
    if (int'(ingest_regs_stat.gap_count) - gap_start != gap_runs_expected - runs_start ||
        gap_runs_expected - runs_start < 100) begin
      fail($sformatf(
           "gap count %0d, driven runs %0d",
           int'(ingest_regs_stat.gap_count) - gap_start,
           gap_runs_expected - runs_start
           ));
    end

    // reset in traffic, then a beat in the first cycle after it
    reset_in_traffic();
    cycles(500);

    // counters stop at all ones
    counter_saturation();
    spike_percent = 0;
    gap_percent = 0;

    // random configuration, clears, gaps and spikes, checked against the model only
    power_check = 1'b0;
    random_cfg = 1'b1;
    gap_percent = 3;
    gap_max = 8;
    spike_percent = 2;
    noise = 12000;
    cycles(20000);

    $display("ingest: %0d power windows checked independently, %0d cycles with saturation,",
             power_updates, sat_cycles);
    $display("ingest: %0d gap pulses, %0d clears", gap_pulses, clear_cycles);
    if (power_updates < 10 || sat_cycles == 0 || gap_pulses == 0 || clear_cycles == 0) begin
      fail("a case was not reached");
    end
    if (errors == 0) begin
      $display("NZC_RESULT PASS %s", run_name);
    end else begin
      $display("NZC_RESULT FAIL %s %0d errors", run_name, errors);
    end
    $finish;
  end

  // watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("NZC_RESULT FAIL %s watchdog", run_name);
    $finish;
  end

endmodule

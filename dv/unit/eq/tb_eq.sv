module tb_eq;
  import nzc_pkg::*;

  import "DPI-C" function int eqt_setup(
    input int variant,
    input int seed
  );
  import "DPI-C" function int eqt_modulation(input int carrier);
  import "DPI-C" function longint eqt_cfg(
    input int carrier,
    input int word
  );
  import "DPI-C" function void eqt_job(
    input int slot,
    input int carrier,
    input int fresh,
    input int lost,
    input int close,
    input int los
  );
  import "DPI-C" function int eqt_sample(
    input int slot,
    input int p
  );
  import "DPI-C" function int eqt_error(
    input int slot,
    input int q,
    output int valid,
    output int dd,
    output int known
  );
  import "DPI-C" function int eqt_check_out(
    input int slot,
    input int p,
    input int re,
    input int im,
    input int div,
    input int acq
  );
  import "DPI-C" function int eqt_check_taps(
    input int slot,
    input int p,
    input bit [NZC_EQ_TAPS*2*21-1:0] taps
  );
  import "DPI-C" function int eqt_check_save(
    input int carrier,
    input int word,
    input longint data
  );
  import "DPI-C" function int eqt_check_saved(input int carrier);
  import "DPI-C" function int eqt_finish(input longint sat_seen);
  import "DPI-C" function longint eqt_count(input int what);
  import "DPI-C" function void eqt_reset();
  import "DPI-C" function void eqt_leak(
    input int carrier,
    input int leak
  );
  import "DPI-C" function int eqt_centre_angle(
    input int carrier,
    input int what
  );

  localparam int unsigned CARRIERS = 2;
  localparam int unsigned ERR_RING = 32;
  localparam time HALF_PERIOD = 1111ps;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  string run_name;

  always #(HALF_PERIOD) clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  logic timing_eq_valid;
  nzc_stage_t timing_eq_sample;
  nzc_token_t timing_eq_token;
  logic eq_carrier_valid;
  nzc_stage_t eq_carrier_sample;
  nzc_token_t eq_carrier_token;
  logic carrier_eq_err_valid;
  nzc_eq_err_t carrier_eq_err;
  logic eq_ctx_req_valid;
  nzc_ctx_req_t eq_ctx_req;
  logic ctx_eq_req_ready;
  logic ctx_eq_rsp_valid;
  nzc_ctx_rsp_t ctx_eq_rsp;
  logic eq_engine_saved_valid;
  logic [NZC_CARRIER_W-1:0] eq_engine_saved_carrier;
  logic [NZC_SAT_W-1:0] eq_regs_sat;

  nzc_eq #(
      .NZC_HAS_OQPSK(1'b1)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .timing_eq_valid        (timing_eq_valid),
      .timing_eq_sample       (timing_eq_sample),
      .timing_eq_token        (timing_eq_token),
      .eq_carrier_valid       (eq_carrier_valid),
      .eq_carrier_sample      (eq_carrier_sample),
      .eq_carrier_token       (eq_carrier_token),
      .carrier_eq_err_valid   (carrier_eq_err_valid),
      .carrier_eq_err         (carrier_eq_err),
      .eq_ctx_req_valid       (eq_ctx_req_valid),
      .eq_ctx_req             (eq_ctx_req),
      .ctx_eq_req_ready       (ctx_eq_req_ready),
      .ctx_eq_rsp_valid       (ctx_eq_rsp_valid),
      .ctx_eq_rsp             (ctx_eq_rsp),
      .eq_engine_saved_valid  (eq_engine_saved_valid),
      .eq_engine_saved_carrier(eq_engine_saved_carrier),
      .eq_regs_sat            (eq_regs_sat)
  );

  int errors = 0;
  int ready_percent;

  // context bank: configuration and state words, read data three cycles after acceptance
  logic [63:0] cfg_mem[CARRIERS][3];
  logic [63:0] state_mem[CARRIERS][32];
  logic [2:0] rsp_valid_q;
  logic [2:0][63:0] rsp_data_q;
  logic [2:0] rsp_dbe_q;
  int dbe_carrier = -1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_eq_req_ready <= 1'b0;
    end else begin
      ctx_eq_req_ready <= $urandom_range(99) < ready_percent;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_q <= '0;
    end else begin
      logic [63:0] data;
      logic dbe;
      data = 'x;
      dbe  = 1'b0;
      if (eq_ctx_req_valid && ctx_eq_req_ready) begin
        if (eq_ctx_req.carrier >= CARRIERS) begin
          $display("MISMATCH request for carrier %0d", eq_ctx_req.carrier);
          errors++;
        end else if (eq_ctx_req.write) begin
          if (eq_ctx_req.region != NZC_CTX_STATE) begin
            $display("MISMATCH write to the configuration region");
            errors++;
          end
          void'(eqt_check_save(int'(eq_ctx_req.carrier), int'(eq_ctx_req.word), eq_ctx_req.wdata));
          state_mem[eq_ctx_req.carrier][eq_ctx_req.word] <= eq_ctx_req.wdata;
        end else if (eq_ctx_req.region == NZC_CTX_CFG) begin
          data = eq_ctx_req.word < 3 ? cfg_mem[eq_ctx_req.carrier][eq_ctx_req.word[1:0]] : 64'd0;
        end else begin
          data = state_mem[eq_ctx_req.carrier][eq_ctx_req.word];
          dbe  = int'(eq_ctx_req.carrier) == dbe_carrier && eq_ctx_req.word == 5;
        end
      end
      rsp_valid_q <= {
        rsp_valid_q[1:0], eq_ctx_req_valid && ctx_eq_req_ready && !eq_ctx_req.write
      };
      rsp_data_q <= {rsp_data_q[1:0], data};
      rsp_dbe_q <= {rsp_dbe_q[1:0], dbe};
    end
  end

  assign ctx_eq_rsp_valid = rsp_valid_q[2];
  assign ctx_eq_rsp = '{rdata: rsp_data_q[2], sbe: 1'b0, dbe: rsp_dbe_q[2]};

  // the timing stream: a token, 63 idle cycles, 512 samples
  int in_slot;
  int in_index;
  int out_slot_fifo[$];
  int out_slot;
  int out_index;
  int saved_fifo[$];
  longint sat_total = 0;
  // a job cut by the reset saturates a number of times that the model does not predict
  bit sat_checked = 1'b1;
  int beats_in[$];
  int slot_carrier[8];
  longint beat_cycle_in[$];

  // reset for five cycles in the middle of a job; every carrier starts again with a fresh job
  int reset_job = -1;
  int reset_at = 0;
  bit after_reset = 1'b0;
  bit reset_done = 1'b0;

  task automatic reset_in_traffic();
    timing_eq_valid <= 1'b0;
    timing_eq_sample <= '0;
    rst_n <= 1'b0;
    repeat (5) @(posedge clk);
    out_slot_fifo.delete();
    saved_fifo.delete();
    beats_in.delete();
    beat_cycle_in.delete();
    for (int i = 0; i < ERR_RING; i++) err_pending[i] = 1'b0;
    eqt_reset();
    rst_n <= 1'b1;
    reset_done = 1'b1;
  endtask

  // ports quiet while the reset is asserted, from its second cycle on (flops start random)
  logic rst_seen_q = 1'b1;
  always @(posedge clk) begin
    rst_seen_q <= rst_n;
    if (!rst_n && !rst_seen_q && (eq_carrier_valid || eq_ctx_req_valid || eq_engine_saved_valid || eq_regs_sat != '0)) begin
      $display("MISMATCH output active during reset");
      errors++;
    end
  end

  task automatic drive_job(int slot, int carrier, int fresh, int close, int los);
    nzc_token_t token;
    token = '0;
    slot_carrier[slot%8] = carrier;
    token.job.carrier = NZC_CARRIER_W'(carrier);
    token.job.seq = 8'(slot);
    token.job.flags.close = close[0];
    token.job.flags.epoch = fresh[0];
    token.job.flags.los = los[0];
    token.modulation = nzc_mod_e'(eqt_modulation(carrier));
    token.fresh = fresh[0];
    timing_eq_valid <= 1'b1;
    timing_eq_sample <= '{tok: 1'b1, last: close[0], sym: 1'b0, evt: '0, data: '0};
    timing_eq_token <= token;
    out_slot_fifo.push_back(slot);
    if (!close) saved_fifo.push_back(carrier);
    else saved_fifo.push_back(-1 - carrier);
    @(posedge clk);
    timing_eq_valid <= 1'b0;
    timing_eq_sample <= '0;
    repeat (NZC_JOB_SWAP - 1) @(posedge clk);
    if (!close) begin
      for (int p = 0; p < NZC_JOB_OUTPUTS; p++) begin
        int packed_x;
        packed_x = eqt_sample(slot, p);
        timing_eq_valid <= 1'b1;
        timing_eq_sample <= '{
            tok: 1'b0,
            last: p == NZC_JOB_OUTPUTS - 1,
            sym: p[0],
            evt: '0,
            data: '{re: packed_x[31:16], im: packed_x[15:0]}
        };
        @(posedge clk);
        if (slot == reset_job && p == reset_at) begin
          reset_in_traffic();
          return;
        end
      end
    end else begin
      repeat (NZC_JOB_OUTPUTS) @(posedge clk);
    end
  endtask


  // input monitor: tap register against the model when each sample enters
  always @(posedge clk) begin
    if (rst_n && timing_eq_valid) begin
      beats_in.push_back({29'd0, timing_eq_sample.tok, timing_eq_sample.last, timing_eq_sample.sym});
      beat_cycle_in.push_back(longint'(cycle));
      if (timing_eq_sample.tok) begin
        in_slot  = int'(timing_eq_token.job.seq);
        in_index = 0;
        in_los   = timing_eq_token.job.flags.los;
      end else begin
        void'(eqt_check_taps(in_slot, in_index, u_dut.u_update.taps_q));
        // a job with loss of signal runs on the centre tap, and the next job of its carrier starts there
        if (in_los || (in_index == 0 && restart_pending[slot_carrier[in_slot%8]])) begin
          if (u_dut.u_update.taps_q != centre_taps()) begin
            $display("MISMATCH carrier %0d taps off the centre tap at position %0d after loss of signal",
                     slot_carrier[in_slot%8], in_index);
            errors++;
          end
          if (in_los) los_samples++;
          else restarts_checked++;
        end
        if (in_index == 0) restart_pending[slot_carrier[in_slot%8]] = in_los;
        if (in_index % 256 == 255) moved_at_check[in_slot%8][in_index/256] = main_off_centre(u_dut.u_update.taps_q);
        in_index++;
      end
    end
  end

  bit in_los;
  bit restart_pending[8];
  int los_samples = 0;
  int restarts_checked = 0;

  // main tap off the centre at the divergence checks, from the tap register (Equalizer stage, Divergence)
  bit moved_at_check[8][2];
  int moved_checks = 0;
  int unmoved_divergences = 0;

  function automatic longint tap_power(input logic signed [20:0] re, input logic signed [20:0] im);
    longint f_re;
    longint f_im;
    f_re = (longint'(re) + 16) >>> 5;
    f_im = (longint'(im) + 16) >>> 5;
    if (f_re > 32767) f_re = 32767;
    if (f_im > 32767) f_im = 32767;
    return f_re * f_re + f_im * f_im;
  endfunction

  function automatic bit main_off_centre(input logic [NZC_EQ_TAPS-1:0][1:0][20:0] taps);
    longint centre;
    centre = tap_power(taps[NZC_EQ_CENTRE][0], taps[NZC_EQ_CENTRE][1]);
    for (int j = 0; j < NZC_EQ_TAPS; j++) begin
      if (j != NZC_EQ_CENTRE && tap_power(taps[j][0], taps[j][1]) > centre) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic [NZC_EQ_TAPS-1:0][1:0][20:0] centre_taps();
    logic [NZC_EQ_TAPS-1:0][1:0][20:0] taps;
    taps = '0;
    taps[NZC_EQ_CENTRE][0] = 21'(1 << 18);
    return taps;
  endfunction

  // output monitor: latency, control bits, data and events against the model
  int err_slot[ERR_RING];
  int err_index[ERR_RING];
  bit err_pending[ERR_RING];

  always @(posedge clk) begin
    if (rst_n && eq_carrier_valid) begin
      int expected;
      longint expected_cycle;
      if (beats_in.size() == 0) begin
        $display("MISMATCH output beat without an input beat");
        errors++;
      end else begin
        expected = beats_in.pop_front();
        expected_cycle = beat_cycle_in.pop_front();
        if (longint'(cycle) != expected_cycle + NZC_EQ_LATENCY ||
            expected[2:0] != {eq_carrier_sample.tok, eq_carrier_sample.last, eq_carrier_sample.sym}) begin
          $display("MISMATCH output beat at cycle %0d: input cycle %0d", cycle, expected_cycle);
          errors++;
        end
      end
      if (eq_carrier_sample.tok) begin
        out_slot  = out_slot_fifo.pop_front();
        out_index = 0;
        if (eq_carrier_token.job.seq != 8'(out_slot)) begin
          $display("MISMATCH token sideband at the output");
          errors++;
        end
        if (eq_carrier_sample.data != '0 || eq_carrier_sample.evt != '0) begin
          $display("MISMATCH token beat with data or events");
          errors++;
        end
      end else begin
        void'(eqt_check_out(out_slot, out_index, int'(eq_carrier_sample.data.re),
                            int'(eq_carrier_sample.data.im), int'(eq_carrier_sample.evt.eq_div),
                            int'(eq_carrier_sample.evt.eq_acq)));
        // a check with DIV_EN must fire when another tap holds more energy than the centre tap
        if (out_index % 256 == 255 && cfg_mem[slot_carrier[out_slot%8]][0][46]) begin
          if (moved_at_check[out_slot%8][out_index/256]) begin
            moved_checks++;
            if (!eq_carrier_sample.evt.eq_div) begin
              $display("MISMATCH carrier %0d main tap off the centre at the check of position %0d without eq_div",
                       slot_carrier[out_slot%8], out_index);
              errors++;
            end
          end else if (eq_carrier_sample.evt.eq_div) begin
            unmoved_divergences++;
          end
        end
        err_slot[(cycle+NZC_EQ_ERR_DELAY)%ERR_RING] = out_slot;
        err_index[(cycle+NZC_EQ_ERR_DELAY)%ERR_RING] = out_index;
        err_pending[(cycle+NZC_EQ_ERR_DELAY)%ERR_RING] = 1'b1;
        out_index++;
      end
    end
  end

  // decision-directed error of the sample that left twelve cycles earlier
  always @(posedge clk) begin
    int entry;
    entry = int'((cycle + 1) % ERR_RING);
    carrier_eq_err_valid <= 1'b0;
    carrier_eq_err <= '0;
    if (rst_n && err_pending[entry]) begin
      int valid;
      int dd;
      int known;
      int packed_err;
      packed_err = eqt_error(err_slot[entry], err_index[entry], valid, dd, known);
      carrier_eq_err_valid <= valid != 0;
      carrier_eq_err.carrier <= NZC_CARRIER_W'(slot_carrier[err_slot[entry]%8]);
      carrier_eq_err.dd <= dd != 0;
      carrier_eq_err.known <= known != 0;
      carrier_eq_err.err <= '{re: packed_err[31:16], im: packed_err[15:0]};
      err_pending[entry] = 1'b0;
    end
  end

  // saved reports in job order
  always @(posedge clk) begin
    if (rst_n) begin
      sat_total += longint'(eq_regs_sat);
      if (eq_engine_saved_valid) begin
        int expected;
        expected = saved_fifo.size() != 0 ? saved_fifo.pop_front() : -100;
        if (expected >= 0 && int'(eq_engine_saved_carrier) == expected) begin
          void'(eqt_check_saved(expected));
        end else if (expected < 0 && int'(eq_engine_saved_carrier) == -1 - expected) begin
        end else begin
          $display("MISMATCH saved report for carrier %0d, expected %0d", eq_engine_saved_carrier,
                   expected);
          errors++;
        end
      end
    end
  end

  task automatic finish(bit pass, string reason);
    if (pass) $display("NZC_RESULT PASS %s", run_name);
    else $display("NZC_RESULT FAIL %s %s", run_name, reason);
    $finish;
  endtask

  initial begin
    int variant;
    int seed;
    int jobs;
    int gap;
    int fresh_job;
    int dbe_job;
    int close_job;
    int los_from;
    int los_to;
    int one_carrier;
    int model_errors;
    int last_job[CARRIERS];
    longint need;
    int leak;
    string reason;

    if (!$value$plusargs("run=%s", run_name)) run_name = "eq";
    if (!$value$plusargs("variant=%d", variant)) variant = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("jobs=%d", jobs)) jobs = 16;
    if (!$value$plusargs("gap=%d", gap)) gap = 0;
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 100;
    if (!$value$plusargs("fresh_job=%d", fresh_job)) fresh_job = -1;
    if (!$value$plusargs("dbe_job=%d", dbe_job)) dbe_job = -1;
    if (!$value$plusargs("close_job=%d", close_job)) close_job = -1;
    void'($value$plusargs("reset_job=%d", reset_job));
    void'($value$plusargs("reset_at=%d", reset_at));
    if (!$value$plusargs("los_from=%d", los_from)) los_from = -1;
    if (!$value$plusargs("los_to=%d", los_to)) los_to = -1;
    one_carrier = $test$plusargs("one_carrier");
    void'(eqt_setup(variant, seed));
    if ($value$plusargs("leak0=%d", leak)) eqt_leak(0, leak);
    if ($value$plusargs("leak1=%d", leak)) eqt_leak(1, leak);

    timing_eq_valid = 1'b0;
    timing_eq_sample = '0;
    timing_eq_token = '0;
    carrier_eq_err_valid = 1'b0;
    carrier_eq_err = '0;
    for (int i = 0; i < ERR_RING; i++) err_pending[i] = 1'b0;
    for (int c = 0; c < CARRIERS; c++) begin
      for (int w = 0; w < 3; w++) cfg_mem[c][w] = 64'(eqt_cfg(c, w));
      for (int w = 0; w < 32; w++) state_mem[c][w] = $urandom();
      last_job[c] = -1;
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    for (int j = 0; j < jobs; j++) begin
      int carrier;
      int fresh;
      int close;
      int lost;
      int los;
      carrier = one_carrier ? 0 : j % 2;
      fresh = last_job[carrier] < 0 || j == fresh_job;
      close = j == close_job;
      lost = j == dbe_job && !fresh;
      dbe_carrier = lost ? carrier : -1;
      // loss of signal on the first carrier only, so the second keeps adapting beside it
      los = carrier == 0 && j >= los_from && j <= los_to;
      eqt_job(j, carrier, fresh, lost, close, los);
      if (!close) last_job[carrier] = j;
      drive_job(j, carrier, fresh, close, los);
      if (reset_done && !after_reset) begin
        // the next token enters in the first cycle after the reset
        after_reset = 1'b1;
        for (int c = 0; c < CARRIERS; c++) last_job[c] = -1;
        sat_checked = 1'b0;
        continue;
      end
      // a carrier never has two jobs in the stage before its write-back
      if (one_carrier || gap != 0 || j == jobs - 1) begin
        timing_eq_valid <= 1'b0;
        timing_eq_sample <= '0;
        repeat (gap != 0 ? gap : 64) @(posedge clk);
      end
    end
    repeat (400) @(posedge clk);

    reason = "";
    model_errors = eqt_finish(sat_checked ? sat_total : -1);
    if (out_slot_fifo.size() != 0 || saved_fifo.size() != 0 || beats_in.size() != 0)
      reason = $sformatf(
          "%0d tokens, %0d saved reports, %0d beats missing",
          out_slot_fifo.size(),
          saved_fifo.size(),
          beats_in.size()
      );
    else if (errors != 0 || model_errors != 0)
      reason = $sformatf("%0d mismatches against the model", errors + model_errors);
    else if (los_from >= 0 && (los_samples == 0 || restarts_checked == 0))
      reason = $sformatf("%0d samples with loss of signal, %0d restarts checked", los_samples, restarts_checked);
    else if ($value$plusargs("need_dd=%d", need) && eqt_count(1) < need)
      reason = $sformatf("only %0d DD updates", eqt_count(1));
    else if ($value$plusargs("need_div=%d", need) && eqt_count(2) < need)
      reason = $sformatf("only %0d divergences", eqt_count(2));
    else if ($value$plusargs("need_acq=%d", need) && eqt_count(3) < need)
      reason = $sformatf("only %0d acquisition samples", eqt_count(3));
    else if ($value$plusargs("need_hold=%d", need) && eqt_count(4) < need)
      reason = $sformatf("only %0d held DD updates", eqt_count(4));
    else if ($value$plusargs("need_level=%d", need) && eqt_count(5) < need)
      reason = $sformatf("only %0d CMA updates waiting for the level", eqt_count(5));
    else if ($value$plusargs("need_cma=%d", need) && eqt_count(6) < need)
      reason = $sformatf("only %0d CMA updates", eqt_count(6));
    else if ($value$plusargs("need_moved=%d", need) && moved_checks < need)
      reason = $sformatf("only %0d checks found the main tap off the centre", moved_checks);
    else if ($test$plusargs("only_moved") && unmoved_divergences != 0)
      reason = $sformatf("%0d divergences with the main tap at the centre", unmoved_divergences);
    // centre tap phases in millidegrees: carrier 0 runs without the leak, carrier 1 with it
    else if ($value$plusargs("need_drift=%d", need) && eqt_centre_angle(0, 1) < need)
      reason = $sformatf("centre tap without leak turned by %0d mdeg at most", eqt_centre_angle(0, 1));
    else if ($value$plusargs("max_angle=%d", need) && eqt_centre_angle(1, 1) > need)
      reason = $sformatf("centre tap with leak turned by %0d mdeg", eqt_centre_angle(1, 1));
    finish(reason == "", reason);
  end

  initial begin
    #(longint'(HALF_PERIOD) * 2 * 3_000_000);
    $display("NZC_RESULT FAIL %s watchdog", run_name);
    $finish;
  end

endmodule

module tb_mf;
  import nzc_pkg::*;

  import "DPI-C" function void mf_model_cfg(
    input int carrier,
    input int word,
    input longint unsigned value
  );
  import "DPI-C" function void mf_model_rrc(
    input int  carrier,
    input real beta,
    input real scale
  );
  import "DPI-C" function int mf_model_coef_value(
    input int carrier,
    input int j
  );
  import "DPI-C" function void mf_model_fill(
    input int  carrier,
    input real amplitude,
    input int  seed
  );
  import "DPI-C" function int mf_model_buffer_re(
    input int carrier,
    input int index
  );
  import "DPI-C" function int mf_model_buffer_im(
    input int carrier,
    input int index
  );
  import "DPI-C" function int mf_model_job(
    input int carrier,
    input int resume,
    input int fresh,
    input int lost,
    input int los
  );
  import "DPI-C" function int mf_model_re(input int i);
  import "DPI-C" function int mf_model_im(input int i);
  import "DPI-C" function int mf_model_gain();
  import "DPI-C" function real mf_model_unit_power(
    input int carrier,
    input int resume,
    input int first,
    input int count
  );

  localparam int unsigned MAX_CARRIERS = 4;
  localparam int unsigned WATCHDOG = 2_000_000;

  logic clk;
  logic rst_n;

  // reset falls before the first clock edge, so checkers never see unreset state
  initial begin
    clk   = 1'b0;
    rst_n = 1'b1;
    #2 rst_n = 1'b0;
    #3;
    forever #1 clk = ~clk;
  end

  logic fetch_valid;
  nzc_job_t fetch_job;
  logic fetch_done;
  logic start;
  nzc_mod_e modulation;
  logic ctx_lost;
  logic rd_valid;
  nzc_buf_rd_t rd;
  logic rd_data_valid;
  logic [NZC_BUF_DATA_W-1:0] rd_data;
  logic req_valid;
  nzc_ctx_req_t req;
  logic req_ready;
  logic rsp_valid;
  nzc_ctx_rsp_t rsp;
  logic [11:0] index;
  nzc_cplx_t [3:0] window;
  logic [11:0] count;
  logic saved_valid;
  logic [NZC_CARRIER_W-1:0] saved_carrier;
  logic [NZC_SAT_W-1:0] sat;

  nzc_mf #(
    .LEAD_IDX_W(12)
  ) u_dut (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .engine_mf_fetch_valid  (fetch_valid),
    .engine_mf_fetch_job    (fetch_job),
    .mf_engine_fetch_done   (fetch_done),
    .engine_mf_start        (start),
    .mf_timing_modulation   (modulation),
    .mf_timing_ctx_lost     (ctx_lost),
    .mf_buf_rd_valid        (rd_valid),
    .mf_buf_rd              (rd),
    .buf_mf_rd_valid        (rd_data_valid),
    .buf_mf_rd_data         (rd_data),
    .mf_ctx_req_valid       (req_valid),
    .mf_ctx_req             (req),
    .ctx_mf_req_ready       (req_ready),
    .ctx_mf_rsp_valid       (rsp_valid),
    .ctx_mf_rsp             (rsp),
    .timing_mf_index        (index),
    .mf_timing_window       (window),
    .mf_timing_count        (count),
    .mf_engine_saved_valid  (saved_valid),
    .mf_engine_saved_carrier(saved_carrier),
    .mf_regs_sat            (sat)
  );

  int jobs;
  int carriers;
  int ready_percent;
  int dbe_percent;
  int los_percent;
  // loss-of-signal jobs whose write-back must repeat the gain the carrier wrote before
  bit hold_expect[MAX_CARRIERS][$];
  logic [15:0] last_written[MAX_CARRIERS];
  int holds_checked = 0;
  // jobs that start from the initial gain with the agc on, by the power of their last two blocks at unit gain
  int wide;
  real coarse_expect[MAX_CARRIERS][$];
  int coarse_checked = 0;
  real step_scale;
  int worst;
  int failures;
  string run_name;

  // buffer read port, three cycles
  logic [2:0] rd_pipe_valid;
  logic [NZC_BUF_DATA_W-1:0] rd_pipe_data[3];

  function automatic logic [NZC_BUF_DATA_W-1:0] buffer_word(input int carrier, input int addr);
    logic [NZC_BUF_DATA_W-1:0] word;
    for (int j = 0; j < 8; j++) begin
      word[32*j+:32] = {
        16'(mf_model_buffer_re(carrier, addr * 8 + j)),
        16'(mf_model_buffer_im(carrier, addr * 8 + j))
      };
    end
    return word;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_pipe_valid <= '0;
    end else begin
      rd_pipe_valid   <= {rd_pipe_valid[1:0], rd_valid};
      rd_pipe_data[0] <= rd_valid ? buffer_word(int'(rd.carrier), int'(rd.addr)) : 'x;
      rd_pipe_data[1] <= rd_pipe_data[0];
      rd_pipe_data[2] <= rd_pipe_data[1];
    end
  end

  assign rd_data_valid = rd_pipe_valid[2];
  assign rd_data = rd_pipe_data[2];

  // context bank model with optional double-bit errors on state reads
  logic [63:0] cfg_mem[MAX_CARRIERS][8];
  logic [63:0] state_mem[MAX_CARRIERS];
  logic [2:0] rsp_pipe_valid;
  logic [2:0] rsp_pipe_dbe;
  logic [63:0] rsp_pipe_data[3];
  logic inject_dbe;
  logic inject_los;

  always_ff @(posedge clk) begin
    req_ready <= ($urandom % 100) < ready_percent;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_pipe_valid <= '0;
      rsp_pipe_dbe   <= '0;
    end else begin
      rsp_pipe_valid <= {rsp_pipe_valid[1:0], req_valid && req_ready && !req.write};
      rsp_pipe_dbe <= {
        rsp_pipe_dbe[1:0],
        req_valid && req_ready && !req.write && req.region == NZC_CTX_STATE && inject_dbe
      };
      rsp_pipe_data[1] <= rsp_pipe_data[0];
      rsp_pipe_data[2] <= rsp_pipe_data[1];
      if (req_valid && req_ready) begin
        if (req.write) begin
          if (req.region != NZC_CTX_STATE || req.word != 0) begin
            $display("ERROR bad context write %p", req);
            failures++;
          end else begin
            state_mem[req.carrier] <= req.wdata;
          end
        end else if (req.region == NZC_CTX_CFG) begin
          rsp_pipe_data[0] <= cfg_mem[req.carrier][req.word[2:0]];
        end else begin
          rsp_pipe_data[0] <= state_mem[req.carrier];
        end
      end
    end
  end

  assign rsp_valid = rsp_pipe_valid[2];
  assign rsp.rdata = rsp_pipe_data[2];
  assign rsp.sbe   = 1'b0;
  assign rsp.dbe   = rsp_pipe_dbe[2];

  // engine and interpolator emulation
  int cycle;
  int slot_start;
  logic queue_valid;
  nzc_job_t queue_job;

  assign fetch_valid = queue_valid;
  assign fetch_job = queue_job;
  assign start = queue_valid && fetch_done && (cycle - slot_start >= NZC_JOB_CYCLES);

  typedef struct {
    int   carrier;
    logic fresh;
    logic close;
    logic lost;
    int   resume;
    int   start_cycle;
    int   re[1200];
    int   im[1200];
    int   count;
  } expect_t;

  expect_t pending_expect;
  expect_t current;
  logic current_valid;
  int saved_expect[MAX_CARRIERS][$];
  logic owned[MAX_CARRIERS];
  int position[MAX_CARRIERS];
  logic need_fresh[MAX_CARRIERS];
  int job_count[MAX_CARRIERS];
  int next_job;
  int idle;
  int busy;
  longint mu;
  longint step;
  int consumed;
  int checked;
  int min_margin = 1000;
  int min_lead = 1000;
  int gain_moves;

  function automatic logic [63:0] coef_word(input int carrier, input int word);
    logic [63:0] value;
    value = '0;
    for (int part = 0; part < 4; part++) begin
      if (4 * word + part < 21) begin
        value[16*part+:16] = 16'(mf_model_coef_value(carrier, 4 * word + part));
      end
    end
    return value;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      queue_valid <= 1'b0;
      slot_start <= -100000;
      next_job <= 0;
      idle <= 0;
      current_valid <= 1'b0;
      index <= '0;
    end else begin
      if (current_valid && cycle - current.start_cycle == 576 && !current.close) begin
        position[current.carrier] = (position[current.carrier] + consumed) % 4096;
      end
      if (start) begin
        expect_t e;
        e = pending_expect;
        e.start_cycle = cycle;
        if (modulation != nzc_mod_e'(e.carrier % 4) || ctx_lost != e.lost) begin
          $display("ERROR token fields of carrier %0d: modulation %0d lost %0d exp %0d", e.carrier,
                   modulation, ctx_lost, e.lost);
          failures++;
        end
        current <= e;
        current_valid <= 1'b1;
        slot_start <= cycle;
        queue_valid <= 1'b0;
        index <= '0;
        mu = worst > 0 ? 64'h3fff_ffff : 0;
        consumed = 0;
      end else if (!queue_valid && next_job < jobs && idle == 0) begin
        int carrier;
        carrier = next_job % carriers;
        if (!owned[carrier]) begin
          expect_t e;
          logic fresh;
          logic close;
          fresh = need_fresh[carrier];
          close = carriers > 1 && carrier == 1 && job_count[carrier] % 6 == 5;
          need_fresh[carrier] = close;
          job_count[carrier]++;
          inject_dbe = ($urandom % 100) < dbe_percent && !fresh;
          inject_los = !fresh && !close && ($urandom % 100) < los_percent;
          e.carrier = carrier;
          e.fresh = fresh;
          e.close = close;
          e.lost = inject_dbe;
          e.resume = position[carrier];
          if (!close) begin
            e.count = mf_model_job(carrier, e.resume, int'(fresh), int'(inject_dbe), int'(inject_los));
            for (int i = 0; i < e.count; i++) begin
              e.re[i] = mf_model_re(i);
              e.im[i] = mf_model_im(i);
            end
            saved_expect[carrier].push_back(mf_model_gain());
            hold_expect[carrier].push_back(inject_los && !inject_dbe);
            coarse_expect[carrier].push_back(
                (fresh || inject_dbe) && !inject_los && carrier != 1 ?
                mf_model_unit_power(carrier, e.resume, 384, 128) : -1.0);
          end
          pending_expect = e;
          queue_job <= '0;
          queue_job.carrier <= NZC_CARRIER_W'(carrier);
          queue_job.flags.epoch <= fresh;
          queue_job.flags.close <= close;
          queue_job.flags.los <= inject_los;
          queue_job.resume <= 12'(e.resume);
          queue_valid <= 1'b1;
          owned[carrier] = 1'b1;
          next_job <= next_job + 1;
          idle <= ($urandom % 4 == 0) ? int'($urandom % 700) : 0;
        end
      end
      if (idle > 0 && !queue_valid) idle <= idle - 1;

      // interpolator: window at 64..575, step within nominal +- 2^-6
      if (current_valid && !current.close && !start &&
          cycle - current.start_cycle >= 64 && cycle - current.start_cycle < 576) begin
        if (cycle - current.start_cycle == 64 && int'(count) < 21) begin
          $display("ERROR lead of %0d samples at slot cycle 64", count);
          failures++;
        end
        if (cycle - current.start_cycle == 64 && int'(count) < min_lead) min_lead = int'(count);
        if (int'(count) < int'(index) + 4) begin
          $display("ERROR window %0d not available (count %0d) at slot cycle %0d", index, count,
                   cycle - current.start_cycle);
          failures++;
        end
        for (int tap = 0; tap < 4; tap++) begin
          if (int'(window[tap].re) != current.re[int'(index)+tap] ||
              int'(window[tap].im) != current.im[int'(index)+tap]) begin
            if (failures < 20) begin
              $display("ERROR carrier %0d sample %0d: got (%0d,%0d) exp (%0d,%0d)",
                       current.carrier, int'(index) + tap, window[tap].re, window[tap].im,
                       current.re[int'(index)+tap], current.im[int'(index)+tap]);
            end
            failures++;
          end
        end
        checked++;
        if (int'(count) - int'(index) - 4 < min_margin) min_margin = int'(count) - int'(index) - 4;
        if (worst != 0) begin
          step = longint'(step_scale * 1073741824.0 * (1.0 + real'(worst) / 64.0));
        end else begin
          step = longint'(step_scale * 1073741824.0 *
                          (1.0 + real'(int'($urandom % 2001) - 1000) / 1000.0 / 64.0));
        end
        mu = mu + step;
        index <= index + 12'(mu >> 30);
        consumed = consumed + int'(mu >> 30);
        mu = mu & 64'h3fff_ffff;
      end

      // write-back of the gain
      if (saved_valid) begin
        int c;
        c = int'(saved_carrier);
        if (!owned[c]) begin
          $display("ERROR saved for carrier %0d that is not owned", c);
          failures++;
        end else if (saved_expect[c].size() != 0) begin
          int g;
          g = saved_expect[c].pop_front();
          if (g != int'(cfg_mem[c][1][47:32])) gain_moves++;
          if (state_mem[c][15:0] != 16'(g) || state_mem[c][63:16] != '0) begin
            $display("ERROR carrier %0d gain %h exp %h", c, state_mem[c], g);
            failures++;
          end
          if (hold_expect[c].pop_front()) begin
            holds_checked++;
            if (state_mem[c][15:0] != last_written[c]) begin
              $display("ERROR carrier %0d gain %h after loss of signal, %h before", c, state_mem[c][15:0],
                       last_written[c]);
              failures++;
            end
          end
          last_written[c] = state_mem[c][15:0];
          // the power at the saved gain lies within 9 dB of the target after a job from the initial gain
          if (coarse_expect[c].size() != 0) begin
            real unit_power;
            real ratio;
            unit_power = coarse_expect[c].pop_front();
            if (wide != 0 && unit_power >= 0.0) begin
              ratio = unit_power * (real'(state_mem[c][15:0]) / 1024.0) ** 2 / real'(cfg_mem[c][1][31:0]);
              coarse_checked++;
              $display("carrier %0d gain %0d from the initial gain: power %.3f of the target", c,
                       state_mem[c][15:0], ratio);
              if (ratio < 0.125 || ratio > 8.0) begin
                $display("ERROR carrier %0d gain %0d from the initial gain leaves the power %.3f of the target",
                         c, state_mem[c][15:0], ratio);
                failures++;
              end
            end
          end
        end
        owned[c] = 1'b0;
      end
    end
  end

  // run control
  initial begin
    if (!$value$plusargs("run=%s", run_name)) run_name = "mf";
    if (!$value$plusargs("jobs=%d", jobs)) jobs = 20;
    if (!$value$plusargs("carriers=%d", carriers)) carriers = 2;
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 70;
    if (!$value$plusargs("dbe=%d", dbe_percent)) dbe_percent = 0;
    if (!$value$plusargs("los=%d", los_percent)) los_percent = 0;
    if (!$value$plusargs("step=%f", step_scale)) step_scale = 1.5;
    if (!$value$plusargs("worst=%d", worst)) worst = 0;
    if (!$value$plusargs("wide=%d", wide)) wide = 0;

    for (int c = 0; c < carriers; c++) begin
      mf_model_rrc(c, 0.05 + 0.1 * c, c == 2 ? 4.0 : 1.0);
      // wide: carriers 0 and 3 about 20 dB below the level of the gain 1.0, carrier 2 far above
      if (wide != 0) mf_model_fill(c, c == 0 ? 600.0 : c == 3 ? 300.0 : 6000.0 + 4000.0 * c, 5 + c);
      else mf_model_fill(c, c == 3 ? 60000.0 : 6000.0 + 4000.0 * c, 5 + c);
      cfg_mem[c][0] = 64'(c % 4);
      cfg_mem[c][1] = {7'd0, 1'(c != 1), 4'd3, 4'd4, 16'(1024 + 300 * c), 32'd4_000_000};
      for (int word = 0; word < 6; word++) cfg_mem[c][word+2] = coef_word(c, word);
      for (int word = 0; word < 8; word++) mf_model_cfg(c, word, cfg_mem[c][word]);
      state_mem[c] = {$urandom, $urandom};
      position[c] = 100 + 1000 * c;
      need_fresh[c] = 1'b1;
      owned[c] = 1'b0;
    end

    failures = 0;
    cycle = 0;
    checked = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    wait (next_job == jobs);
    busy = 1;
    while (busy != 0) begin
      @(posedge clk);
      busy = 0;
      for (int c = 0; c < carriers; c++) busy += int'(owned[c]);
    end
    repeat (700) @(posedge clk);

    $display(
      "windows checked %0d, least lead at slot cycle 64 %0d, least spare samples beyond the window %0d",
      checked, min_lead, min_margin);
    $display("saved gains away from the initial gain %0d", gain_moves);
    if (los_percent != 0) $display("gains held through loss of signal %0d", holds_checked);
    if (wide != 0) $display("gains checked after a job from the initial gain %0d", coarse_checked);
    if (checked == 0 || gain_moves == 0 || (los_percent != 0 && holds_checked == 0) ||
        (wide != 0 && coarse_checked == 0))
      failures++;
    if (failures == 0) $display("NZC_RESULT PASS %s", run_name);
    else $display("NZC_RESULT FAIL %s %0d mismatches", run_name, failures);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("NZC_RESULT FAIL %s watchdog", run_name);
    $finish;
  end

endmodule

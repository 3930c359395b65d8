module tb_ctx;
  import nzc_pkg::*;

  localparam int unsigned CARRIERS = 16;
  localparam int unsigned ENGINES = NZC_NUM_ENGINES;
  localparam int unsigned BANKS = NZC_CTX_BANKS;
  localparam int unsigned LATENCY = NZC_CTX_RD_LATENCY;
  localparam int unsigned MAX_LATENCY = NZC_CTX_RD_LATENCY + 2;
  localparam int unsigned WORDS = CARRIERS * 64;
  localparam int unsigned REG_READ_BOUND = 69;
  localparam int unsigned REG_WRITE_BOUND = 134;
  localparam int unsigned WATCHDOG = 400000;

  typedef struct {
    int unsigned accept;
    logic [63:0] data;
    bit state;
    int unsigned carrier;
  } expect_t;

  typedef enum int {
    DRIVE_IDLE,
    DRIVE_RANDOM,
    DRIVE_SCRIPT,
    DRIVE_SATURATE
  } drive_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic [ENGINES-1:0][BANKS-1:0] engine_ctx_req_valid;
  nzc_ctx_req_t [ENGINES-1:0][BANKS-1:0] engine_ctx_req;
  logic [ENGINES-1:0][BANKS-1:0] ctx_engine_req_ready;
  logic [ENGINES-1:0][BANKS-1:0] ctx_engine_rsp_valid;
  nzc_ctx_rsp_t [ENGINES-1:0][BANKS-1:0] ctx_engine_rsp;
  logic regs_ctx_req_valid;
  nzc_ctx_reg_req_t regs_ctx_req;
  logic ctx_regs_req_ready;
  logic ctx_regs_rsp_valid;
  nzc_ctx_reg_rsp_t ctx_regs_rsp;
  logic sched_all_grant_valid;
  nzc_grant_t sched_all_grant;
  logic [ENGINES-1:0] engine_sched_release_valid;
  logic [ENGINES-1:0][NZC_CARRIER_W-1:0] engine_sched_release_carrier;
  logic [CARRIERS-1:0] regs_ctx_flip;
  logic [CARRIERS-1:0] ctx_regs_flip_done;
  logic [CARRIERS-1:0] ctx_buf_reset;
  logic [CARRIERS-1:0][NZC_JOB_SEQ_W-1:0] ctx_buf_reset_seq;
  logic [CARRIERS-1:0] ctx_regs_cfg_error;
  nzc_ctx_stat_t [CARRIERS-1:0] ctx_regs_stat;
  logic regs_ctx_clear;
  logic ctx_all_ready;

  nzc_ctx #(
    .NZC_NUM_CARRIERS(CARRIERS),
    .NZC_HAS_EQ      (1'b1)
  ) u_ctx (
    .clk                         (clk),
    .rst_n                       (rst_n),
    .engine_ctx_req_valid        (engine_ctx_req_valid),
    .engine_ctx_req              (engine_ctx_req),
    .ctx_engine_req_ready        (ctx_engine_req_ready),
    .ctx_engine_rsp_valid        (ctx_engine_rsp_valid),
    .ctx_engine_rsp              (ctx_engine_rsp),
    .regs_ctx_req_valid          (regs_ctx_req_valid),
    .regs_ctx_req                (regs_ctx_req),
    .ctx_regs_req_ready          (ctx_regs_req_ready),
    .ctx_regs_rsp_valid          (ctx_regs_rsp_valid),
    .ctx_regs_rsp                (ctx_regs_rsp),
    .sched_all_grant_valid       (sched_all_grant_valid),
    .sched_all_grant             (sched_all_grant),
    .engine_sched_release_valid  (engine_sched_release_valid),
    .engine_sched_release_carrier(engine_sched_release_carrier),
    .regs_ctx_flip               (regs_ctx_flip),
    .ctx_regs_flip_done          (ctx_regs_flip_done),
    .ctx_buf_reset               (ctx_buf_reset),
    .ctx_buf_reset_seq           (ctx_buf_reset_seq),
    .ctx_regs_cfg_error          (ctx_regs_cfg_error),
    .ctx_regs_stat               (ctx_regs_stat),
    .regs_ctx_clear              (regs_ctx_clear),
    .ctx_all_ready               (ctx_all_ready)
  );

  always #1 clk = !clk;

  // reference model of every word, by physical copy
  logic [63:0] model_cfg[BANKS][CARRIERS][2][16];
  logic [63:0] model_state[BANKS][CARRIERS][32];
  bit model_select[CARRIERS];

  string run_name = "ctx";
  string test_name = "traffic";
  int errors;
  int checks;
  int unsigned cycle;

  // driver state
  drive_e drive_mode[ENGINES];
  int idle_percent = 30;
  int write_percent = 40;
  int carrier_lo[ENGINES];
  int carrier_hi[ENGINES];
  nzc_ctx_req_t script_q[ENGINES][BANKS][$];
  expect_t expect_q[ENGINES][BANKS][$];
  int unsigned accepted[ENGINES][BANKS];
  int unsigned last_accept[ENGINES][BANKS];
  int unsigned last_load_rsp[ENGINES][BANKS];
  bit rsp_sbe_seen[ENGINES][BANKS];
  bit rsp_dbe_seen[ENGINES][BANKS];
  bit allow_errors;
  bit latency_seen[MAX_LATENCY+1];
  int unsigned buf_reset_pulses[CARRIERS];
  int unsigned grants_seen[CARRIERS];
  int unsigned cfg_error_pulses[CARRIERS];
  int unsigned flip_done_pulses[CARRIERS];

  task automatic fail(input string what);
    if (errors < 20) begin
      $display("error: cycle %0d: %s", cycle, what);
    end
    errors++;
  endtask

  function automatic void model_clear();
    for (int b = 0; b < BANKS; b++) begin
      for (int c = 0; c < CARRIERS; c++) begin
        for (int w = 0; w < 16; w++) begin
          model_cfg[b][c][0][w] = '0;
          model_cfg[b][c][1][w] = '0;
        end
        for (int w = 0; w < 32; w++) begin
          model_state[b][c][w] = '0;
        end
      end
    end
    for (int c = 0; c < CARRIERS; c++) begin
      model_select[c] = 1'b0;
      grants_seen[c]  = 0;
    end
  endfunction

  function automatic nzc_ctx_req_t random_req(input int engine);
    nzc_ctx_req_t req;
    req.carrier = NZC_CARRIER_W'($urandom_range(carrier_hi[engine], carrier_lo[engine]));
    req.write   = $urandom_range(99) < write_percent;
    req.wdata   = {$urandom, $urandom};
    if (req.write || $urandom_range(1) == 0) begin
      req.region = NZC_CTX_STATE;
      req.word   = 5'($urandom_range(31));
    end else begin
      req.region = NZC_CTX_CFG;
      req.word   = 5'($urandom_range(15));
    end
    return req;
  endfunction

  // engine drivers and response checkers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_ctx_req_valid <= '0;
      engine_ctx_req <= '0;
    end else begin
      for (int e = 0; e < ENGINES; e++) begin
        for (int b = 0; b < BANKS; b++) begin
          bit take;
          nzc_ctx_req_t req;
          take = !engine_ctx_req_valid[e][b] || ctx_engine_req_ready[e][b];
          if (engine_ctx_req_valid[e][b] && ctx_engine_req_ready[e][b]) begin
            req = engine_ctx_req[e][b];
            accepted[e][b]++;
            last_accept[e][b] = cycle;
            if (req.write) begin
              model_state[b][req.carrier][req.word] = req.wdata;
            end else begin
              expect_t item;
              item.accept = cycle;
              item.state = req.region == NZC_CTX_STATE;
              item.carrier = req.carrier;
              item.data = item.state ? model_state[b][req.carrier][req.word] :
                  model_cfg[b][req.carrier][model_select[req.carrier]][req.word[3:0]];
              expect_q[e][b].push_back(item);
            end
          end
          if (take) begin
            engine_ctx_req_valid[e][b] <= 1'b0;
            case (drive_mode[e])
              DRIVE_RANDOM: begin
                if ($urandom_range(99) >= idle_percent) begin
                  engine_ctx_req_valid[e][b] <= 1'b1;
                  engine_ctx_req[e][b] <= random_req(e);
                end
              end
              DRIVE_SATURATE: begin
                req = random_req(e);
                req.write = 1'b0;
                engine_ctx_req_valid[e][b] <= 1'b1;
                engine_ctx_req[e][b] <= req;
              end
              DRIVE_SCRIPT: begin
                if (script_q[e][b].size() != 0) begin
                  engine_ctx_req_valid[e][b] <= 1'b1;
                  engine_ctx_req[e][b] <= script_q[e][b].pop_front();
                end
              end
              default: begin
              end
            endcase
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int e = 0; e < ENGINES; e++) begin
        for (int b = 0; b < BANKS; b++) begin
          if (ctx_engine_rsp_valid[e][b]) begin
            checks++;
            if (expect_q[e][b].size() == 0) begin
              fail($sformatf("engine %0d bank %0d: response without request", e, b));
            end else begin
              expect_t item;
              item = expect_q[e][b].pop_front();
              last_load_rsp[e][b] = cycle;
              if (cycle - item.accept < LATENCY || cycle - item.accept > MAX_LATENCY) begin
                fail($sformatf(
                     "engine %0d bank %0d: response at %0d, accepted at %0d", e, b, cycle,
                     item.accept));
              end
              latency_seen[cycle-item.accept] = 1'b1;
              if ($isunknown(ctx_engine_rsp[e][b])) begin
                fail($sformatf("engine %0d bank %0d: unknown response", e, b));
              end
              if (ctx_engine_rsp[e][b].sbe) begin
                rsp_sbe_seen[e][b] = 1'b1;
              end
              if (ctx_engine_rsp[e][b].dbe) begin
                rsp_dbe_seen[e][b] = 1'b1;
              end
              if (!allow_errors && (ctx_engine_rsp[e][b].sbe || ctx_engine_rsp[e][b].dbe)) begin
                fail($sformatf("engine %0d bank %0d: unexpected error flag", e, b));
              end
              if (!ctx_engine_rsp[e][b].dbe && ctx_engine_rsp[e][b].rdata !== item.data) begin
                fail($sformatf(
                     "engine %0d bank %0d carrier %0d %s: read %h, expected %h",
                     e,
                     b,
                     item.carrier,
                     item.state ? "state" : "cfg",
                     ctx_engine_rsp[e][b].rdata,
                     item.data
                     ));
              end
            end
          end else if (expect_q[e][b].size() != 0 &&
                       expect_q[e][b][0].accept + MAX_LATENCY == cycle) begin
            fail($sformatf("engine %0d bank %0d: response missing", e, b));
          end
        end
      end
      for (int c = 0; c < CARRIERS; c++) begin
        buf_reset_pulses[c] += int'(ctx_buf_reset[c]);
        // the report names the carrier's last granted job
        if (ctx_buf_reset[c]) begin
          checks++;
          if (ctx_buf_reset_seq[c] != NZC_JOB_SEQ_W'(grants_seen[c] - 1)) begin
            fail($sformatf("carrier %0d: buffer reset names job %0d, last grant was job %0d", c,
                           ctx_buf_reset_seq[c], grants_seen[c] - 1));
          end
        end
        if (sched_all_grant_valid && sched_all_grant.carrier == NZC_CARRIER_W'(c)) begin
          grants_seen[c]++;
        end
        cfg_error_pulses[c] += int'(ctx_regs_cfg_error[c]);
        flip_done_pulses[c] += int'(ctx_regs_flip_done[c]);
      end
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("NZC_RESULT FAIL %s watchdog", run_name);
      $finish;
    end
  end

  // register port
  task automatic reg_access(input bit write, input int carrier, input int bank, input int word,
                            input bit half, input logic [31:0] wdata, input logic [3:0] strb,
                            output logic [31:0] rdata, output bit err, output int unsigned latency);
    int unsigned start;
    regs_ctx_req_valid <= 1'b1;
    regs_ctx_req <= '{
      write: write,
      carrier: NZC_CARRIER_W'(carrier),
      bank: nzc_bank_e'(bank),
      word: 5'(word),
      half: half,
      wdata: wdata,
      strb: strb
    };
    @(posedge clk);
    while (!ctx_regs_req_ready) begin
      @(posedge clk);
    end
    start = cycle;
    regs_ctx_req_valid <= 1'b0;
    @(posedge clk);
    while (!ctx_regs_rsp_valid) begin
      @(posedge clk);
    end
    latency = cycle - start;
    rdata = ctx_regs_rsp.rdata;
    err = ctx_regs_rsp.err;
  endtask

  // shadow access against the model
  task automatic reg_checked(input bit write, input int carrier, input int bank, input int word,
                             input bit half, input logic [31:0] wdata, input logic [3:0] strb);
    logic [31:0] rdata;
    logic [63:0] word_value;
    bit err;
    int unsigned latency;
    int copy;
    reg_access(write, carrier, bank, word, half, wdata, strb, rdata, err, latency);
    copy = !model_select[carrier];
    word_value = model_cfg[bank][carrier][copy][word];
    checks++;
    if (err || rdata !== (half ? word_value[63:32] : word_value[31:0])) begin
      fail($sformatf(
           "register %s c%0d b%0d w%0d h%0d: %h err %0d, expected %h",
           write ? "write" : "read",
           carrier,
           bank,
           word,
           half,
           rdata,
           err,
           half ? word_value[63:32] : word_value[31:0]
           ));
    end
    if (latency > (write ? REG_WRITE_BOUND : REG_READ_BOUND)) begin
      fail($sformatf("register access took %0d cycles", latency));
    end
    if (write) begin
      for (int i = 0; i < 4; i++) begin
        if (strb[i]) begin
          model_cfg[bank][carrier][copy][word][half*32+i*8+:8] = wdata[i*8+:8];
        end
      end
    end
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_engines_idle();
    bit busy;
    do begin
      @(posedge clk);
      busy = 1'b0;
      for (int e = 0; e < ENGINES; e++) begin
        for (int b = 0; b < BANKS; b++) begin
          busy |= engine_ctx_req_valid[e][b] || expect_q[e][b].size() != 0 ||
              script_q[e][b].size() != 0;
        end
      end
    end while (busy);
  endtask

  task automatic do_reset();
    regs_ctx_req_valid <= 1'b0;
    regs_ctx_req <= '0;
    sched_all_grant_valid <= 1'b0;
    sched_all_grant <= '0;
    engine_sched_release_valid <= '0;
    engine_sched_release_carrier <= '0;
    regs_ctx_flip <= '0;
    regs_ctx_clear <= 1'b0;
    for (int e = 0; e < ENGINES; e++) begin
      drive_mode[e] = DRIVE_IDLE;
    end
    rst_n <= 1'b0;
    wait_cycles(3);
    for (int e = 0; e < ENGINES; e++) begin
      for (int b = 0; b < BANKS; b++) begin
        expect_q[e][b].delete();
        script_q[e][b].delete();
      end
    end
    model_clear();
    rst_n <= 1'b1;
  endtask

  task automatic wait_ready();
    int unsigned start;
    start = cycle;
    while (!ctx_all_ready) begin
      @(posedge clk);
      for (int e = 0; e < ENGINES; e++) begin
        if (!ctx_all_ready && (|ctx_engine_req_ready[e] || ctx_regs_req_ready)) begin
          fail("ready before the initialization sweep ended");
        end
      end
    end
    checks++;
    if (cycle - start < WORDS) begin
      fail($sformatf("ready after %0d cycles, the sweep needs %0d", cycle - start, WORDS));
    end
  endtask

  // ownership and flip handshakes, as the scheduler and register block drive them
  task automatic grant(input int engine, input int carrier);
    sched_all_grant_valid <= 1'b1;
    sched_all_grant <= '{engine: NZC_ENGINE_W'(engine), carrier: NZC_CARRIER_W'(carrier)};
    @(posedge clk);
    sched_all_grant_valid <= 1'b0;
  endtask

  task automatic release_carrier(input int engine, input int carrier);
    engine_sched_release_valid[engine]   <= 1'b1;
    engine_sched_release_carrier[engine] <= NZC_CARRIER_W'(carrier);
    @(posedge clk);
    engine_sched_release_valid[engine] <= 1'b0;
  endtask

  // flip requests are dropped by this process in the cycle after the done pulse
  always @(posedge clk) begin
    for (int c = 0; c < CARRIERS; c++) begin
      if (ctx_regs_flip_done[c]) begin
        regs_ctx_flip[c] <= 1'b0;
      end
    end
  end

  // model side of a flip: the active copy becomes the old shadow, and the copy-back makes the
  // new shadow equal to it
  function automatic void model_flip(input int carrier);
    model_select[carrier] = !model_select[carrier];
    for (int b = 0; b < BANKS; b++) begin
      for (int w = 0; w < 16; w++) begin
        model_cfg[b][carrier][!model_select[carrier]][w] =
            model_cfg[b][carrier][model_select[carrier]][w];
      end
    end
  endfunction

  task automatic wait_flip_done(input int carrier, input int limit);
    int unsigned start;
    start = cycle;
    while (!ctx_regs_flip_done[carrier]) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("no flip done for carrier %0d within %0d cycles", carrier, limit));
        return;
      end
    end
    @(posedge clk);
  endtask

  // fill the shadow set of a carrier with a pattern
  task automatic write_shadow(input int carrier, input int seed);
    for (int b = 0; b < BANKS; b++) begin
      for (int w = 0; w < 16; w++) begin
        for (int h = 0; h < 2; h++) begin
          reg_checked(1'b1, carrier, b, w, h[0], 32'(seed * 1000003 + b * 4099 + w * 131 + h),
                      4'hf);
        end
      end
    end
  endtask

  task automatic read_shadow_all(input int carrier);
    for (int b = 0; b < BANKS; b++) begin
      for (int w = 0; w < 16; w++) begin
        for (int h = 0; h < 2; h++) begin
          reg_checked(1'b0, carrier, b, w, h[0], '0, '0);
        end
      end
    end
  endtask

  // engine reads of every configuration word of a carrier, checked against the model
  task automatic engine_read_cfg(input int engine, input int carrier);
    for (int b = 0; b < BANKS; b++) begin
      for (int w = 0; w < 16; w++) begin
        script_q[engine][b].push_back('{write: 1'b0, carrier: NZC_CARRIER_W'(carrier),
                                      region: NZC_CTX_CFG, word: 5'(w), wdata: '0});
      end
    end
    drive_mode[engine] = DRIVE_SCRIPT;
    wait_engines_idle();
    drive_mode[engine] = DRIVE_IDLE;
  endtask

  // hierarchical access to the macro model arrays, code bits [38:0] and [71:39]
  function automatic logic [71:0] peek(input int bank, input int addr);
    logic [77:0] both;
    case (bank)
      0:
      both = {
        u_ctx.g_bank[0].g_present.u_bank.u_ram.g_macro.g_row[0].g_col[1].g_tile.u_macro.mem[addr],
        u_ctx.g_bank[0].g_present.u_bank.u_ram.g_macro.g_row[0].g_col[0].g_tile.u_macro.mem[addr]
      };
      1:
      both = {
        u_ctx.g_bank[1].g_present.u_bank.u_ram.g_macro.g_row[0].g_col[1].g_tile.u_macro.mem[addr],
        u_ctx.g_bank[1].g_present.u_bank.u_ram.g_macro.g_row[0].g_col[0].g_tile.u_macro.mem[addr]
      };
      2:
      both = {
        u_ctx.g_bank[2].g_present.u_bank.u_ram.g_macro.g_row[0].g_col[1].g_tile.u_macro.mem[addr],
        u_ctx.g_bank[2].g_present.u_bank.u_ram.g_macro.g_row[0].g_col[0].g_tile.u_macro.mem[addr]
      };
      3:
      both = {
        u_ctx.g_bank[3].g_present.u_bank.u_ram.g_macro.g_row[0].g_col[1].g_tile.u_macro.mem[addr],
        u_ctx.g_bank[3].g_present.u_bank.u_ram.g_macro.g_row[0].g_col[0].g_tile.u_macro.mem[addr]
      };
      default:
      both = {
        u_ctx.g_bank[4].g_present.u_bank.u_ram.g_macro.g_row[0].g_col[1].g_tile.u_macro.mem[addr],
        u_ctx.g_bank[4].g_present.u_bank.u_ram.g_macro.g_row[0].g_col[0].g_tile.u_macro.mem[addr]
      };
    endcase
    peek = both[71:0];
  endfunction

  task automatic poke(input int bank, input int addr, input logic [71:0] code);
    case (bank)
      0: begin
        u_ctx.g_bank[0].g_present.u_bank.u_ram.g_macro.g_row[0].g_col[0].g_tile.u_macro.mem[addr]
            = code[38:0];
        u_ctx.g_bank[0].g_present.u_bank.u_ram.g_macro.g_row[0].g_col[1].g_tile.u_macro.mem[addr]
            = 39'(code[71:39]);
      end
      1: begin
        u_ctx.g_bank[1].g_present.u_bank.u_ram.g_macro.g_row[0].g_col[0].g_tile.u_macro.mem[addr]
            = code[38:0];
        u_ctx.g_bank[1].g_present.u_bank.u_ram.g_macro.g_row[0].g_col[1].g_tile.u_macro.mem[addr]
            = 39'(code[71:39]);
      end
      2: begin
        u_ctx.g_bank[2].g_present.u_bank.u_ram.g_macro.g_row[0].g_col[0].g_tile.u_macro.mem[addr]
            = code[38:0];
        u_ctx.g_bank[2].g_present.u_bank.u_ram.g_macro.g_row[0].g_col[1].g_tile.u_macro.mem[addr]
            = 39'(code[71:39]);
      end
      3: begin
        u_ctx.g_bank[3].g_present.u_bank.u_ram.g_macro.g_row[0].g_col[0].g_tile.u_macro.mem[addr]
            = code[38:0];
        u_ctx.g_bank[3].g_present.u_bank.u_ram.g_macro.g_row[0].g_col[1].g_tile.u_macro.mem[addr]
            = 39'(code[71:39]);
      end
      default: begin
        u_ctx.g_bank[4].g_present.u_bank.u_ram.g_macro.g_row[0].g_col[0].g_tile.u_macro.mem[addr]
            = code[38:0];
        u_ctx.g_bank[4].g_present.u_bank.u_ram.g_macro.g_row[0].g_col[1].g_tile.u_macro.mem[addr]
            = 39'(code[71:39]);
      end
    endcase
  endtask

  function automatic int cfg_addr(input int carrier, input int copy, input int word);
    return carrier * 64 + copy * 16 + word;
  endfunction

  function automatic int state_addr(input int carrier, input int word);
    return carrier * 64 + 32 + word;
  endfunction

  // one engine read of one word, returning the response
  task automatic engine_read(input int engine, input int bank, input int carrier, input bit state,
                             input int word, output nzc_ctx_rsp_t rsp);
    script_q[engine][bank].push_back('{write: 1'b0, carrier: NZC_CARRIER_W'(carrier),
                                     region: state ? NZC_CTX_STATE : NZC_CTX_CFG, word: 5'(word),
                                     wdata: '0});
    drive_mode[engine] = DRIVE_SCRIPT;
    while (!(ctx_engine_rsp_valid[engine][bank])) begin
      @(posedge clk);
    end
    rsp = ctx_engine_rsp[engine][bank];
    @(posedge clk);
    drive_mode[engine] = DRIVE_IDLE;
  endtask

  task automatic engine_write(input int engine, input int bank, input int carrier, input int word,
                              input logic [63:0] data);
    script_q[engine][bank].push_back('{write: 1'b1, carrier: NZC_CARRIER_W'(carrier),
                                     region: NZC_CTX_STATE, word: 5'(word), wdata: data});
    drive_mode[engine] = DRIVE_SCRIPT;
    wait_engines_idle();
    drive_mode[engine] = DRIVE_IDLE;
    wait_cycles(3);
  endtask

  // tests
  task automatic test_init();
    // every word through the engines and the register port, on a second reset as well
    for (int pass = 0; pass < 2; pass++) begin
      for (int c = 0; c < CARRIERS; c++) begin
        for (int b = 0; b < BANKS; b++) begin
          for (int w = 0; w < 32; w++) begin
            script_q[0][b].push_back('{write: 1'b0, carrier: NZC_CARRIER_W'(c),
                                     region: NZC_CTX_STATE, word: 5'(w), wdata: '0});
          end
          for (int w = 0; w < 16; w++) begin
            script_q[1][b].push_back('{write: 1'b0, carrier: NZC_CARRIER_W'(c),
                                     region: NZC_CTX_CFG, word: 5'(w), wdata: '0});
          end
        end
      end
      drive_mode[0] = DRIVE_SCRIPT;
      drive_mode[1] = DRIVE_SCRIPT;
      wait_engines_idle();
      for (int c = 0; c < CARRIERS; c++) begin
        read_shadow_all(c);
      end
      checks++;
      if (ctx_regs_stat[0].sbe_count != 0 || ctx_regs_stat[CARRIERS-1].dbe_count != 0) begin
        fail("errors counted after the sweep");
      end
      if (pass == 0) begin
        // traffic, then a reset in the middle of it
        drive_mode[0] = DRIVE_RANDOM;
        drive_mode[1] = DRIVE_RANDOM;
        wait_cycles(500);
        do_reset();
        wait_ready();
      end
    end
  endtask

  task automatic test_traffic();
    int unsigned stop;
    drive_mode[0] = DRIVE_RANDOM;
    drive_mode[1] = DRIVE_RANDOM;
    stop = cycle + 40000;
    while (cycle < stop) begin
      int carrier;
      int bank;
      int word;
      carrier = $urandom_range(CARRIERS - 1);
      bank = $urandom_range(BANKS - 1);
      word = $urandom_range(15);
      if ($urandom_range(1) == 0) begin
        reg_checked(1'b1, carrier, bank, word, 1'($urandom_range(1)), $urandom, 4'($urandom_range(15
                    )));
      end else begin
        reg_checked(1'b0, carrier, bank, word, 1'($urandom_range(1)), '0, '0);
      end
      if ($urandom_range(3) == 0) begin
        idle_percent = $urandom_range(90);
      end
    end
    drive_mode[0] = DRIVE_IDLE;
    drive_mode[1] = DRIVE_IDLE;
    wait_engines_idle();
    // reads taken in their acceptance cycle and reads held for a slot
    checks++;
    if (!latency_seen[LATENCY] || !latency_seen[LATENCY+1]) begin
      fail("traffic did not answer reads both at once and from the hold register");
    end
    $display("read latencies seen: 3 %0d, 4 %0d, 5 %0d", latency_seen[3], latency_seen[4],
             latency_seen[5]);
    // words 16 and above and a bank beyond FRAME are refused
    begin
      logic [31:0] rdata;
      bit err;
      int unsigned latency;
      reg_access(1'b0, 3, 1, 16, 1'b0, '0, '0, rdata, err, latency);
      checks++;
      if (!err) begin
        fail("register word 16 not refused");
      end
      reg_access(1'b1, 3, 6, 0, 1'b0, '1, 4'hf, rdata, err, latency);
      checks++;
      if (!err) begin
        fail("register bank 6 not refused");
      end
    end
  endtask

  // both engines swap on every bank in the same cycle: 8 + 12 loads and 12 saves each
  task automatic test_swap();
    int unsigned start;
    logic [31:0] rdata;
    bit err;
    int unsigned latency;
    for (int round = 0; round < 4; round++) begin
      for (int e = 0; e < ENGINES; e++) begin
        for (int b = 0; b < BANKS; b++) begin
          int carrier;
          carrier = e * 8 + round;
          for (int w = 0; w < 8; w++) begin
            script_q[e][b].push_back('{1'b0, NZC_CARRIER_W'(carrier), NZC_CTX_CFG, 5'(w * 2), '0});
          end
          for (int w = 0; w < 12; w++) begin
            script_q[e][b].push_back('{1'b0, NZC_CARRIER_W'(carrier), NZC_CTX_STATE, 5'(w), '0});
          end
          for (int w = 0; w < 12; w++) begin
            script_q[e][b].push_back('{1'b1, NZC_CARRIER_W'(carrier + 1), NZC_CTX_STATE, 5'(w + 12),
                                     {$urandom, $urandom}});
          end
        end
      end
      // a copy-back in the background on the later rounds
      if (round >= 2) begin
        regs_ctx_flip[15] <= 1'b1;
        wait_cycles(2);
      end
      start = cycle + 1;
      drive_mode[0] = DRIVE_SCRIPT;
      drive_mode[1] = DRIVE_SCRIPT;
      // a register read waits behind the swap
      fork
        begin
          wait_cycles(1);
          reg_access(1'b0, 9, round % BANKS, 3, 1'b0, '0, '0, rdata, err, latency);
        end
      join_none
      wait_engines_idle();
      wait fork;
      if (round >= 2) begin
        model_flip(15);
        wait_flip_done(15, 2000);
      end
      drive_mode[0] = DRIVE_IDLE;
      drive_mode[1] = DRIVE_IDLE;
      for (int b = 0; b < BANKS; b++) begin
        checks++;
        if (last_accept[0][b] - start > 63 || last_accept[1][b] - start > 63) begin
          fail($sformatf(
               "bank %0d swap accepted by %0d and %0d cycles",
               b,
               last_accept[0][b] - start,
               last_accept[1][b] - start
               ));
        end
      end
      checks++;
      if (latency > REG_READ_BOUND) begin
        fail($sformatf("register read behind the swap took %0d cycles", latency));
      end
      $display("swap round %0d: last accept engine 0 at %0d, engine 1 at %0d, register %0d", round,
               last_accept[0][0] - start, last_accept[1][0] - start, latency);
    end
  endtask

  // engines request every cycle on every bank; the register port still completes in bound
  task automatic test_progress();
    int unsigned worst;
    drive_mode[0] = DRIVE_SATURATE;
    drive_mode[1] = DRIVE_SATURATE;
    worst = 0;
    for (int i = 0; i < 60; i++) begin
      logic [31:0] rdata;
      bit err;
      int unsigned latency;
      bit write;
      int carrier;
      int bank;
      write = i % 2 == 1;
      carrier = $urandom_range(CARRIERS - 1);
      bank = $urandom_range(BANKS - 1);
      reg_access(write, carrier, bank, 5, 1'b1, 32'(i), 4'hf, rdata, err, latency);
      if (write) begin
        model_cfg[bank][carrier][!model_select[carrier]][5][63:32] = 32'(i);
      end
      checks++;
      if (latency > (write ? REG_WRITE_BOUND : REG_READ_BOUND)) begin
        fail($sformatf(
             "register %s under saturation took %0d cycles", write ? "write" : "read", latency));
      end
      worst = latency > worst ? latency : worst;
    end
    drive_mode[0] = DRIVE_IDLE;
    drive_mode[1] = DRIVE_IDLE;
    wait_engines_idle();
    $display("register port under saturation: worst %0d cycles", worst);
  endtask

  task automatic test_flip();
    int unsigned done_before;
    // at once: carrier 2 idle
    write_shadow(2, 1);
    engine_read_cfg(0, 2);
    regs_ctx_flip[2] <= 1'b1;
    wait_cycles(1);
    model_flip(2);
    wait_flip_done(2, 400);
    engine_read_cfg(0, 2);
    read_shadow_all(2);

    // during the carrier's own job: granted, running, command, release
    write_shadow(4, 2);
    grant(1, 4);
    engine_read_cfg(1, 4);
    done_before = flip_done_pulses[4];
    regs_ctx_flip[4] <= 1'b1;
    wait_cycles(300);
    checks++;
    if (flip_done_pulses[4] != done_before || u_ctx.select_q[4] != model_select[4]) begin
      fail("flip while the carrier is owned");
    end
    // the running job keeps the old copy
    engine_read_cfg(1, 4);
    release_carrier(1, 4);
    model_flip(4);
    wait_flip_done(4, 400);
    engine_read_cfg(0, 4);
    read_shadow_all(4);

    // at the grant: release and grant of the same carrier in one cycle
    write_shadow(5, 3);
    grant(0, 5);
    regs_ctx_flip[5] <= 1'b1;
    wait_cycles(20);
    engine_read_cfg(0, 5);
    engine_release_and_grant(0, 1, 5);
    model_flip(5);
    engine_read_cfg(1, 5);
    wait_flip_done(5, 400);
    release_carrier(1, 5);

    // a command cancelled before the release changes nothing
    write_shadow(6, 4);
    grant(0, 6);
    regs_ctx_flip[6] <= 1'b1;
    wait_cycles(10);
    regs_ctx_flip[6] <= 1'b0;
    wait_cycles(2);
    release_carrier(0, 6);
    wait_cycles(200);
    checks++;
    if (u_ctx.select_q[6] != model_select[6]) begin
      fail("cancelled flip happened");
    end
    engine_read_cfg(0, 6);

    // a request dropped during the copy-back: no done pulse, the copy-back stops, and the shadow
    // is rewritten before the next command
    write_shadow(7, 5);
    carrier_lo[0] = 8;
    carrier_lo[1] = 8;
    drive_mode[0] = DRIVE_SATURATE;
    drive_mode[1] = DRIVE_SATURATE;
    done_before   = flip_done_pulses[7];
    regs_ctx_flip[7] <= 1'b1;
    wait_cycles(1);
    model_select[7] = !model_select[7];
    wait_cycles(150);
    regs_ctx_flip[7] <= 1'b0;
    wait_cycles(3);
    checks++;
    if (flip_done_pulses[7] != done_before || u_ctx.copy_active_q ||
        u_ctx.select_q[7] != model_select[7]) begin
      fail("copy-back not stopped by a dropped request");
    end
    drive_mode[0] = DRIVE_IDLE;
    drive_mode[1] = DRIVE_IDLE;
    wait_engines_idle();
    carrier_lo[0] = 0;
    carrier_lo[1] = 0;
    for (int b = 0; b < BANKS; b++) begin
      for (int w = 0; w < 16; w++) begin
        logic [31:0] rdata;
        bit err;
        int unsigned latency;
        logic [63:0] value;
        value = {$urandom, $urandom};
        reg_access(1'b1, 7, b, w, 1'b0, value[31:0], 4'hf, rdata, err, latency);
        reg_access(1'b1, 7, b, w, 1'b1, value[63:32], 4'hf, rdata, err, latency);
        model_cfg[b][7][!model_select[7]][w] = value;
      end
    end
    regs_ctx_flip[7] <= 1'b1;
    wait_cycles(1);
    model_flip(7);
    wait_flip_done(7, 400);
    engine_read_cfg(0, 7);
    read_shadow_all(7);

    // several carriers at once, with engine traffic on other carriers
    for (int c = 8; c < 12; c++) begin
      write_shadow(c, c);
    end
    carrier_lo[0] = 0;
    carrier_hi[0] = 3;
    carrier_lo[1] = 12;
    carrier_hi[1] = 15;
    write_percent = 100;
    drive_mode[0] = DRIVE_RANDOM;
    drive_mode[1] = DRIVE_RANDOM;
    for (int c = 8; c < 12; c++) begin
      regs_ctx_flip[c] <= 1'b1;
    end
    wait_cycles(1);
    for (int c = 8; c < 12; c++) begin
      model_flip(c);
    end
    for (int c = 8; c < 12; c++) begin
      wait_flip_done(c, 2000);
    end
    drive_mode[0] = DRIVE_IDLE;
    drive_mode[1] = DRIVE_IDLE;
    wait_engines_idle();
    write_percent = 40;
    for (int c = 8; c < 12; c++) begin
      checks++;
      if (flip_done_pulses[c] != 1) begin
        fail($sformatf("carrier %0d: %0d flip done pulses", c, flip_done_pulses[c]));
      end
      engine_read_cfg(0, c);
      read_shadow_all(c);
    end
  endtask

  task automatic engine_release_and_grant(input int old_engine, input int new_engine,
                                          input int carrier);
    engine_sched_release_valid[old_engine] <= 1'b1;
    engine_sched_release_carrier[old_engine] <= NZC_CARRIER_W'(carrier);
    sched_all_grant_valid <= 1'b1;
    sched_all_grant <= '{engine: NZC_ENGINE_W'(new_engine), carrier: NZC_CARRIER_W'(carrier)};
    @(posedge clk);
    engine_sched_release_valid[old_engine] <= 1'b0;
    sched_all_grant_valid <= 1'b0;
  endtask

  task automatic test_ecc();
    nzc_ctx_rsp_t rsp;
    logic [71:0] good;
    logic [31:0] rdata;
    bit err;
    int unsigned latency;
    int addr;
    int unsigned sbe_before;
    int unsigned dbe_before;
    allow_errors = 1'b1;

    // state word, single-bit error: corrected, counted, not written back
    engine_write(0, 1, 3, 7, 64'h0123_4567_89ab_cdef);
    model_state[1][3][7] = 64'h0123_4567_89ab_cdef;
    addr = state_addr(3, 7);
    good = peek(1, addr);
    for (int bit_index = 0; bit_index < 72; bit_index += 7) begin
      sbe_before = ctx_regs_stat[3].sbe_count;
      poke(1, addr, good ^ (72'd1 << bit_index));
      engine_read(0, 1, 3, 1'b1, 7, rsp);
      wait_cycles(3);
      checks++;
      if (!rsp.sbe || rsp.dbe || rsp.rdata !== 64'h0123_4567_89ab_cdef) begin
        fail($sformatf(
             "state sbe at bit %0d: sbe %0d dbe %0d data %h", bit_index, rsp.sbe, rsp.dbe, rsp.rdata
             ));
      end
      if (ctx_regs_stat[3].sbe_count != sbe_before + 1) begin
        fail("state sbe not counted");
      end
    end
    poke(1, addr, good);

    // active configuration word, single-bit error: corrected, counted and written back
    write_shadow(7, 9);
    regs_ctx_flip[7] <= 1'b1;
    wait_cycles(1);
    model_flip(7);
    wait_flip_done(7, 400);
    for (int b = 0; b < BANKS; b++) begin
      addr = cfg_addr(7, model_select[7], 5);
      good = peek(b, addr);
      poke(b, addr, good ^ (72'd1 << (b * 13 + 2)));
      sbe_before = ctx_regs_stat[7].sbe_count;
      engine_read(1, b, 7, 1'b0, 5, rsp);
      wait_cycles(20);
      checks++;
      if (!rsp.sbe || rsp.rdata !== model_cfg[b][7][model_select[7]][5]) begin
        fail($sformatf("cfg sbe bank %0d not corrected", b));
      end
      if (peek(b, addr) !== good) begin
        fail($sformatf("cfg sbe bank %0d not written back: %h, expected %h", b, peek(b, addr), good
             ));
      end
      if (ctx_regs_stat[7].sbe_count != sbe_before + 1) begin
        fail("cfg sbe not counted");
      end
    end

    // shadow word through the register port: corrected and written back
    addr = cfg_addr(7, !model_select[7], 9);
    good = peek(2, addr);
    poke(2, addr, good ^ (72'd1 << 70));
    reg_checked(1'b0, 7, 2, 9, 1'b1, '0, '0);
    wait_cycles(5);
    checks++;
    if (peek(2, addr) !== good) begin
      fail("shadow sbe not written back");
    end

    // double-bit error in state: dbe, buffer reset pulse, counted
    addr = state_addr(3, 7);
    good = peek(1, addr);
    poke(1, addr, good ^ 72'h3);
    dbe_before = ctx_regs_stat[3].dbe_count;
    buf_reset_pulses[3] = 0;
    cfg_error_pulses[3] = 0;
    engine_read(0, 1, 3, 1'b1, 7, rsp);
    wait_cycles(4);
    checks++;
    if (!rsp.dbe || buf_reset_pulses[3] != 1 || cfg_error_pulses[3] != 0 ||
        ctx_regs_stat[3].dbe_count != dbe_before + 1) begin
      fail($sformatf(
           "state dbe: dbe %0d, %0d buffer resets, %0d cfg errors",
           rsp.dbe,
           buf_reset_pulses[3],
           cfg_error_pulses[3]
           ));
    end
    poke(1, addr, good);

    // double-bit error in the active configuration: dbe, configuration error pulse and flag
    addr = cfg_addr(7, model_select[7], 11);
    good = peek(4, addr);
    poke(4, addr, good ^ (72'h5 << 60));
    cfg_error_pulses[7] = 0;
    buf_reset_pulses[7] = 0;
    engine_read(1, 4, 7, 1'b0, 11, rsp);
    wait_cycles(4);
    checks++;
    if (!rsp.dbe || cfg_error_pulses[7] != 1 || buf_reset_pulses[7] != 0 ||
        !ctx_regs_stat[7].cfg_error) begin
      fail($sformatf(
           "cfg dbe: dbe %0d, %0d cfg errors, flag %0d",
           rsp.dbe,
           cfg_error_pulses[7],
           ctx_regs_stat[7].cfg_error
           ));
    end
    poke(4, addr, good);

    // double-bit error in the shadow: register err, repaired by writing both halves
    addr = cfg_addr(7, !model_select[7], 1);
    good = peek(0, addr);
    poke(0, addr, good ^ (72'h9 << 20));
    reg_access(1'b0, 7, 0, 1, 1'b0, '0, '0, rdata, err, latency);
    checks++;
    if (!err) begin
      fail("shadow dbe not reported");
    end
    reg_access(1'b1, 7, 0, 1, 1'b0, 32'h1111_2222, 4'hf, rdata, err, latency);
    checks++;
    if (!err) begin
      fail("write over a shadow dbe not reported");
    end
    reg_access(1'b1, 7, 0, 1, 1'b1, 32'h3333_4444, 4'hf, rdata, err, latency);
    checks++;
    if (err) begin
      fail("shadow word not repaired by the first half write");
    end
    model_cfg[0][7][!model_select[7]][1] = 64'h3333_4444_1111_2222;
    reg_checked(1'b0, 7, 0, 1, 1'b0, '0, '0);
    reg_checked(1'b0, 7, 0, 1, 1'b1, '0, '0);

    // copy-back over an active word with a single-bit error: shadow gets the corrected word and
    // the active word is written back
    write_shadow(10, 12);
    regs_ctx_flip[10] <= 1'b1;
    wait_cycles(1);
    model_flip(10);
    wait_flip_done(10, 400);
    addr = cfg_addr(10, !model_select[10], 4);
    good = peek(3, addr);
    poke(3, addr, good ^ (72'd1 << 33));
    sbe_before = ctx_regs_stat[10].sbe_count;
    regs_ctx_flip[10] <= 1'b1;
    wait_cycles(1);
    model_flip(10);
    wait_flip_done(10, 400);
    wait_cycles(10);
    checks++;
    if (peek(3, addr) !== good || ctx_regs_stat[10].sbe_count != sbe_before + 1) begin
      fail("copy-back sbe not corrected, written back and counted");
    end
    read_shadow_all(10);
    engine_read_cfg(0, 10);

    // copy-back over a double-bit error: configuration error pulse
    addr = cfg_addr(10, !model_select[10], 8);
    good = peek(1, addr);
    poke(1, addr, good ^ (72'h3 << 40));
    cfg_error_pulses[10] = 0;
    regs_ctx_flip[10] <= 1'b1;
    wait_cycles(1);
    model_flip(10);
    wait_flip_done(10, 400);
    checks++;
    if (cfg_error_pulses[10] != 1) begin
      fail($sformatf("copy-back dbe gave %0d configuration error pulses", cfg_error_pulses[10]));
    end
    // the shadow holds the data as read, the active word is repaired here
    poke(1, addr, good);
    model_cfg[1][10][!model_select[10]][8] = model_cfg[1][10][model_select[10]][8] ^ (64'h3 << 40);
    read_shadow_all(10);

    // clear
    regs_ctx_clear <= 1'b1;
    wait_cycles(1);
    regs_ctx_clear <= 1'b0;
    wait_cycles(1);
    checks++;
    if (ctx_regs_stat[7].sbe_count != 0 || ctx_regs_stat[3].dbe_count != 0 ||
        ctx_regs_stat[7].cfg_error) begin
      fail("clear left counts");
    end
    allow_errors = 1'b0;
  endtask

  initial begin
    void'($value$plusargs("run=%s", run_name));
    void'($value$plusargs("test=%s", test_name));
    carrier_lo[0] = 0;
    carrier_hi[0] = CARRIERS - 1;
    carrier_lo[1] = 0;
    carrier_hi[1] = CARRIERS - 1;
    do_reset();
    wait_ready();
    case (test_name)
      "init": test_init();
      "traffic": test_traffic();
      "swap": test_swap();
      "progress": test_progress();
      "flip": test_flip();
      "ecc": test_ecc();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    wait_engines_idle();
    wait_cycles(10);
    if (errors == 0 && checks > 0) begin
      $display("%0d checks", checks);
      $display("NZC_RESULT PASS %s", run_name);
    end else begin
      $display("NZC_RESULT FAIL %s %0d errors in %0d checks", run_name, errors, checks);
    end
    $finish;
  end

endmodule

module tb_regs;
  import nzc_pkg::*;

  import "DPI-C" function int nzc_regs_count();
  import "DPI-C" function string nzc_regs_name(input int index);
  import "DPI-C" function void nzc_regs_entry(
    input  int index,
    output int scope,
    output int offset,
    output int access,
    output int reset,
    output int mask,
    output int cond
  );
  import "DPI-C" function int unsigned nzc_regs_carrier_base(input int carrier);
  import "DPI-C" function int unsigned nzc_regs_mod_word();
  import "DPI-C" function int unsigned nzc_regs_cmd(input int which);

  localparam int unsigned CARRIERS = 16;
  localparam int unsigned DUTS = 2;
  localparam int unsigned WATCHDOG = 2000000;

  // access codes and scopes of the generated header
  localparam int ACCESS_RO = 0;
  localparam int ACCESS_RW = 1;
  localparam int ACCESS_WO = 2;
  localparam int ACCESS_W1C = 3;
  localparam int ACCESS_SH = 4;
  localparam int ACCESS_CMD = 5;
  localparam int ACCESS_CTX = 6;
  localparam int SCOPE_GLOBAL = 0;
  localparam int COND_HAS_EQ = 1;

  // register offsets used by the directed tests, taken from the header table by name
  int unsigned reg_offset[string];
  int unsigned reg_reset[string];

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int dut_sel;

  logic psel;
  logic penable;
  logic pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;

  logic [DUTS-1:0] dut_psel;
  logic [DUTS-1:0] dut_pready;
  logic [31:0] dut_prdata[DUTS];
  logic [DUTS-1:0] dut_pslverr;
  logic [DUTS-1:0] irq;
  logic [DUTS-1:0] regs_all_clear;
  nzc_ingest_cfg_t regs_ingest_cfg[DUTS];
  nzc_tuner_cfg_t [CARRIERS-1:0] regs_tuner_cfg[DUTS];
  logic [CARRIERS-1:0] regs_tuner_epoch[DUTS];
  nzc_buf_cfg_t [CARRIERS-1:0] regs_buf_cfg[DUTS];
  logic [CARRIERS-1:0] regs_buf_epoch[DUTS];
  nzc_sched_cfg_t regs_sched_cfg[DUTS];
  logic [DUTS-1:0] regs_ctx_req_valid;
  nzc_ctx_reg_req_t regs_ctx_req[DUTS];
  logic [DUTS-1:0] ctx_regs_req_ready;
  logic [DUTS-1:0] ctx_regs_rsp_valid;
  nzc_ctx_reg_rsp_t ctx_regs_rsp[DUTS];
  logic [CARRIERS-1:0] regs_ctx_flip[DUTS];
  logic [CARRIERS-1:0] ctx_regs_flip_done[DUTS];
  nzc_ring_cfg_t [CARRIERS-1:0] regs_dma_ring[DUTS];
  logic [CARRIERS-1:0][NZC_RING_IDX_W-1:0] regs_dma_rd_idx[DUTS];
  logic [CARRIERS-1:0] regs_dma_start[DUTS];
  logic [CARRIERS-1:0] regs_dma_restart[DUTS];
  nzc_axi_cfg_t regs_dma_axi_cfg[DUTS];

  // unit status driven by the testbench
  nzc_ingest_stat_t ingest_regs_stat;
  logic ingest_regs_gap;
  logic [NZC_SAT_W-1:0] ingest_regs_sat;
  logic [NZC_TS_W-1:0] ingest_all_timestamp;
  nzc_tuner_stat_t [CARRIERS-1:0] tuner_regs_stat;
  logic [CARRIERS-1:0][NZC_SAT_W-1:0] tuner_regs_sat;
  nzc_buf_stat_t [CARRIERS-1:0] buf_regs_stat;
  logic [CARRIERS-1:0] buf_regs_overflow;
  nzc_sched_stat_t sched_regs_stat;
  logic [CARRIERS-1:0][NZC_COUNT_W-1:0] sched_regs_jobs;
  logic sched_regs_overrun;
  logic [CARRIERS-1:0] ctx_regs_cfg_error;
  nzc_ctx_stat_t [CARRIERS-1:0] ctx_regs_stat;
  logic ctx_all_ready;
  logic [NZC_NUM_ENGINES-1:0] engine_regs_status_valid;
  nzc_eng_status_t [NZC_NUM_ENGINES-1:0] engine_regs_status;
  logic [NZC_NUM_ENGINES-1:0][NZC_SAT_SOURCES-1:0][NZC_SAT_W-1:0] engine_regs_sat;
  nzc_dma_stat_t [CARRIERS-1:0] dma_regs_stat;
  logic [CARRIERS-1:0] dma_regs_error;
  logic [CARRIERS-1:0] dma_regs_frame;

  for (genvar dut = 0; dut < DUTS; dut++) begin : g_dut
    assign dut_psel[dut] = psel && dut_sel == dut;

    nzc_regs #(
      .NZC_NUM_CARRIERS(CARRIERS),
      .NZC_HAS_EQ      (dut == 0),
      .NZC_HAS_OQPSK   (dut == 0)
    ) u_regs (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .psel                    (dut_psel[dut]),
      .penable                 (penable),
      .pwrite                  (pwrite),
      .paddr                   (paddr),
      .pwdata                  (pwdata),
      .pstrb                   (pstrb),
      .pprot                   (pprot),
      .pready                  (dut_pready[dut]),
      .prdata                  (dut_prdata[dut]),
      .pslverr                 (dut_pslverr[dut]),
      .irq                     (irq[dut]),
      .regs_all_clear          (regs_all_clear[dut]),
      .regs_ingest_cfg         (regs_ingest_cfg[dut]),
      .ingest_regs_stat        (ingest_regs_stat),
      .ingest_regs_gap         (ingest_regs_gap),
      .ingest_regs_sat         (ingest_regs_sat),
      .ingest_all_timestamp    (ingest_all_timestamp),
      .regs_tuner_cfg          (regs_tuner_cfg[dut]),
      .regs_tuner_epoch        (regs_tuner_epoch[dut]),
      .tuner_regs_stat         (tuner_regs_stat),
      .tuner_regs_sat          (tuner_regs_sat),
      .regs_buf_cfg            (regs_buf_cfg[dut]),
      .regs_buf_epoch          (regs_buf_epoch[dut]),
      .buf_regs_stat           (buf_regs_stat),
      .buf_regs_overflow       (buf_regs_overflow),
      .regs_sched_cfg          (regs_sched_cfg[dut]),
      .sched_regs_stat         (sched_regs_stat),
      .sched_regs_jobs         (sched_regs_jobs),
      .sched_regs_overrun      (sched_regs_overrun),
      .regs_ctx_req_valid      (regs_ctx_req_valid[dut]),
      .regs_ctx_req            (regs_ctx_req[dut]),
      .ctx_regs_req_ready      (ctx_regs_req_ready[dut]),
      .ctx_regs_rsp_valid      (ctx_regs_rsp_valid[dut]),
      .ctx_regs_rsp            (ctx_regs_rsp[dut]),
      .regs_ctx_flip           (regs_ctx_flip[dut]),
      .ctx_regs_flip_done      (ctx_regs_flip_done[dut]),
      .ctx_regs_cfg_error      (ctx_regs_cfg_error),
      .ctx_regs_stat           (ctx_regs_stat),
      .ctx_all_ready           (ctx_all_ready),
      .engine_regs_status_valid(engine_regs_status_valid),
      .engine_regs_status      (engine_regs_status),
      .engine_regs_sat         (engine_regs_sat),
      .regs_dma_ring           (regs_dma_ring[dut]),
      .regs_dma_rd_idx         (regs_dma_rd_idx[dut]),
      .regs_dma_start          (regs_dma_start[dut]),
      .regs_dma_restart        (regs_dma_restart[dut]),
      .regs_dma_axi_cfg        (regs_dma_axi_cfg[dut]),
      .dma_regs_stat           (dma_regs_stat),
      .dma_regs_error          (dma_regs_error),
      .dma_regs_frame          (dma_regs_frame)
    );

    tb_regs_ctx #(
      .CARRIERS(CARRIERS)
    ) u_ctx (
      .clk               (clk),
      .rst_n             (rst_n),
      .regs_ctx_req_valid(regs_ctx_req_valid[dut]),
      .regs_ctx_req      (regs_ctx_req[dut]),
      .ctx_regs_req_ready(ctx_regs_req_ready[dut]),
      .ctx_regs_rsp_valid(ctx_regs_rsp_valid[dut]),
      .ctx_regs_rsp      (ctx_regs_rsp[dut]),
      .regs_ctx_flip     (regs_ctx_flip[dut]),
      .ctx_regs_flip_done(ctx_regs_flip_done[dut])
    );
  end

  assign pready  = dut_pready[dut_sel];
  assign prdata  = dut_prdata[dut_sel];
  assign pslverr = dut_pslverr[dut_sel];

  always #1 clk = !clk;

  string run_name = "regs";
  string test_name = "map";
  int errors;
  int checks;
  int unsigned cycle;
  int idle_max = 2;
  int epoch_pulses[DUTS][CARRIERS];
  int start_pulses[DUTS][CARRIERS];
  int restart_pulses[DUTS][CARRIERS];
  int clear_pulses[DUTS];
  logic [63:0] write_timestamp;
  int unsigned clear_write_cycle;
  int unsigned setup_cycle;
  bit checks_dummy;

  // counter register of every saturation source, in nzc_sat_src_e order
  string sat_names[NZC_SAT_SOURCES] = '{
      "NZC_SAT_INGEST",
      "NZC_SAT_TUNER",
      "NZC_SAT_MF",
      "NZC_SAT_TIMING",
      "NZC_SAT_EQ",
      "NZC_SAT_CARRIER",
      "NZC_SAT_FRAME"
  };

  task automatic fail(input string what);
    if (errors < 20) begin
      $display("error: cycle %0d: %s", cycle, what);
    end
    errors++;
  endtask

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      fail(what);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    ingest_all_timestamp <= ingest_all_timestamp + 2;
    if (cycle > WATCHDOG) begin
      $display("NZC_RESULT FAIL %s watchdog", run_name);
      $finish;
    end
  end

  // apb protocol monitor and pulse counters
  always @(posedge clk) begin
    for (int d = 0; d < DUTS; d++) begin
      if (dut_pready[d] && !(dut_psel[d] && penable)) begin
        fail($sformatf("dut %0d: pready outside an access phase", d));
      end
      if (!rst_n && dut_pready[d]) begin
        fail($sformatf("dut %0d: pready in reset", d));
      end
      if (rst_n) begin
        for (int c = 0; c < CARRIERS; c++) begin
          epoch_pulses[d][c] += int'(regs_tuner_epoch[d][c]);
          start_pulses[d][c] += int'(regs_dma_start[d][c]);
          restart_pulses[d][c] += int'(regs_dma_restart[d][c]);
          if (regs_tuner_epoch[d][c] != regs_buf_epoch[d][c]) begin
            fail("tuner and buffer epochs differ");
          end
        end
        clear_pulses[d] += int'(regs_all_clear[d]);
      end
    end
    if (psel && penable && pready && pwrite) begin
      write_timestamp = ingest_all_timestamp;
    end
    if (psel && penable && pready && pwrite && paddr == gaddr("NZC_CLEAR")) begin
      clear_write_cycle = cycle;
    end
    if (psel && !penable) begin
      setup_cycle = cycle;
    end
  end

  // unit counters as the units keep them: a clear pulse zeroes them at the end of its cycle, and the
  // buffer high water restarts from the occupancy
  bit units_on;
  logic [NZC_BUF_IDX_W:0] occupancy[CARRIERS];

  always @(posedge clk) begin
    if (units_on && regs_all_clear[0]) begin
      ingest_regs_stat.ovr_count <= '0;
      ingest_regs_stat.gap_count <= '0;
      sched_regs_stat <= '0;
      sched_regs_jobs <= '0;
      for (int c = 0; c < CARRIERS; c++) begin
        buf_regs_stat[c].dropped_jobs <= '0;
        buf_regs_stat[c].high_water <= occupancy[c];
        dma_regs_stat[c].dropped_frames <= '0;
        ctx_regs_stat[c].sbe_count <= '0;
        ctx_regs_stat[c].dbe_count <= '0;
      end
    end
  end

  // apb master: bus values change at the falling edge and are sampled at the rising edge
  // set with the setup values and cleared at the end of the transfer, so the bus falls idle at the
  // next falling edge unless another transfer is set up in that edge
  bit apb_active;

  always @(negedge clk) begin
    if (!apb_active) begin
      psel = 1'b0;
      penable = 1'b0;
    end
  end

  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    int waits;
    repeat ($urandom_range(
      idle_max
    )) begin
      @(posedge clk);
    end
    @(negedge clk);
    apb_active = 1'b1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strb : 4'h0;
    pprot = 3'($urandom_range(7));
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    @(posedge clk);
    while (!pready) begin
      @(posedge clk);
      waits++;
      if (waits > 5000) begin
        fail($sformatf("no pready at %h", addr));
        break;
      end
    end
    rdata = prdata;
    err = pslverr;
    apb_active = 1'b0;
  endtask

  task automatic rd(input logic [15:0] addr, output logic [31:0] data, output bit err);
    apb(1'b0, addr, '0, '0, data, err);
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data, output bit err);
    logic [31:0] unused;
    apb(1'b1, addr, data, 4'hf, unused, err);
  endtask

  function automatic logic [15:0] caddr(input int carrier, input string name);
    return 16'(nzc_regs_carrier_base(carrier) + reg_offset[name]);
  endfunction

  function automatic logic [15:0] gaddr(input string name);
    return 16'(reg_offset[name]);
  endfunction

  task automatic expect_read(input logic [15:0] addr, input logic [31:0] value, input string what);
    logic [31:0] data;
    bit err;
    rd(addr, data, err);
    check(!err && data === value, $sformatf(
          "%s: read %h err %0d, expected %h", what, data, err, value));
  endtask

  task automatic expect_write(input logic [15:0] addr, input logic [31:0] value, input bit refused,
                              input string what);
    bit err;
    wr(addr, value, err);
    check(err == refused, $sformatf("%s: pslverr %0d, expected %0d", what, err, refused));
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic clear_inputs();
    ingest_regs_stat = '0;
    ingest_regs_gap = 1'b0;
    ingest_regs_sat = '0;
    ingest_all_timestamp = 64'h1234_5678_0000_0000;
    tuner_regs_stat = '0;
    tuner_regs_sat = '0;
    buf_regs_stat = '0;
    buf_regs_overflow = '0;
    sched_regs_stat = '0;
    sched_regs_jobs = '0;
    sched_regs_overrun = 1'b0;
    ctx_regs_cfg_error = '0;
    ctx_regs_stat = '0;
    ctx_all_ready = 1'b1;
    engine_regs_status_valid = '0;
    engine_regs_status = '0;
    engine_regs_sat = '0;
    dma_regs_stat = '0;
    dma_regs_error = '0;
    dma_regs_frame = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  endtask

  // every register of the description: reset value, then access type
  task automatic test_map();
    int count;
    int scope;
    int offset;
    int access;
    int reset;
    int mask;
    int cond;
    int carriers[$];
    logic [31:0] data;
    bit err;
    bit described_global[1024];
    bit described_carrier[512];
    count = nzc_regs_count();
    for (int pass = 0; pass < 2; pass++) begin
      for (int i = 0; i < count; i++) begin
        nzc_regs_entry(i, scope, offset, access, reset, mask, cond);
        carriers.delete();
        if (scope == SCOPE_GLOBAL) begin
          carriers.push_back(-1);
          described_global[offset/4] = 1'b1;
        end else begin
          carriers.push_back(0);
          carriers.push_back($urandom_range(1, CARRIERS - 2));
          carriers.push_back(CARRIERS - 1);
          described_carrier[offset/4] = 1'b1;
        end
        foreach (carriers[k]) begin
          logic [15:0] addr;
          string what;
          logic [31:0] prior;
          logic [31:0] pattern;
          addr = carriers[k] < 0 ? 16'(offset) : 16'(nzc_regs_carrier_base(carriers[k]) + offset);
          what = $sformatf("%s (carrier %0d, %h)", nzc_regs_name(i), carriers[k], addr);
          if (pass == 0) begin
            rd(addr, data, err);
            check(!err && data === 32'(reset), $sformatf(
                  "%s reset: %h err %0d, expected %h", what, data, err, reset));
            continue;
          end
          pattern = $urandom;
          case (access)
            ACCESS_RO: begin
              rd(addr, prior, err);
              wr(addr, ~prior, err);
              check(err, {what, ": write to a read-only register accepted"});
              rd(addr, data, err);
              check(!err && data === prior, {what, ": read-only register changed"});
            end
            ACCESS_RW, ACCESS_SH, ACCESS_CTX: begin
              logic [ 3:0] strb;
              logic [31:0] merged;
              rd(addr, prior, err);
              wr(addr, pattern, err);
              check(!err, {what, ": write refused"});
              expect_read(addr, pattern & mask, what);
              strb = 4'($urandom_range(15));
              apb(1'b1, addr, ~pattern, strb, data, err);
              merged = pattern;
              for (int b = 0; b < 4; b++) begin
                if (strb[b]) begin
                  merged[b*8+:8] = ~pattern[b*8+:8];
                end
              end
              expect_read(addr, merged & mask, {what, " after a strobed write"});
              wr(addr, prior, err);
            end
            ACCESS_W1C: begin
              wr(addr, '1, err);
              check(!err, {what, ": write 1 to clear refused"});
              expect_read(addr, 32'(reset), what);
            end
            ACCESS_WO: begin
              wr(addr, '0, err);
              check(!err, {what, ": write refused"});
              expect_read(addr, '0, what);
            end
            ACCESS_CMD: begin
              wr(addr, '0, err);
              check(err, {what, ": command NONE accepted"});
              expect_read(addr, '0, what);
            end
            default: fail({what, ": unknown access type"});
          endcase
        end
      end
    end

    // everything not described is refused
    for (int index = 0; index < 1024; index++) begin
      if (!described_global[index]) begin
        rd(16'(index * 4), data, err);
        check(err, $sformatf("global %h not described but answered", index * 4));
      end
    end
    for (int index = 0; index < 256; index++) begin
      if (!described_carrier[index]) begin
        rd(16'(nzc_regs_carrier_base(5) + index * 4), data, err);
        check(err, $sformatf("carrier offset %h not described but answered", index * 4));
        wr(16'(nzc_regs_carrier_base(5) + index * 4), '1, err);
        check(err, $sformatf("carrier offset %h not described but written", index * 4));
      end
    end
    for (int index = 256; index < 512; index++) begin
      if (!described_carrier[index]) begin
        rd(16'(nzc_regs_carrier_base(2) + index * 4), data, err);
        check(err, $sformatf("context offset %h not described but answered", index * 4));
      end
    end
    rd(16'(nzc_regs_carrier_base(CARRIERS)), data, err);
    check(err, "carrier window beyond the last carrier answered");

    // the lean build refuses the EQ bank
    // switch between transfers, while the bus is idle
    @(negedge clk);
    dut_sel = 1;
    for (int i = 0; i < count; i++) begin
      nzc_regs_entry(i, scope, offset, access, reset, mask, cond);
      if (cond == COND_HAS_EQ && $urandom_range(7) == 0) begin
        rd(16'(nzc_regs_carrier_base(1) + offset), data, err);
        check(err, $sformatf("lean build answered %s", nzc_regs_name(i)));
      end
    end
    @(negedge clk);
    dut_sel = 0;
  endtask

  // shadow set of a carrier with a given seed
  task automatic program_shadow(input int carrier, input int seed, input int modulation);
    bit err;
    wr(caddr(carrier, "NZC_C_TUNER_FREQ"), 32'(seed * 7919), err);
    check(!err, "TUNER_FREQ write");
    wr(caddr(carrier, "NZC_C_TUNER_CTRL"), 32'(1 + seed % 8) | 32'(seed % 16) << 4 | 32'h500, err);
    wr(caddr(carrier, "NZC_C_TUNER_LOS"), 32'(seed * 31), err);
    wr(caddr(carrier, "NZC_C_BUF_STEP"), 32'h4000_0000 + 32'(seed * 4099), err);
    wr(caddr(carrier, "NZC_C_DMA_BASE_LO"), 32'(seed) << 12, err);
    wr(caddr(carrier, "NZC_C_DMA_BASE_HI"), 32'(seed % 256), err);
    wr(caddr(carrier, "NZC_C_DMA_RING"), 32'(4 + seed % 8) | 32'(1 + seed % 5) << 16, err);
    wr(16'(nzc_regs_carrier_base(carrier) + nzc_regs_mod_word()), 32'(modulation), err);
    check(!err, "modulation write");
  endtask

  // the active set the tuner and buffer must show after START or RETUNE with that seed
  task automatic expect_active(input int carrier, input int seed, input bit enable, input bit ring);
    nzc_tuner_cfg_t tuner;
    nzc_buf_cfg_t   buffer;
    nzc_ring_cfg_t  ring_cfg;
    tuner = regs_tuner_cfg[0][carrier];
    buffer = regs_buf_cfg[0][carrier];
    ring_cfg = regs_dma_ring[0][carrier];
    check(tuner.enable == enable && buffer.enable == enable, $sformatf(
          "carrier %0d enable %0d %0d", carrier, tuner.enable, buffer.enable));
    check(
      tuner.freq == 32'(seed * 7919) && tuner.hb_count == 4'(1 + seed % 8) &&
              tuner.gain_shift == 4'(seed % 16) && tuner.los_window_log2 == 4'd5 &&
              {tuner.los_release, tuner.los_assert} == 32'(seed * 31),
      $sformatf("carrier %0d tuner settings of seed %0d", carrier, seed));
    check(buffer.hb_count == tuner.hb_count && buffer.step == 32'h4000_0000 + 32'(seed * 4099),
          $sformatf("carrier %0d buffer settings of seed %0d", carrier, seed));
    if (ring) begin
      check(
        ring_cfg.base == {8'(seed % 256), 32'(seed) << 12} &&
                ring_cfg.slots == 16'(4 + seed % 8) && ring_cfg.stride == 12'(1 + seed % 5),
        $sformatf("carrier %0d ring settings of seed %0d", carrier, seed));
    end
  endtask

  task automatic command(input int carrier, input int which, input bit refused, input string what);
    expect_write(caddr(carrier, "NZC_C_CMD"), nzc_regs_cmd(which), refused, what);
    @(posedge clk);
    @(negedge clk);
  endtask

  function automatic bit pending(input int carrier);
    return regs_ctx_flip[0][carrier];
  endfunction

  task automatic wait_not_pending(input int carrier);
    int waited;
    waited = 0;
    while (regs_ctx_flip[0][carrier] && waited < 1000) begin
      @(posedge clk);
      waited++;
    end
    check(!regs_ctx_flip[0][carrier], $sformatf("carrier %0d command never completed", carrier));
  endtask

  task automatic expect_status(input int carrier, input logic [7:0] value, input string what);
    logic [31:0] data;
    bit err;
    rd(caddr(carrier, "NZC_C_STATUS"), data, err);
    check(!err && data[7:0] === value, $sformatf(
          "%s: status %h, expected %h (enable %0d)",
          what,
          data[7:0],
          value,
          regs_tuner_cfg[0][carrier].enable
          ));
  endtask

  // STOP, then START of a different configuration in the same slot
  task automatic test_restart();
    int epochs;
    program_shadow(3, 11, NZC_MOD_QPSK);
    epochs = epoch_pulses[0][3];
    command(3, 0, 1'b0, "START");
    check(pending(3), "START did not raise the flip");
    expect_active(3, 11, 1'b1, 1'b1);
    check(epoch_pulses[0][3] == epochs + 1 && start_pulses[0][3] == 1, "START pulses");
    expect_status(3, 8'h03, "START pending");
    // a second command and a shadow write are refused while pending
    command(3, 2, 1'b1, "STOP while pending");
    expect_write(caddr(3, "NZC_C_TUNER_FREQ"), 32'h1, 1'b1, "shadow write while pending");
    expect_write(16'(nzc_regs_carrier_base(3) + 32'h400), 32'h1, 1'b1,
                 "context write while pending");
    expect_write(caddr(3, "NZC_C_DMA_RD_IDX"), 32'h7, 1'b0, "read index while pending");
    wait_not_pending(3);
    expect_status(3, 8'h01, "START completed");
    check(regs_dma_rd_idx[0][3] == 16'h7, "read index not passed on");

    // STOP completes at once
    command(3, 1, 1'b0, "STOP");
    check(!pending(3), "STOP left a command pending");
    expect_active(3, 11, 1'b0, 1'b1);
    expect_status(3, 8'h00, "stopped");

    // new configuration in the same slot
    program_shadow(3, 42, NZC_MOD_8PSK);
    expect_active(3, 11, 1'b0, 1'b1);
    command(3, 0, 1'b0, "START of the new configuration");
    expect_active(3, 42, 1'b1, 1'b1);
    check(epoch_pulses[0][3] == epochs + 2 && start_pulses[0][3] == 2, "second START pulses");
    wait_not_pending(3);

    // RETUNE copies the tuner set, not the ring; UPDATE only flips; DMA_RESTART pulses
    program_shadow(3, 5, NZC_MOD_BPSK);
    command(3, 2, 1'b0, "RETUNE");
    expect_active(3, 5, 1'b1, 1'b0);
    check(regs_dma_ring[0][3].slots == 16'(4 + 42 % 8), "RETUNE changed the ring");
    wait_not_pending(3);
    command(3, 3, 1'b0, "UPDATE");
    check(pending(3), "UPDATE did not raise the flip");
    wait_not_pending(3);
    command(3, 4, 1'b0, "DMA_RESTART");
    check(restart_pulses[0][3] == 1 && !pending(3), "DMA_RESTART");

    // unsupported settings
    wr(caddr(3, "NZC_C_TUNER_CTRL"), 32'h0, checks_dummy);
    command(3, 2, 1'b1, "RETUNE with k = 0");
    wr(caddr(3, "NZC_C_TUNER_CTRL"), 32'h9, checks_dummy);
    command(3, 0, 1'b1, "START with k = 9");
    wr(caddr(3, "NZC_C_TUNER_CTRL"), 32'h8, checks_dummy);
    wr(caddr(3, "NZC_C_BUF_STEP"), 32'h3fff_ffff, checks_dummy);
    command(3, 0, 1'b1, "START with a step below 1.0");
    wr(caddr(3, "NZC_C_BUF_STEP"), 32'h8000_0001, checks_dummy);
    command(3, 2, 1'b1, "RETUNE with a step above 2.0");
    wr(caddr(3, "NZC_C_BUF_STEP"), 32'h8000_0000, checks_dummy);
    wr(caddr(3, "NZC_C_DMA_RING"), 32'h0001_0001, checks_dummy);
    command(3, 0, 1'b1, "START with one slot");
    command(3, 2, 1'b0, "RETUNE ignores the ring");
    wait_not_pending(3);
    wr(16'(nzc_regs_carrier_base(3) + nzc_regs_mod_word()), 32'h5, checks_dummy);
    command(3, 3, 1'b1, "UPDATE with modulation 5");
    expect_write(caddr(3, "NZC_C_CMD"), 32'h6, 1'b1, "command code 6");
    wr(16'(nzc_regs_carrier_base(3) + nzc_regs_mod_word()), 32'(NZC_MOD_OQPSK), checks_dummy);
    command(3, 3, 1'b0, "UPDATE to OQPSK");
    wait_not_pending(3);

    // OQPSK in a build without it
    // switch between transfers, while the bus is idle
    @(negedge clk);
    dut_sel = 1;
    begin
      bit err;
      wr(16'(nzc_regs_carrier_base(3) + nzc_regs_mod_word()), 32'(NZC_MOD_OQPSK), err);
      wr(caddr(3, "NZC_C_DMA_RING"), 32'h0001_0004, err);
      expect_write(caddr(3, "NZC_C_CMD"), nzc_regs_cmd(0), 1'b1, "lean START with OQPSK");
      wr(16'(nzc_regs_carrier_base(3) + nzc_regs_mod_word()), 32'(NZC_MOD_QPSK), err);
      expect_write(caddr(3, "NZC_C_CMD"), nzc_regs_cmd(0), 1'b0, "lean START with QPSK");
    end
    @(negedge clk);
    dut_sel = 0;
  endtask

  // a command while the carrier's own job runs: the flip waits, the tuner acts at once
  task automatic test_own_job();
    program_shadow(6, 3, NZC_MOD_QPSK);
    command(6, 0, 1'b0, "START");
    wait_not_pending(6);
    program_shadow(6, 9, NZC_MOD_QPSK);
    g_dut[0].u_ctx.hold[6] = 1'b1;
    command(6, 2, 1'b0, "RETUNE during the job");
    expect_active(6, 9, 1'b1, 1'b0);
    repeat (300) @(posedge clk);
    check(pending(6), "command completed while the job runs");
    expect_status(6, 8'h03, "pending during the job");
    command(6, 3, 1'b1, "UPDATE while RETUNE pending");
    command(6, 4, 1'b1, "DMA_RESTART while pending");
    expect_write(caddr(6, "NZC_C_BUF_STEP"), 32'h4000_0000, 1'b1, "shadow write during the job");
    expect_read(caddr(6, "NZC_C_BUF_STEP"), 32'h4000_0000 + 32'(9 * 4099), "shadow read");
    g_dut[0].u_ctx.hold[6] = 1'b0;
    wait_not_pending(6);
    expect_write(caddr(6, "NZC_C_BUF_STEP"), 32'h4000_0000, 1'b0, "shadow write after the flip");
    check(g_dut[0].u_ctx.flips_seen[6] == 2, "flip count");
  endtask

  // a configuration error stops the carrier and cancels its pending command
  task automatic test_cfg_error();
    logic [31:0] data;
    bit err;
    program_shadow(8, 21, NZC_MOD_QPSK);
    command(8, 0, 1'b0, "START");
    wait_not_pending(8);
    wr(caddr(8, "NZC_C_IRQ_ENABLE"), 32'h1ff, err);
    g_dut[0].u_ctx.hold[8] = 1'b1;
    command(8, 3, 1'b0, "UPDATE");
    check(pending(8), "UPDATE not pending");
    @(posedge clk);
    ctx_regs_cfg_error[8] <= 1'b1;
    @(posedge clk);
    ctx_regs_cfg_error[8] <= 1'b0;
    @(posedge clk);
    check(!pending(8) && !regs_tuner_cfg[0][8].enable && !regs_buf_cfg[0][8].enable,
          "configuration error did not stop the carrier");
    expect_status(8, 8'h80, "stopped by a configuration error");
    rd(caddr(8, "NZC_C_IRQ_RAW"), data, err);
    check(data[6], "context error cause not raised");
    @(posedge clk);
    check(irq[0], "irq not raised");
    wr(caddr(8, "NZC_C_IRQ_RAW"), 32'h40, err);
    repeat (2) @(posedge clk);
    check(!irq[0], "irq not cleared");
    g_dut[0].u_ctx.hold[8] = 1'b0;
    expect_write(caddr(8, "NZC_C_TUNER_FREQ"), 32'h55, 1'b0, "shadow write after the error");
    command(8, 0, 1'b0, "START after the error");
    expect_status(8, 8'h03, "restarted");
    wait_not_pending(8);
    // a command and a configuration error in the same cycle
    fork
      command(8, 2, 1'b0, "RETUNE in the error cycle");
      begin
        @(posedge clk);
        while (!(psel && !penable)) @(posedge clk);
        // the write lands in the cycle of pready, one after the first access cycle
        @(posedge clk);
        ctx_regs_cfg_error[8] <= 1'b1;
        @(posedge clk);
        ctx_regs_cfg_error[8] <= 1'b0;
      end
    join
    check(!pending(8) && !regs_tuner_cfg[0][8].enable, "command in the error cycle not cancelled");
    expect_status(8, 8'h80, "command in the error cycle");
  endtask

  // the first cycle after reset, and no answer in reset
  task automatic test_reset();
    bit err;
    int waited;
    apb_active = 1'b1;
    @(negedge clk);
    rst_n = 1'b0;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = gaddr("NZC_ID");
    @(negedge clk);
    penable = 1'b1;
    repeat (5) @(posedge clk);
    check(!pready, "pready in reset");
    // read in the first cycle out of reset
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    psel = 1'b1;
    penable = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    waited  = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!pready && waited < 10);
    check(pready && !pslverr && prdata == 32'(reg_reset["NZC_ID"]) && waited == 2, $sformatf(
          "first read after reset: %h after %0d cycles", prdata, waited));
    apb_active = 1'b0;
    // write in the first cycle out of reset
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    idle_max = 0;
    wr(caddr(1, "NZC_C_TUNER_FREQ"), 32'hcafe_f00d, err);
    check(!err, "first write after reset");
    expect_read(caddr(1, "NZC_C_TUNER_FREQ"), 32'hcafe_f00d, "first write after reset");
    idle_max   = 2;
    // reset in the middle of a context access
    apb_active = 1'b1;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 16'(nzc_regs_carrier_base(2) + 32'h408);
    @(negedge clk);
    penable = 1'b1;
    repeat (2) @(negedge clk);
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    apb_active = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    expect_read(gaddr("NZC_VERSION"), 32'(reg_reset["NZC_VERSION"]), "read after a reset");
  endtask

  // global registers with side effects
  task automatic test_global();
    logic [31:0] data;
    bit err;
    logic [63:0] stamp;
    int unsigned expected[NZC_SAT_SOURCES];

    // timestamp capture
    wr(gaddr("NZC_TIMESTAMP_CAPTURE"), '0, err);
    @(negedge clk);
    stamp = write_timestamp;
    expect_read(gaddr("NZC_TIMESTAMP_LO"), stamp[31:0], "timestamp low");
    expect_read(gaddr("NZC_TIMESTAMP_HI"), stamp[63:32], "timestamp high");

    // saturation counters against the sum of the inputs
    for (int s = 0; s < NZC_SAT_SOURCES; s++) begin
      expected[s] = 0;
    end
    for (int n = 0; n < 200; n++) begin
      ingest_regs_sat <= 4'($urandom_range(15));
      for (int c = 0; c < CARRIERS; c++) begin
        tuner_regs_sat[c] <= 4'($urandom_range(3) == 0 ? $urandom_range(15) : 0);
      end
      for (int e = 0; e < NZC_NUM_ENGINES; e++) begin
        for (int s = 0; s < NZC_SAT_SOURCES; s++) begin
          engine_regs_sat[e][s] <= 4'($urandom_range(15));
        end
      end
      @(posedge clk);
      expected[NZC_SAT_INGEST] += ingest_regs_sat;
      for (int c = 0; c < CARRIERS; c++) begin
        expected[NZC_SAT_TUNER] += tuner_regs_sat[c];
      end
      for (int e = 0; e < NZC_NUM_ENGINES; e++) begin
        for (int s = 0; s < NZC_SAT_SOURCES; s++) begin
          expected[s] += engine_regs_sat[e][s];
        end
      end
    end
    ingest_regs_sat <= '0;
    tuner_regs_sat  <= '0;
    engine_regs_sat <= '0;
    repeat (3) @(posedge clk);
    for (int s = 0; s < NZC_SAT_SOURCES; s++) begin
      expect_read(gaddr(sat_names[s]), expected[s], sat_names[s]);
    end
    wr(gaddr("NZC_CLEAR"), 32'h1, err);
    repeat (3) @(posedge clk);
    check(clear_pulses[0] == 1, "clear pulse");
    for (int s = 0; s < NZC_SAT_SOURCES; s++) begin
      expect_read(gaddr(sat_names[s]), '0, {sat_names[s], " after clear"});
    end

    // global causes and the carrier summary
    wr(gaddr("NZC_IRQ_ENABLE"), 32'h3, err);
    @(posedge clk);
    ingest_regs_gap <= 1'b1;
    @(posedge clk);
    ingest_regs_gap <= 1'b0;
    repeat (2) @(posedge clk);
    check(irq[0], "gap interrupt");
    expect_read(gaddr("NZC_IRQ_STATUS"), 32'h0001_0000, "gap status");
    wr(gaddr("NZC_IRQ_RAW"), 32'h1, err);
    repeat (2) @(posedge clk);
    check(!irq[0], "gap interrupt cleared");
    wr(caddr(12, "NZC_C_IRQ_ENABLE"), 32'h1, err);
    dma_regs_frame[12] <= 1'b1;
    @(posedge clk);
    dma_regs_frame[12] <= 1'b0;
    repeat (2) @(posedge clk);
    check(irq[0], "frame interrupt");
    expect_read(gaddr("NZC_IRQ_STATUS"), 32'h0000_1000, "carrier summary");
    // an event in the clearing cycle stays set
    fork
      wr(caddr(12, "NZC_C_IRQ_RAW"), 32'h1, err);
      begin
        @(posedge clk);
        while (!(psel && !penable)) @(posedge clk);
        // the write lands in the cycle of pready, one after the first access cycle
        @(posedge clk);
        dma_regs_frame[12] <= 1'b1;
        @(posedge clk);
        dma_regs_frame[12] <= 1'b0;
      end
    join
    expect_read(caddr(12, "NZC_C_IRQ_RAW"), 32'h1, "event in the clearing cycle");
    wr(caddr(12, "NZC_C_IRQ_RAW"), 32'h1, err);
    expect_read(caddr(12, "NZC_C_IRQ_RAW"), 32'h0, "cleared");

    // status and counters pass through
    tuner_regs_stat[4] <= '{los: 1'b1, power: 16'h1234};
    engine_regs_status_valid <= 2'b10;
    engine_regs_status[1] <= '{carrier: 4'd4, lock: 3'b101, evt: '0, snr: 16'h0a80};
    dma_regs_stat[4] <= '{wr_idx: 16'h0042, halted: 1'b1, dropped_frames: 32'd9};
    sched_regs_jobs[4] <= 32'd77;
    ctx_regs_stat[4] <= '{sbe_count: 32'd3, dbe_count: 32'd1, cfg_error: 1'b0};
    @(posedge clk);
    engine_regs_status_valid <= '0;
    repeat (2) @(posedge clk);
    rd(caddr(4, "NZC_C_STATUS"), data, err);
    check(data == 32'h0042_006c, $sformatf("status %h", data));
    expect_read(caddr(4, "NZC_C_SNR"), 32'h0a80, "snr");
    expect_read(caddr(4, "NZC_C_TUNER_POWER"), 32'h1234, "tuner power");
    expect_read(caddr(4, "NZC_C_DMA_DROPPED"), 32'd9, "dma dropped");
    expect_read(caddr(4, "NZC_C_JOBS"), 32'd77, "jobs");
    expect_read(caddr(4, "NZC_C_CTX_SBE"), 32'd3, "sbe");
    expect_read(caddr(4, "NZC_C_CTX_DBE"), 32'd1, "dbe");
    rd(caddr(4, "NZC_C_IRQ_RAW"), data, err);
    check(data[1], "LOS change cause");
  endtask

  // every counter is non-zero, then a read right after CLEAR returns the cleared value
  task automatic fill_counters();
    ingest_regs_stat.ovr_count = $urandom_range(1, 1000);
    ingest_regs_stat.gap_count = $urandom_range(1, 1000);
    for (int e = 0; e < NZC_NUM_ENGINES; e++) begin
      sched_regs_stat.busy[e] = $urandom_range(1, 1 << 20);
    end
    sched_regs_stat.window_count = 1 << 24;
    sched_regs_stat.longest_wait = $urandom_range(1, 6000);
    sched_regs_stat.late_grants = $urandom_range(1, 100);
    sched_regs_stat.long_jobs = $urandom_range(1, 100);
    for (int c = 0; c < CARRIERS; c++) begin
      sched_regs_jobs[c] = $urandom_range(1, 100000);
      buf_regs_stat[c].dropped_jobs = $urandom_range(1, 100);
      buf_regs_stat[c].high_water = (NZC_BUF_IDX_W + 1)'($urandom_range(2049, 4096));
      dma_regs_stat[c].dropped_frames = $urandom_range(1, 100);
      ctx_regs_stat[c].sbe_count = $urandom_range(1, 100);
      ctx_regs_stat[c].dbe_count = $urandom_range(1, 100);
    end
    ingest_regs_sat <= 4'($urandom_range(1, 15));
    tuner_regs_sat <= '1;
    engine_regs_sat <= '1;
    repeat (20) @(posedge clk);
    ingest_regs_sat <= '0;
    tuner_regs_sat  <= '0;
    engine_regs_sat <= '0;
    repeat (3) @(posedge clk);
  endtask

  task automatic clear_then_read(input logic [15:0] addr, input logic [31:0] cleared,
                                 input string what);
    logic [31:0] data;
    bit err;
    fill_counters();
    rd(addr, data, err);
    check(!err && data != cleared, $sformatf("%s: %h before CLEAR", what, data));
    wr(gaddr("NZC_CLEAR"), 32'h1, err);
    check(!err, "CLEAR refused");
    rd(addr, data, err);
    check(setup_cycle == clear_write_cycle + 1, $sformatf(
          "%s: setup cycle %0d, CLEAR completed in %0d", what, setup_cycle, clear_write_cycle));
    check(!err && data === cleared, $sformatf(
          "%s: read %h in the transfer after CLEAR, expected %h", what, data, cleared));
  endtask

  task automatic test_clear();
    string global_names[] = '{
      "NZC_INGEST_OVR_COUNT",
      "NZC_INGEST_GAP_COUNT",
      "NZC_SCHED_BUSY0",
      "NZC_SCHED_BUSY1",
      "NZC_SCHED_WINDOW_COUNT",
      "NZC_SCHED_LONGEST_WAIT",
      "NZC_SCHED_LATE_GRANTS",
      "NZC_SCHED_LONG_JOBS"
    };
    string carrier_names[] = '{
      "NZC_C_BUF_DROPPED",
      "NZC_C_BUF_HIGH_WATER",
      "NZC_C_DMA_DROPPED",
      "NZC_C_CTX_SBE",
      "NZC_C_CTX_DBE",
      "NZC_C_JOBS"
    };
    int carriers[3] = '{0, $urandom_range(1, CARRIERS - 2), CARRIERS - 1};
    for (int c = 0; c < CARRIERS; c++) begin
      occupancy[c] = (NZC_BUF_IDX_W + 1)'($urandom_range(2048));
    end
    units_on = 1'b1;
    idle_max = 0;
    foreach (global_names[i]) begin
      clear_then_read(gaddr(global_names[i]), '0, global_names[i]);
    end
    foreach (sat_names[i]) begin
      clear_then_read(gaddr(sat_names[i]), '0, sat_names[i]);
    end
    foreach (carrier_names[i]) begin
      foreach (carriers[k]) begin
        logic [31:0] cleared;
        cleared = carrier_names[i] == "NZC_C_BUF_HIGH_WATER" ? 32'(occupancy[carriers[k]]) : '0;
        clear_then_read(caddr(carriers[k], carrier_names[i]), cleared, $sformatf(
                        "%s of carrier %0d", carrier_names[i], carriers[k]));
      end
    end
    idle_max = 2;
  endtask

  // back-to-back transfers with no idle cycle and random context delays
  task automatic test_apb();
    logic [31:0] data;
    bit err;
    logic [31:0] values[64];
    idle_max = 0;
    g_dut[0].u_ctx.max_delay = 0;
    for (int pass = 0; pass < 2; pass++) begin
      for (int i = 0; i < 64; i++) begin
        values[i] = $urandom;
        wr(16'(nzc_regs_carrier_base(i % CARRIERS) + 32'h400 + i * 8), values[i], err);
        check(!err, "context write");
        wr(16'(nzc_regs_carrier_base(i % CARRIERS)), values[i], err);
        check(!err, "flop write");
      end
      for (int i = 0; i < 64; i++) begin
        expect_read(16'(nzc_regs_carrier_base(i % CARRIERS) + 32'h400 + i * 8), values[i],
                    "context word");
      end
      idle_max = 3;
      g_dut[0].u_ctx.max_delay = 12;
    end
    idle_max = 2;
  endtask

  initial begin
    int count;
    int scope;
    int offset;
    int access;
    int reset;
    int mask;
    int cond;
    void'($value$plusargs("run=%s", run_name));
    void'($value$plusargs("test=%s", test_name));
    count = nzc_regs_count();
    for (int i = 0; i < count; i++) begin
      nzc_regs_entry(i, scope, offset, access, reset, mask, cond);
      reg_offset[nzc_regs_name(i)] = offset;
      reg_reset[nzc_regs_name(i)]  = reset;
    end
    dut_sel = 0;
    clear_inputs();
    do_reset();
    case (test_name)
      "map": test_map();
      "restart": test_restart();
      "own_job": test_own_job();
      "cfg_error": test_cfg_error();
      "reset": test_reset();
      "global": test_global();
      "apb": test_apb();
      "clear": test_clear();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    repeat (10) @(posedge clk);
    if (errors == 0 && checks > 0) begin
      $display("%0d checks", checks);
      $display("NZC_RESULT PASS %s", run_name);
    end else begin
      $display("NZC_RESULT FAIL %s %0d errors in %0d checks", run_name, errors, checks);
    end
    $finish;
  end

endmodule

module tb_engine_model_top
  import nzc_pkg::*;
  import nzc_tb_pkg::*;
#(
    parameter bit NZC_HAS_EQ = 1'b1
);

  import "DPI-C" function string em_getenv(input string name);
  import "DPI-C" function void em_build(
    input int has_eq,
    input int adapt
  );
  import "DPI-C" function int em_setup(
    input string dir,
    input string run,
    input int gain0,
    input int gain1,
    input int max_jobs0,
    input int max_jobs1,
    input int variant,
    input int trace_level
  );
  import "DPI-C" function longint em_cfg_word(
    input int carrier,
    input int bank,
    input int word
  );
  import "DPI-C" function void em_top_job(
    input int carrier,
    input int seq,
    input int flags,
    input int resume,
    input int sample_number,
    input longint base_ts,
    input int hb_count
  );
  import "DPI-C" function void em_top_word(
    input int carrier,
    input int addr,
    input bit [NZC_BUF_DATA_W-1:0] data
  );
  import "DPI-C" function void em_top_done(
    input int carrier,
    input int resume
  );
  import "DPI-C" function void em_top_stage(
    input int stage,
    input int carrier,
    input int k,
    input int re,
    input int im
  );
  import "DPI-C" function int em_top_entry(
    input int engine,
    input int kind,
    input int carrier,
    input int seq,
    input bit [NZC_OUT_DATA_W-1:0] data
  );
  import "DPI-C" function int em_status(
    input int carrier,
    input int lock,
    input int evt,
    input int snr
  );
  import "DPI-C" function int em_release(
    input int engine,
    input int carrier
  );
  import "DPI-C" function int em_sat(
    input int bank,
    input longint seen
  );
  import "DPI-C" function int em_finish();

  localparam int unsigned CARRIERS = 4;
  localparam int unsigned USED = 2;
  localparam int unsigned ENGINES = NZC_NUM_ENGINES;
  localparam time HALF_PERIOD = 1111ps;
  localparam logic [15:0] CARRIER_BASE = 16'h1000;
  localparam logic [15:0] CARRIER_SPAN = 16'h0800;
  localparam logic [15:0] REG_TUNER_FREQ = 16'h000;
  localparam logic [15:0] REG_TUNER_CTRL = 16'h004;
  localparam logic [15:0] REG_BUF_STEP = 16'h00c;
  localparam logic [15:0] REG_DMA_BASE_LO = 16'h010;
  localparam logic [15:0] REG_DMA_BASE_HI = 16'h014;
  localparam logic [15:0] REG_DMA_RING = 16'h018;
  localparam logic [15:0] REG_CMD = 16'h020;
  localparam logic [15:0] REG_CTX = 16'h400;
  localparam logic [2:0] CMD_START = 3'd1;
  localparam logic [15:0] REG_AXI_CFG = 16'h070;

  bit active;
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned cycle = 0;
  string run_name;

  initial begin
    active = $test$plusargs("top");
    if (active) forever #(HALF_PERIOD) clk = ~clk;
  end
  always @(posedge clk) cycle <= cycle + 1;

  nzc_tb_axis_if axis (
      .clk  (clk),
      .rst_n(rst_n)
  );
  nzc_tb_axi_if axi (
      .clk  (clk),
      .rst_n(rst_n)
  );
  nzc_tb_apb_if apb (
      .clk  (clk),
      .rst_n(rst_n)
  );
  logic irq;

  nzc_top #(
      .NZC_NUM_CARRIERS(CARRIERS),
      .NZC_HAS_EQ      (NZC_HAS_EQ),
      .NZC_HAS_OQPSK   (1'b1)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tdata (axis.tdata),
      .s_axis_tvalid(axis.tvalid),
      .s_axis_tready(axis.tready),
      .m_axi_awid   (axi.awid),
      .m_axi_awaddr (axi.awaddr),
      .m_axi_awlen  (axi.awlen),
      .m_axi_awsize (axi.awsize),
      .m_axi_awburst(axi.awburst),
      .m_axi_awlock (axi.awlock),
      .m_axi_awcache(axi.awcache),
      .m_axi_awprot (axi.awprot),
      .m_axi_awqos  (axi.awqos),
      .m_axi_awvalid(axi.awvalid),
      .m_axi_awready(axi.awready),
      .m_axi_wdata  (axi.wdata),
      .m_axi_wstrb  (axi.wstrb),
      .m_axi_wlast  (axi.wlast),
      .m_axi_wvalid (axi.wvalid),
      .m_axi_wready (axi.wready),
      .m_axi_bid    (axi.bid),
      .m_axi_bresp  (axi.bresp),
      .m_axi_bvalid (axi.bvalid),
      .m_axi_bready (axi.bready),
      .m_axi_arid   (axi.arid),
      .m_axi_araddr (axi.araddr),
      .m_axi_arlen  (axi.arlen),
      .m_axi_arsize (axi.arsize),
      .m_axi_arburst(axi.arburst),
      .m_axi_arlock (axi.arlock),
      .m_axi_arcache(axi.arcache),
      .m_axi_arprot (axi.arprot),
      .m_axi_arqos  (axi.arqos),
      .m_axi_arvalid(axi.arvalid),
      .m_axi_arready(axi.arready),
      .m_axi_rid    (axi.rid),
      .m_axi_rdata  (axi.rdata),
      .m_axi_rresp  (axi.rresp),
      .m_axi_rlast  (axi.rlast),
      .m_axi_rvalid (axi.rvalid),
      .m_axi_rready (axi.rready),
      .psel         (apb.psel),
      .penable      (apb.penable),
      .pwrite       (apb.pwrite),
      .paddr        (apb.paddr),
      .pwdata       (apb.pwdata),
      .pstrb        (apb.pstrb),
      .pprot        (apb.pprot),
      .pready       (apb.pready),
      .prdata       (apb.prdata),
      .pslverr      (apb.pslverr),
      .irq          (irq)
  );

  // engine ports inside the top level
  logic [ENGINES-1:0] job_valid;
  nzc_job_t [ENGINES-1:0] job;
  logic [ENGINES-1:0] read_valid;
  nzc_buf_rd_t [ENGINES-1:0] read;
  logic [ENGINES-1:0] data_valid;
  logic [ENGINES-1:0][NZC_BUF_DATA_W-1:0] data;
  logic [ENGINES-1:0] done_valid;
  nzc_buf_done_t [ENGINES-1:0] done;
  logic [ENGINES-1:0] out_valid;
  nzc_eng_out_t [ENGINES-1:0] out;
  logic [ENGINES-1:0] status_valid;
  nzc_eng_status_t [ENGINES-1:0] status;
  logic [ENGINES-1:0] release_valid;
  logic [ENGINES-1:0][NZC_CARRIER_W-1:0] release_carrier;
  logic [ENGINES-1:0][NZC_SAT_SOURCES-1:0][NZC_SAT_W-1:0] sat;
  logic [ENGINES-1:0] start;
  logic [ENGINES-1:0][1:0] stage_valid;
  nzc_stage_t [ENGINES-1:0][1:0] stage_sample;
  nzc_token_t [ENGINES-1:0][1:0] stage_token;

  for (genvar e = 0; e < ENGINES; e++) begin : g_probe
    assign job_valid[e] = dut.g_engine[e].u_engine.buf_engine_job_valid;
    assign job[e] = dut.g_engine[e].u_engine.buf_engine_job;
    assign read_valid[e] = dut.g_engine[e].u_engine.engine_buf_rd_valid;
    assign read[e] = dut.g_engine[e].u_engine.engine_buf_rd;
    assign data_valid[e] = dut.g_engine[e].u_engine.buf_engine_rd_valid;
    assign data[e] = dut.g_engine[e].u_engine.buf_engine_rd_data;
    assign done_valid[e] = dut.g_engine[e].u_engine.engine_buf_done_valid;
    assign done[e] = dut.g_engine[e].u_engine.engine_buf_done;
    assign out_valid[e] = dut.g_engine[e].u_engine.engine_dma_valid;
    assign out[e] = dut.g_engine[e].u_engine.engine_dma_out;
    assign status_valid[e] = dut.g_engine[e].u_engine.engine_regs_status_valid;
    assign status[e] = dut.g_engine[e].u_engine.engine_regs_status;
    assign release_valid[e] = dut.g_engine[e].u_engine.engine_sched_release_valid;
    assign release_carrier[e] = dut.g_engine[e].u_engine.engine_sched_release_carrier;
    assign sat[e] = dut.g_engine[e].u_engine.engine_regs_sat;
    assign start[e] = dut.g_engine[e].u_engine.engine_sched_start;
    assign stage_valid[e][0] = dut.g_engine[e].u_engine.u_carrier.eq_carrier_valid;
    assign stage_sample[e][0] = dut.g_engine[e].u_engine.u_carrier.eq_carrier_sample;
    assign stage_token[e][0] = dut.g_engine[e].u_engine.u_carrier.eq_carrier_token;
    assign stage_valid[e][1] = dut.g_engine[e].u_engine.u_carrier.carrier_frame_valid;
    assign stage_sample[e][1] = dut.g_engine[e].u_engine.u_carrier.carrier_frame_sample;
    assign stage_token[e][1] = dut.g_engine[e].u_engine.u_carrier.carrier_frame_token;
  end

  // the read of a word is answered three cycles later with its data
  nzc_buf_rd_t [ENGINES-1:0] read_s1;
  nzc_buf_rd_t [ENGINES-1:0] read_s2;
  nzc_buf_rd_t [ENGINES-1:0] read_s3;
  int stage_carrier[ENGINES][2];
  int stage_index[ENGINES][2];
  longint sat_total[NZC_SAT_SOURCES];
  int unsigned entries_seen;
  int unsigned jobs_seen;
  bit trace;

  always @(posedge clk) begin
    if (active && rst_n) begin
      for (int e = 0; e < ENGINES; e++) begin
        if (job_valid[e]) begin
          em_top_job(int'(job[e].carrier), int'(job[e].seq), int'(job[e].flags),
                     int'(job[e].resume), int'(job[e].sample_number), longint'(job[e].base_ts),
                     int'(job[e].hb_count));
          jobs_seen++;
        end
        if (data_valid[e]) em_top_word(int'(read_s3[e].carrier), int'(read_s3[e].addr), data[e]);
        read_s3[e] = read_s2[e];
        read_s2[e] = read_s1[e];
        read_s1[e] = read[e];
        if (done_valid[e]) em_top_done(int'(done[e].carrier), int'(done[e].resume));
        for (int stage = 0; stage < 2; stage++) begin
          if (stage_valid[e][stage] && stage_sample[e][stage].tok) begin
            stage_carrier[e][stage] = int'(stage_token[e][stage].job.carrier);
            stage_index[e][stage]   = 0;
          end else if (stage_valid[e][stage]) begin
            em_top_stage(stage, stage_carrier[e][stage], stage_index[e][stage],
                         int'(stage_sample[e][stage].data.re),
                         int'(stage_sample[e][stage].data.im));
            stage_index[e][stage]++;
          end
        end
        if (out_valid[e]) begin
          void'(em_top_entry(
              e, int'(out[e].kind), int'(out[e].carrier), int'(out[e].seq), out[e].data
          ));
          entries_seen++;
        end
        if (trace && job_valid[e])
          $display(
              "trace %0d engine %0d job carrier %0d seq %0d flags %b",
              cycle,
              e,
              job[e].carrier,
              job[e].seq,
              job[e].flags
          );
        if (trace && start[e]) $display("trace %0d engine %0d start", cycle, e);
        if (trace && status_valid[e])
          $display(
              "trace %0d engine %0d status carrier %0d lock %b snr %h",
              cycle,
              e,
              status[e].carrier,
              status[e].lock,
              status[e].snr
          );
        if (status_valid[e])
          void'(em_status(
              int'(status[e].carrier),
              int'(status[e].lock),
              int'(status[e].evt),
              int'(status[e].snr)
          ));
        if (release_valid[e]) void'(em_release(e, int'(release_carrier[e])));
        for (int src = 0; src < NZC_SAT_SOURCES; src++) sat_total[src] += longint'(sat[e][src]);
      end
    end
  end

  nzc_tb_adc adc;
  nzc_tb_axi_mem mem;
  nzc_tb_apb regs;

  task automatic write(logic [15:0] addr, logic [31:0] value);
    logic [31:0] rdata;
    bit err;
    regs.access(1'b1, addr, value, 4'hf, rdata, err);
    if (err) nzc_tb_report::error($sformatf("apb write %h = %h answered PSLVERR", addr, value));
  endtask

  task automatic program_carrier(int carrier, int nco_word, int hb_count, int gain_shift,
                                 int stride);
    logic [15:0] base;
    int words[5];
    base  = CARRIER_BASE + 16'(carrier) * CARRIER_SPAN;
    words = '{8, 2, NZC_HAS_EQ ? 3 : 0, 2, 6};
    write(base + REG_TUNER_FREQ, nco_word);
    write(base + REG_TUNER_CTRL, 32'(hb_count) | (32'(gain_shift) << 4) | (32'h7 << 8));
    write(base + REG_BUF_STEP, 32'(em_cfg_word(carrier, int'(NZC_BANK_TIMING), 0)));
    write(base + REG_DMA_BASE_LO, 32'h1000_0000 + 32'(carrier) * 32'h0100_0000);
    write(base + REG_DMA_BASE_HI, 32'h0);
    write(base + REG_DMA_RING, 32'd1024 | (32'(stride) << 16));
    for (int bank = 0; bank < 5; bank++) begin
      for (int w = 0; w < words[bank]; w++) begin
        logic [63:0] value;
        value = 64'(em_cfg_word(carrier, bank, w));
        write(base + REG_CTX + 16'(bank * 'h80 + w * 8), value[31:0]);
        write(base + REG_CTX + 16'(bank * 'h80 + w * 8 + 4), value[63:32]);
      end
    end

    // the shadow set reads back as written
    for (int bank = 0; bank < 5; bank++) begin
      for (int w = 0; w < words[bank]; w++) begin
        logic [63:0] value;
        logic [31:0] low;
        logic [31:0] high;
        bit err;
        value = 64'(em_cfg_word(carrier, bank, w));
        regs.access(1'b0, base + REG_CTX + 16'(bank * 'h80 + w * 8), '0, 4'h0, low, err);
        regs.access(1'b0, base + REG_CTX + 16'(bank * 'h80 + w * 8 + 4), '0, 4'h0, high, err);
        if ({high, low} != value)
          nzc_tb_report::error($sformatf(
                               "carrier %0d bank %0d word %0d reads %h, written %h",
                               carrier,
                               bank,
                               w,
                               {
                                 high, low
                               },
                               value
                               ));
      end
    end
    write(base + REG_CMD, 32'(CMD_START));
  endtask

  initial begin
    string root;
    string out_dir;
    string case_name;
    string command;
    string text;
    int seed;
    int gain[2];
    int nco[2];
    int hb[2];
    int stride[2];
    int variant;
    int errors;
    longint unsigned cycles;
    int fd;

    if (!$test$plusargs("top")) wait (1'b0);
    #2 rst_n = 1'b0;
    if (!$value$plusargs("run=%s", run_name)) run_name = "engine_model_top";
    nzc_tb_report::run_name = run_name;
    if (!$value$plusargs("case=%s", case_name)) case_name = "engine_qpsk_two";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("gain0=%d", gain[0])) gain[0] = 0;
    if (!$value$plusargs("gain1=%d", gain[1])) gain[1] = 2;
    if (!$value$plusargs("variant=%d", variant)) variant = 0;
    trace = $test$plusargs("trace");
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 200000;
    root = em_getenv("NZC_ROOT");
    if (root == "") root = "../../..";
    void'($value$plusargs("root=%s", root));
    out_dir = em_getenv("NZC_BUILD");
    if (out_dir == "") out_dir = ".";
    out_dir = {out_dir, "/", run_name};

    adc = new(axis);
    mem = new(axi, CARRIERS);
    regs = new(apb);
    regs.idle();
    for (int src = 0; src < NZC_SAT_SOURCES; src++) sat_total[src] = 0;
    entries_seen = 0;
    jobs_seen = 0;

    command = $sformatf(
        "python3 %s/dv/gen/nzc_gen.py %s/dv/tests/cases/%s.json --seed %0d --out %s --run %s --cycles %0d",
        root,
        root,
        case_name,
        seed,
        out_dir,
        run_name,
        cycles
    );
    if ($system(command) != 0) begin
      nzc_tb_report::error($sformatf("generator failed: %s", command));
      nzc_tb_report::finish();
    end
    em_build(int'(NZC_HAS_EQ), int'(!$test$plusargs("eq_off")));
    if (em_setup(out_dir, run_name, gain[0], gain[1], 100000, 100000, variant, 0) < USED) begin
      nzc_tb_report::error("model setup failed");
      nzc_tb_report::finish();
    end

    // tuner words from the generator's configuration
    fd = $fopen({out_dir, "/", run_name, ".cfg"}, "r");
    while (fd != 0 && $fgets(
        text, fd
    )) begin
      int index;
      string key;
      string value;
      if ($sscanf(text, "carrier %d %s %s", index, key, value) == 3 && index < USED) begin
        if (key == "nco_word") void'($sscanf(value, "%h", nco[index]));
        if (key == "hb_count") void'($sscanf(value, "%d", hb[index]));
      end
    end
    if (fd != 0) $fclose(fd);
    for (int c = 0; c < USED; c++) begin
      logic [63:0] frame_word;
      frame_word = 64'(em_cfg_word(c, int'(NZC_BANK_FRAME), 3));
      stride[c]  = (32 + 3 * int'(frame_word[24:8]) + 255) / 256;
    end
    if (!adc.open({out_dir, "/", run_name, ".beats.hex"})) nzc_tb_report::finish();

    fork
      mem.run();
    join_none
    repeat (8) @(posedge clk);
    @(negedge clk) rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    write(REG_AXI_CFG, 32'h0000_0003);
    mem.exp_cache = 4'h3;
    mem.exp_prot  = 3'h0;
    for (int c = 0; c < USED; c++) program_carrier(c, nco[c], hb[c], gain[c], stride[c]);
    fork
      adc.run();
    join_none

    while (!adc.file_done) begin
      @(posedge clk);
      if (cycle > 4 * cycles) begin
        nzc_tb_report::error($sformatf("watchdog: stream not done after %0d cycles", cycle));
        nzc_tb_report::finish();
      end
    end
    repeat (3000) @(posedge clk);
    $display("engine_model: %0d jobs and %0d entries seen at the engine ports", jobs_seen,
             entries_seen);
    void'(em_sat(int'(NZC_BANK_TIMING), sat_total[NZC_SAT_TIMING]));
    if (NZC_HAS_EQ) void'(em_sat(int'(NZC_BANK_EQ), sat_total[NZC_SAT_EQ]));
    void'(em_sat(int'(NZC_BANK_CARRIER), sat_total[NZC_SAT_CARRIER]));
    void'(em_sat(int'(NZC_BANK_FRAME), sat_total[NZC_SAT_FRAME]));
    errors = em_finish();
    if (jobs_seen == 0) nzc_tb_report::error("no job reached an engine");
    if (errors != 0) nzc_tb_report::error($sformatf("%0d mismatches against the model", errors));
    nzc_tb_report::finish();
  end

endmodule

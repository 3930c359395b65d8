module tb_engine_env
  import nzc_pkg::*;
#(
  parameter int unsigned ENV = 0,
  parameter logic [3:0] CARRIERS = 4'b0011
) (
  input  logic clk,
  input  logic rst_n,
  input  int   jobs_per_carrier,
  input  int   ready_percent,
  output logic finished,
  output int   errors
);

  int bank_errors;
  int sched_errors;

  assign errors = bank_errors + sched_errors;

  import "DPI-C" function int eng_stim_re(
    input int carrier,
    input longint index
  );
  import "DPI-C" function int eng_stim_im(
    input int carrier,
    input longint index
  );
  import "DPI-C" function int eng_coef(
    input real sps,
    input real beta,
    input int  j
  );
  import "DPI-C" function void eng_record(
    input int env,
    input int carrier,
    input int stream,
    input longint low,
    input longint high
  );

  localparam int unsigned MAX_CARRIERS = 4;
  localparam int unsigned BANKS = NZC_CTX_BANKS;

  // engine
  logic job_valid;
  nzc_job_t job;
  logic sched_start;
  logic sched_busy;
  logic release_valid;
  logic [NZC_CARRIER_W-1:0] release_carrier;
  logic rd_valid;
  nzc_buf_rd_t rd;
  logic rd_data_valid;
  logic [NZC_BUF_DATA_W-1:0] rd_data;
  logic done_valid;
  nzc_buf_done_t done;
  logic [BANKS-1:0] req_valid;
  nzc_ctx_req_t [BANKS-1:0] req;
  logic [BANKS-1:0] req_ready;
  logic [BANKS-1:0] rsp_valid;
  nzc_ctx_rsp_t [BANKS-1:0] rsp;
  logic dma_valid;
  nzc_eng_out_t dma_out;
  logic status_valid;
  nzc_eng_status_t status;
  logic [NZC_SAT_SOURCES-1:0][NZC_SAT_W-1:0] sat;

  nzc_engine #(
    .NZC_HAS_EQ   (1'b0),
    .NZC_HAS_OQPSK(1'b1)
  ) u_engine (
    .clk                         (clk),
    .rst_n                       (rst_n),
    .buf_engine_job_valid        (job_valid),
    .buf_engine_job              (job),
    .engine_sched_start          (sched_start),
    .engine_sched_busy           (sched_busy),
    .engine_sched_release_valid  (release_valid),
    .engine_sched_release_carrier(release_carrier),
    .engine_buf_rd_valid         (rd_valid),
    .engine_buf_rd               (rd),
    .buf_engine_rd_valid         (rd_data_valid),
    .buf_engine_rd_data          (rd_data),
    .engine_buf_done_valid       (done_valid),
    .engine_buf_done             (done),
    .engine_ctx_req_valid        (req_valid),
    .engine_ctx_req              (req),
    .ctx_engine_req_ready        (req_ready),
    .ctx_engine_rsp_valid        (rsp_valid),
    .ctx_engine_rsp              (rsp),
    .engine_dma_valid            (dma_valid),
    .engine_dma_out              (dma_out),
    .engine_regs_status_valid    (status_valid),
    .engine_regs_status          (status),
    .engine_regs_sat             (sat)
  );

  // per-carrier settings
  real sps[MAX_CARRIERS] = '{4.0, 2.5, 3.0, 2.0};
  longint resume_global[MAX_CARRIERS];
  logic owned[MAX_CARRIERS];
  logic need_fresh[MAX_CARRIERS];
  int close_every;
  int started[MAX_CARRIERS];
  int job_ends[MAX_CARRIERS];
  int next_carrier;
  logic queued;
  int busy_cycles;
  int slot_cycles;
  logic in_slot;

  function automatic longint near_global(input longint reference, input int index);
    return reference + longint'((index - int'(reference % 4096) + 8192) % 4096);
  endfunction

  // buffer: word address to the sample index near the carrier's job
  logic [2:0] rd_pipe_valid;
  logic [NZC_BUF_DATA_W-1:0] rd_pipe_data[3];

  function automatic logic [NZC_BUF_DATA_W-1:0] buffer_word(input int carrier, input int addr);
    logic [NZC_BUF_DATA_W-1:0] word;
    longint base;
    base = near_global(resume_global[carrier] - 56, addr * 8);
    for (int j = 0; j < 8; j++) begin
      word[32*j+:32] = {16'(eng_stim_re(carrier, base + j)), 16'(eng_stim_im(carrier, base + j))};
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

  // context store: one bank model per port
  logic [63:0] cfg_mem[BANKS][MAX_CARRIERS][16];
  logic [63:0] state_mem[BANKS][MAX_CARRIERS][32];
  logic [BANKS-1:0][2:0] bank_pipe_valid;
  logic [63:0] bank_pipe_data[BANKS][3];

  // ready_percent 0 models the other engine instead: once every 576 cycles it holds each bank for
  // 22 cycles (its own saves and loads) at a random point, and wins every conflict
  int window_cycle;
  int busy_start[BANKS];

  always @(posedge clk) begin
    window_cycle <= window_cycle == NZC_JOB_CYCLES - 1 ? 0 : window_cycle + 1;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (ready_percent != 0) begin
        req_ready[bank] <= ($urandom % 100) < ready_percent;
      end else begin
        if (window_cycle == 0) busy_start[bank] <= $urandom % NZC_JOB_CYCLES;
        req_ready[bank] <= !(window_cycle >= busy_start[bank] && window_cycle < busy_start[bank] + 22);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_pipe_valid <= '0;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        bank_pipe_valid[bank] <= {
          bank_pipe_valid[bank][1:0], req_valid[bank] && req_ready[bank] && !req[bank].write
        };
        bank_pipe_data[bank][1] <= bank_pipe_data[bank][0];
        bank_pipe_data[bank][2] <= bank_pipe_data[bank][1];
        if (req_valid[bank] && req_ready[bank]) begin
          if (!CARRIERS[req[bank].carrier] || bank == int'(NZC_BANK_EQ)) begin
            $display("ERROR env %0d request on bank %0d for carrier %0d", ENV, bank,
                     req[bank].carrier);
            bank_errors++;
          end
          if (req[bank].write) begin
            if (req[bank].region != NZC_CTX_STATE) begin
              $display("ERROR env %0d configuration write on bank %0d", ENV, bank);
              bank_errors++;
            end
            state_mem[bank][req[bank].carrier][req[bank].word] <= req[bank].wdata;
          end else if (req[bank].region == NZC_CTX_CFG) begin
            bank_pipe_data[bank][0] <= cfg_mem[bank][req[bank].carrier][req[bank].word[3:0]];
          end else begin
            bank_pipe_data[bank][0] <= state_mem[bank][req[bank].carrier][req[bank].word];
          end
        end
      end
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_rsp
    assign rsp_valid[bank] = bank_pipe_valid[bank][2];
    assign rsp[bank].rdata = bank_pipe_data[bank][2];
    assign rsp[bank].sbe   = 1'b0;
    assign rsp[bank].dbe   = 1'b0;
  end

  // configuration of every bank, state as the store leaves it after reset
  initial begin
    window_cycle = 0;
    for (int bank = 0; bank < BANKS; bank++) busy_start[bank] = 0;
    bank_errors  = 0;
    sched_errors = 0;
    if (!$value$plusargs("sps=%f", sps[0])) sps[0] = 4.0;
    if (!$value$plusargs("close=%d", close_every)) close_every = 0;
    for (int c = 0; c < MAX_CARRIERS; c++) begin
      logic [31:0] step;
      step = 32'(longint'(sps[c] / 2.0 * 1073741824.0));
      resume_global[c] = 64 + 40 * c;
      owned[c] = 1'b0;
      need_fresh[c] = 1'b0;
      started[c] = 0;
      job_ends[c] = 0;
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int word = 0; word < 16; word++) cfg_mem[bank][c][word] = '0;
        for (int word = 0; word < 32; word++) state_mem[bank][c][word] = '0;
      end
      cfg_mem[NZC_BANK_MF][c][0] = 64'(NZC_MOD_QPSK);
      cfg_mem[NZC_BANK_MF][c][1] = {7'd0, 1'b1, 4'd3, 4'd5, 16'd1024, 32'd60_000_000};
      for (int word = 0; word < 6; word++) begin
        for (int part = 0; part < 4; part++) begin
          if (4 * word + part < 21) begin
            cfg_mem[NZC_BANK_MF][c][word+2][16*part+:16] =
              16'(eng_coef(sps[c], 0.25, 4 * word + part));
          end
        end
      end
      cfg_mem[NZC_BANK_TIMING][c][0] = {16'd4000, 16'd3000, step};
      cfg_mem[NZC_BANK_TIMING][c][1] = {39'd0, 1'b1, 4'd6, 4'd4, 3'd0, 5'd10, 3'd0, 5'd0};
      cfg_mem[NZC_BANK_CARRIER][c][0] = {
        16'd0, 8'd16, 8'd64, 6'd0, 1'b1, 1'b1, 3'd0, 5'd9, 3'd0, 5'd13, 3'd0, 5'd6
      };
      cfg_mem[NZC_BANK_FRAME][c][0] = 64'h8d3f_5a6c_92b1_e4d7;
      cfg_mem[NZC_BANK_FRAME][c][3] = {18'd0, 1'b0, 13'd256, 7'd0, 17'd1024, 8'd64};
      cfg_mem[NZC_BANK_FRAME][c][4] = {16'd1536, 12'd0, 4'd2, 1'b0, 3'd4, 4'd3, 8'd0, 8'd40, 8'd52};
      cfg_mem[NZC_BANK_FRAME][c][5] = {32'd0, step};
    end
  end

  // scheduler: round robin over the env's carriers, one queued job
  function automatic int total_jobs();
    return $countones(CARRIERS) * jobs_per_carrier;
  endfunction

  int queued_total;
  int timing_carrier;
  int carrier_carrier;

  always @(posedge clk) begin
    job_valid <= 1'b0;
    if (!rst_n) begin
      queued <= 1'b0;
      queued_total <= 0;
      next_carrier <= 0;
      in_slot <= 1'b0;
    end else begin
      if (sched_start) begin
        queued <= 1'b0;
        if (in_slot && slot_cycles != NZC_JOB_CYCLES) begin
          $display("ERROR env %0d slot of %0d cycles", ENV, slot_cycles);
          sched_errors++;
        end
        in_slot <= 1'b1;
        slot_cycles <= 1;
      end else if (in_slot) begin
        slot_cycles <= slot_cycles + 1;
        if (slot_cycles == NZC_JOB_CYCLES) in_slot <= 1'b0;
      end
      if (sched_busy != (sched_start || (in_slot && slot_cycles < NZC_JOB_CYCLES))) begin
        $display("ERROR env %0d busy %0d at slot cycle %0d", ENV, sched_busy, slot_cycles);
        sched_errors++;
      end
      if (sched_busy) busy_cycles <= busy_cycles + 1;

      if (!queued && !job_valid && queued_total < total_jobs() && CARRIERS[next_carrier] &&
          !owned[next_carrier]) begin
        nzc_job_t j;
        j = '0;
        j.carrier = NZC_CARRIER_W'(next_carrier);
        j.seq = 8'(started[next_carrier]);
        j.flags.close = close_every != 0 && next_carrier == 1 &&
            started[next_carrier] % close_every == close_every - 1;
        j.flags.epoch = started[next_carrier] == 0 || need_fresh[next_carrier];
        need_fresh[next_carrier] = j.flags.close;
        j.resume = 12'(resume_global[next_carrier] % 4096);
        job <= j;
        job_valid <= 1'b1;
        queued <= 1'b1;
        owned[next_carrier] = 1'b1;
        started[next_carrier]++;
        queued_total <= queued_total + 1;
        next_carrier <= (next_carrier + 1) % MAX_CARRIERS;
      end else if (!CARRIERS[next_carrier] ||
                   (started[next_carrier] >= jobs_per_carrier && !queued)) begin
        next_carrier <= (next_carrier + 1) % MAX_CARRIERS;
      end

      if (done_valid) begin
        int c;
        c = int'(done.carrier);
        if (!owned[c]) begin
          $display("ERROR env %0d done for carrier %0d it does not own", ENV, c);
          sched_errors++;
        end
        resume_global[c] = near_global(resume_global[c], int'(done.resume));
      end

      if (release_valid) begin
        int c;
        c = int'(release_carrier);
        if (!owned[c]) begin
          $display("ERROR env %0d release of carrier %0d it does not own", ENV, c);
          sched_errors++;
        end
        owned[c] = 1'b0;
      end

      // records: stage streams and dma entries per carrier
      if (u_engine.timing_eq_valid) begin
        if (u_engine.timing_eq_sample.tok)
          timing_carrier <= int'(u_engine.timing_eq_token.job.carrier);
        else eng_record(ENV, timing_carrier, 0, longint'(u_engine.timing_eq_sample), 0);
      end
      if (u_engine.carrier_frame_valid) begin
        if (u_engine.carrier_frame_sample.tok) begin
          carrier_carrier <= int'(u_engine.carrier_frame_token.job.carrier);
        end else begin
          eng_record(ENV, carrier_carrier, 1, longint'(u_engine.carrier_frame_sample), 0);
        end
      end
      if (dma_valid) begin
        eng_record(ENV, int'(dma_out.carrier), 2, longint'(dma_out[63:0]), longint'(dma_out[$bits(
                   nzc_eng_out_t)-1:64]));
        if (dma_out.kind == NZC_OUT_JOB_END) job_ends[dma_out.carrier]++;
      end
    end
  end

  always_comb begin
    finished = queued_total == total_jobs() && !queued;
    for (int c = 0; c < MAX_CARRIERS; c++) begin
      if (CARRIERS[c] && (owned[c] || job_ends[c] != jobs_per_carrier)) finished = 1'b0;
    end
  end

endmodule

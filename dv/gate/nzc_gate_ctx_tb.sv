module nzc_gate_ctx_tb;
  import nzc_pkg::*;

  localparam int unsigned CARRIERS = NZC_MAX_CARRIERS;
  localparam int unsigned ENGINES = NZC_NUM_ENGINES;
  localparam int unsigned BANKS = NZC_CTX_BANKS;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned CHECK_CYCLES = 1600;
  localparam logic [31:0] WRITE_DATA = 32'h5a3c_0f96;

  logic clk;
  logic rst_n;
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

  nzc_ctx u_ctx (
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

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    engine_ctx_req_valid = '0;
    engine_ctx_req = '0;
    regs_ctx_req_valid = 1'b0;
    regs_ctx_req = '0;
    sched_all_grant_valid = 1'b0;
    sched_all_grant = '0;
    engine_sched_release_valid = '0;
    engine_sched_release_carrier = '0;
    regs_ctx_flip = '0;
    regs_ctx_clear = 1'b0;
  end

  always #1111 clk = ~clk;

  int unsigned errors = 0;

  // response data is checked only with its valid
  logic [ENGINES-1:0][BANKS-1:0] rsp_unknown;

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      assign rsp_unknown[engine][bank] = ctx_engine_rsp_valid[engine][bank] &&
          (^ctx_engine_rsp[engine][bank]) === 1'bx;
    end
  end

  task automatic check_known(input string phase, input int unsigned cycle);
    if ($isunknown(
            ctx_engine_req_ready
        ) || $isunknown(
            ctx_engine_rsp_valid
        ) || rsp_unknown != '0 || $isunknown(
            ctx_regs_req_ready
        ) || $isunknown(
            ctx_regs_rsp_valid
        ) || (ctx_regs_rsp_valid && $isunknown(
            ctx_regs_rsp
        )) || $isunknown(
            ctx_regs_flip_done
        ) || $isunknown(
            ctx_buf_reset
        ) || $isunknown(
            ctx_buf_reset_seq
        ) || $isunknown(
            ctx_regs_cfg_error
        ) || $isunknown(
            ctx_regs_stat
        ) || $isunknown(
            ctx_all_ready
        )) begin
      errors++;
      $display(
          "ERROR: unknown output %s cycle %0d: all ready %b reg ready %b reg rsp %b engine ready %b",
          phase, cycle, ctx_all_ready, ctx_regs_req_ready, ctx_regs_rsp_valid,
          ctx_engine_req_ready);
    end
  endtask

  // register port: a write from the first cycle after reset, held until taken, then a read of the
  // same half word; engine 0 reads a state word of the filter bank after both
  typedef enum int {
    STEP_WRITE,
    STEP_WRITE_RSP,
    STEP_READ,
    STEP_READ_RSP,
    STEP_ENGINE,
    STEP_ENGINE_RSP,
    STEP_DONE
  } step_e;
  step_e step = STEP_WRITE;

  always @(posedge clk) begin
    if (rst_n) begin
      case (step)
        STEP_WRITE, STEP_READ:
        if (regs_ctx_req_valid && ctx_regs_req_ready === 1'b1) begin
          regs_ctx_req_valid <= 1'b0;
          step <= step == STEP_WRITE ? STEP_WRITE_RSP : STEP_READ_RSP;
        end
        STEP_WRITE_RSP:
        if (ctx_regs_rsp_valid === 1'b1) begin
          if (ctx_regs_rsp.err !== 1'b0) begin
            errors++;
            $display("ERROR: register write answered with error %b", ctx_regs_rsp.err);
          end
          regs_ctx_req.write <= 1'b0;
          regs_ctx_req_valid <= 1'b1;
          step <= STEP_READ;
        end
        STEP_READ_RSP:
        if (ctx_regs_rsp_valid === 1'b1) begin
          if (ctx_regs_rsp.err !== 1'b0 || ctx_regs_rsp.rdata !== WRITE_DATA) begin
            errors++;
            $display("ERROR: register read gave %h error %b, not %h", ctx_regs_rsp.rdata,
                     ctx_regs_rsp.err, WRITE_DATA);
          end
          engine_ctx_req_valid[0][NZC_BANK_MF] <= 1'b1;
          step <= STEP_ENGINE;
        end
        STEP_ENGINE:
        if (ctx_engine_req_ready[0][NZC_BANK_MF] === 1'b1) begin
          engine_ctx_req_valid[0][NZC_BANK_MF] <= 1'b0;
          step <= STEP_ENGINE_RSP;
        end
        STEP_ENGINE_RSP:
        if (ctx_engine_rsp_valid[0][NZC_BANK_MF] === 1'b1) begin
          // the bank is swept with valid code words after reset, so no error is seen
          if (ctx_engine_rsp[0][NZC_BANK_MF].sbe !== 1'b0 || ctx_engine_rsp[0][NZC_BANK_MF].dbe !== 1'b0)
          begin
            errors++;
            $display("ERROR: engine read of a swept word gave sbe %b dbe %b",
                     ctx_engine_rsp[0][NZC_BANK_MF].sbe, ctx_engine_rsp[0][NZC_BANK_MF].dbe);
          end
          step <= STEP_DONE;
        end
        default: ;
      endcase
    end
  end

  initial begin
    @(posedge clk);
    #1;
    check_known("in reset", 0);
    repeat (RESET_CYCLES) @(posedge clk);
    #500;
    rst_n = 1'b1;
    regs_ctx_req_valid = 1'b1;
    regs_ctx_req = '0;
    regs_ctx_req.write = 1'b1;
    regs_ctx_req.carrier = NZC_CARRIER_W'(2);
    regs_ctx_req.bank = NZC_BANK_MF;
    regs_ctx_req.word = NZC_CTX_WORD_IDX_W'(3);
    regs_ctx_req.wdata = WRITE_DATA;
    regs_ctx_req.strb = 4'hf;
    engine_ctx_req[0][NZC_BANK_MF] = '0;
    engine_ctx_req[0][NZC_BANK_MF].carrier = NZC_CARRIER_W'(2);
    engine_ctx_req[0][NZC_BANK_MF].region = NZC_CTX_STATE;
    for (int unsigned cycle = 1; cycle <= CHECK_CYCLES; cycle++) begin
      @(posedge clk);
      #1;
      check_known("after reset", cycle);
    end
    if (step != STEP_DONE) begin
      errors++;
      $display("ERROR: accesses stopped at step %s", step.name());
    end
    if (errors == 0)
      $display(
          "PASS: control outputs known in reset and for %0d cycles after it, accesses answered",
          CHECK_CYCLES
      );
    else $display("FAIL: %0d errors", errors);
    $finish;
  end
endmodule

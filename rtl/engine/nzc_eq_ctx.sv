module nzc_eq_ctx
  import nzc_pkg::*;
#(
    parameter bit NZC_HAS_OQPSK = 1'b1,
    parameter int unsigned CFG_WORDS = 2,
    parameter int unsigned STATE_WORDS = 13,
    parameter int unsigned CLOSE_DELAY = 17
) (
    input  logic                                                         clk,
    input  logic                                                         rst_n,
    input  logic                                                         token_valid,
    input  nzc_token_t                                                   token,
    input  logic                                                         capture,
    input  logic         [          STATE_WORDS-1:0][NZC_CTX_WORD_W-1:0] save_words,
    output logic                                                         activate,
    output logic         [CFG_WORDS+STATE_WORDS-1:0][NZC_CTX_WORD_W-1:0] staged_words,
    output logic                                                         staged_initial,
    output logic                                                         staged_oqpsk,
    output logic                                                         staged_los,
    output logic         [        NZC_CARRIER_W-1:0]                     active_carrier,
    output logic                                                         eq_ctx_req_valid,
    output nzc_ctx_req_t                                                 eq_ctx_req,
    input  logic                                                         ctx_eq_req_ready,
    input  logic                                                         ctx_eq_rsp_valid,
    input  nzc_ctx_rsp_t                                                 ctx_eq_rsp,
    output logic                                                         eq_engine_saved_valid,
    output logic         [        NZC_CARRIER_W-1:0]                     eq_engine_saved_carrier
);

  localparam int unsigned LOAD_WORDS = CFG_WORDS + STATE_WORDS;
  localparam int unsigned COUNT_W = $clog2(LOAD_WORDS + 1);

  // loads into the staging set
  logic load_pending_q;
  logic [NZC_CARRIER_W-1:0] load_carrier_q;
  logic load_fresh_q;
  logic load_oqpsk_q;
  logic load_los_q;
  logic [COUNT_W-1:0] load_issue_q;
  logic [COUNT_W-1:0] load_rsp_q;
  logic [COUNT_W-1:0] load_count;
  logic load_lost_q;
  logic load_req;
  logic load_done;
  logic [LOAD_WORDS-1:0][NZC_CTX_WORD_W-1:0] staged_q;

  // saves of the working set
  logic busy_q;
  logic save_pending_q;
  logic [COUNT_W-1:0] save_issue_q;
  logic save_req;
  logic save_done;
  logic stall_save_q;
  logic req_fire;

  // close jobs
  logic close_report_fire;
  logic [NZC_CARRIER_W-1:0] close_carrier;

  logic unused_rsp_sbe;
  logic [1:0] unused_token_bits;
  assign unused_rsp_sbe = ctx_eq_rsp.sbe;
  assign unused_token_bits = {token.ctx_lost, token.timing_lock};

  assign load_count = load_fresh_q ? COUNT_W'(CFG_WORDS) : COUNT_W'(LOAD_WORDS);
  assign load_req = load_pending_q && load_issue_q < load_count;
  assign load_done = load_pending_q && load_rsp_q == load_count;
  assign activate = load_done && !busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_pending_q <= 1'b0;
      load_carrier_q <= '0;
      load_fresh_q   <= 1'b0;
      load_oqpsk_q   <= 1'b0;
      load_los_q     <= 1'b0;
      load_issue_q   <= '0;
    end else if (token_valid && !token.job.flags.close) begin
      load_pending_q <= 1'b1;
      load_carrier_q <= token.job.carrier;
      load_fresh_q   <= token.fresh;
      load_oqpsk_q   <= NZC_HAS_OQPSK && token.modulation == NZC_MOD_OQPSK;
      load_los_q     <= token.job.flags.los;
      load_issue_q   <= '0;
    end else if (activate) begin
      load_pending_q <= 1'b0;
    end else if (load_req && !save_req && req_fire) begin
      load_issue_q <= load_issue_q + 1'b1;
    end
  end

  // responses in issue order, a double-bit error on state loses the whole state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_rsp_q  <= '0;
      load_lost_q <= 1'b0;
    end else if (token_valid && !token.job.flags.close) begin
      load_rsp_q  <= '0;
      load_lost_q <= 1'b0;
    end else if (ctx_eq_rsp_valid) begin
      load_rsp_q <= load_rsp_q + 1'b1;
      if (ctx_eq_rsp.dbe && load_rsp_q >= COUNT_W'(CFG_WORDS)) begin
        load_lost_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ctx_eq_rsp_valid) begin
      staged_q[load_rsp_q] <= ctx_eq_rsp.rdata;
    end
  end

  assign staged_words   = staged_q;
  assign staged_initial = load_fresh_q || load_lost_q;
  assign staged_oqpsk   = load_oqpsk_q;
  assign staged_los     = load_los_q;

  // working set: held from activation until its saves are issued
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      active_carrier <= '0;
    end else if (activate) begin
      busy_q <= 1'b1;
      active_carrier <= load_carrier_q;
    end else if (save_done) begin
      busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      save_pending_q <= 1'b0;
      save_issue_q   <= '0;
    end else if (capture && busy_q) begin
      save_pending_q <= 1'b1;
      save_issue_q   <= '0;
    end else if (save_req && req_fire) begin
      save_issue_q <= save_issue_q + 1'b1;
      if (save_issue_q == COUNT_W'(STATE_WORDS - 1)) begin
        save_pending_q <= 1'b0;
      end
    end
  end

  // a refused save is held, so a presented request never changes before acceptance
  assign save_req = save_pending_q && (stall_save_q || !load_req);
  assign eq_ctx_req_valid = load_req || save_req;
  assign req_fire = eq_ctx_req_valid && ctx_eq_req_ready;
  assign save_done = save_req && req_fire && save_issue_q == COUNT_W'(STATE_WORDS - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_save_q <= 1'b0;
    end else begin
      stall_save_q <= save_req && !ctx_eq_req_ready;
    end
  end

  always_comb begin
    eq_ctx_req = '0;
    if (!save_req) begin
      eq_ctx_req.carrier = load_carrier_q;
      eq_ctx_req.write = 1'b0;
      eq_ctx_req.region = load_issue_q < COUNT_W'(CFG_WORDS) ? NZC_CTX_CFG : NZC_CTX_STATE;
      eq_ctx_req.word = load_issue_q < COUNT_W'(CFG_WORDS) ? NZC_CTX_WORD_IDX_W'(load_issue_q)
          : NZC_CTX_WORD_IDX_W'(load_issue_q - COUNT_W'(CFG_WORDS));
    end else begin
      eq_ctx_req.carrier = active_carrier;
      eq_ctx_req.write = 1'b1;
      eq_ctx_req.region = NZC_CTX_STATE;
      eq_ctx_req.word = NZC_CTX_WORD_IDX_W'(save_issue_q);
      eq_ctx_req.wdata = save_words[save_issue_q];
    end
  end

  // close jobs load and save nothing
  nzc_engine_close #(
      .DELAY(CLOSE_DELAY)
  ) u_close (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (token_valid && token.job.flags.close),
      .start_carrier (token.job.carrier),
      .report_busy   (save_done || save_pending_q),
      .report_valid  (close_report_fire),
      .report_carrier(close_carrier)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_engine_saved_valid   <= 1'b0;
      eq_engine_saved_carrier <= '0;
    end else begin
      eq_engine_saved_valid <= save_done || close_report_fire;
      if (save_done) begin
        eq_engine_saved_carrier <= active_carrier;
      end else if (close_report_fire) begin
        eq_engine_saved_carrier <= close_carrier;
      end
    end
  end

endmodule

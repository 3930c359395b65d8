module nzc_frame_ctx
  import nzc_pkg::*;
  import nzc_ctx_word_pkg::*;
#(
    parameter int unsigned SAVE_WORDS = 10
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic                                                    load_start,
    input  logic         [   NZC_CARRIER_W-1:0]                     load_carrier,
    input  logic                                                    save_hold,
    input  logic                                                    tail_run_q,
    input  logic                                                    captured_q,
    input  logic                                                    capture_fire,
    input  logic                                                    capture_wait,
    input  logic         [   NZC_CARRIER_W-1:0]                     capture_carrier,
    input  logic         [      SAVE_WORDS-1:0][NZC_CTX_WORD_W-1:0] state_word,
    output logic                                                    load_done,
    output logic                                                    rsp_fire,
    output logic         [NZC_FRAME_WORD_W-1:0]                     rsp_word,
    output logic                                                    save_pending_q,
    output logic                                                    frame_ctx_req_valid,
    output nzc_ctx_req_t                                            frame_ctx_req,
    input  logic                                                    ctx_frame_req_ready,
    input  logic                                                    ctx_frame_rsp_valid,
    output logic                                                    frame_engine_saved_valid,
    output logic         [   NZC_CARRIER_W-1:0]                     frame_engine_saved_carrier
);

  localparam int unsigned LOAD_WORDS = 16;
  localparam int unsigned INDEX_W = 5;
  localparam logic [5:0] SAVE_DELAY = 6'd40;

  logic load_active_q;
  logic [NZC_CARRIER_W-1:0] load_carrier_q;
  logic [INDEX_W-1:0] load_issue_q;
  logic [INDEX_W-1:0] load_rsp_q;
  logic load_req;
  logic [3:0] save_issue_q;
  logic [NZC_CARRIER_W-1:0] save_carrier_q;
  logic [SAVE_WORDS-1:0][NZC_CTX_WORD_W-1:0] save_words_q;
  logic [5:0] save_wait_q;
  logic save_req;
  logic stall_save_q;
  logic req_fire;
  logic save_done;

  // load order: configuration while the previous job drains, state words after its capture
  function automatic logic [NZC_FRAME_WORD_W-1:0] load_word(input logic [INDEX_W-1:0] index);
    case (index)
      5'd0: load_word = NZC_FRAME_CFG_UW_LOW;
      5'd1: load_word = NZC_FRAME_CFG_UW_HIGH;
      5'd2: load_word = NZC_FRAME_CFG_PILOT;
      5'd3: load_word = NZC_FRAME_CFG_LENGTH;
      5'd4: load_word = NZC_FRAME_CFG_STAMP;
      5'd5: load_word = NZC_FRAME_CFG_THRESHOLD;
      5'd6: load_word = NZC_FRAME_STATE_ESTIMATE;
      5'd7: load_word = NZC_FRAME_STATE_HISTORY_I_LOW;
      5'd8: load_word = NZC_FRAME_STATE_HISTORY_I_HIGH;
      5'd9: load_word = NZC_FRAME_STATE_HISTORY_Q_LOW;
      5'd10: load_word = NZC_FRAME_STATE_HISTORY_Q_HIGH;
      5'd11: load_word = NZC_FRAME_STATE_SYNC;
      5'd12: load_word = NZC_FRAME_STATE_RECORD;
      5'd13: load_word = NZC_FRAME_STATE_STAMP;
      5'd14: load_word = NZC_FRAME_STATE_CLOSING_STAMP;
      default: load_word = NZC_FRAME_STATE_CLOSING;
    endcase
  endfunction

  // loads
  // a state word is requested only once its response lands after the previous job's capture
  assign load_req = load_active_q && load_issue_q != INDEX_W'(LOAD_WORDS) && (!load_word(
      load_issue_q
  ) [4] || !tail_run_q || captured_q);
  assign rsp_fire = ctx_frame_rsp_valid && load_active_q;
  assign rsp_word = load_word(load_rsp_q);
  assign load_done = rsp_fire && load_rsp_q == INDEX_W'(LOAD_WORDS - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_active_q <= 1'b0;
      load_carrier_q <= '0;
      load_issue_q <= '0;
      load_rsp_q <= '0;
    end else if (load_start) begin
      load_active_q <= 1'b1;
      load_carrier_q <= load_carrier;
      load_issue_q <= '0;
      load_rsp_q <= '0;
    end else begin
      if (load_req && !save_req && req_fire) begin
        load_issue_q <= load_issue_q + 1'b1;
      end
      if (rsp_fire) begin
        load_rsp_q <= load_rsp_q + 1'b1;
      end
      if (load_done) begin
        load_active_q <= 1'b0;
      end
    end
  end

  // captured state, written back after both engines' loads of a swap
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      save_pending_q <= 1'b0;
      save_issue_q   <= '0;
      save_carrier_q <= '0;
    end else if (capture_fire) begin
      save_pending_q <= 1'b1;
      save_issue_q   <= '0;
      save_carrier_q <= capture_carrier;
    end else if (save_req && req_fire) begin
      save_issue_q <= save_issue_q + 1'b1;
      if (save_issue_q == 4'(SAVE_WORDS - 1)) begin
        save_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (capture_fire) begin
      save_words_q <= state_word;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      save_wait_q <= '0;
    end else if (capture_fire) begin
      save_wait_q <= SAVE_DELAY;
    end else if (save_wait_q != '0) begin
      save_wait_q <= save_wait_q - 1'b1;
    end
  end

  // a refused save is held, so a load never overtakes it once presented
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_save_q <= 1'b0;
    end else begin
      stall_save_q <= save_req && !ctx_frame_req_ready;
    end
  end

  assign save_req = save_pending_q && (stall_save_q || (save_wait_q == '0 && ((!save_hold
      && !load_active_q) || capture_wait)));
  assign frame_ctx_req_valid = load_req || save_req;
  assign req_fire = frame_ctx_req_valid && ctx_frame_req_ready;
  assign save_done = save_req && req_fire && save_issue_q == 4'(SAVE_WORDS - 1);

  always_comb begin
    frame_ctx_req = '0;
    if (save_req) begin
      frame_ctx_req.write = 1'b1;
      frame_ctx_req.carrier = save_carrier_q;
      frame_ctx_req.region = NZC_CTX_STATE;
      frame_ctx_req.word = NZC_CTX_WORD_IDX_W'(save_issue_q);
      frame_ctx_req.wdata = save_words_q[save_issue_q];
    end else begin
      frame_ctx_req.write = 1'b0;
      frame_ctx_req.carrier = load_carrier_q;
      frame_ctx_req.region = load_word(load_issue_q) [4] ? NZC_CTX_STATE : NZC_CTX_CFG;
      frame_ctx_req.word = NZC_CTX_WORD_IDX_W'(load_word(load_issue_q) [3:0]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_engine_saved_valid   <= 1'b0;
      frame_engine_saved_carrier <= '0;
    end else begin
      frame_engine_saved_valid <= save_done;
      if (save_done) begin
        frame_engine_saved_carrier <= save_carrier_q;
      end
    end
  end

endmodule

module nzc_ctx_sva
  import nzc_pkg::*;
#(
    parameter int unsigned NZC_NUM_CARRIERS = NZC_MAX_CARRIERS,
    parameter bit NZC_HAS_EQ = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic [NZC_NUM_ENGINES-1:0][NZC_CTX_BANKS-1:0] engine_ctx_req_valid,
    input nzc_ctx_req_t [NZC_NUM_ENGINES-1:0][NZC_CTX_BANKS-1:0] engine_ctx_req,
    input logic [NZC_NUM_ENGINES-1:0][NZC_CTX_BANKS-1:0] ctx_engine_req_ready,
    input logic [NZC_NUM_ENGINES-1:0][NZC_CTX_BANKS-1:0] ctx_engine_rsp_valid,
    input logic regs_ctx_req_valid,
    input nzc_ctx_reg_req_t regs_ctx_req,
    input logic ctx_regs_req_ready,
    input logic ctx_regs_rsp_valid,
    input logic [NZC_NUM_CARRIERS-1:0] regs_ctx_flip,
    input logic [NZC_NUM_CARRIERS-1:0] ctx_regs_flip_done,
    input logic ctx_all_ready,
    input logic [NZC_NUM_CARRIERS-1:0] owned_q,
    input logic [NZC_NUM_CARRIERS-1:0] release_hit,
    input logic [NZC_NUM_CARRIERS-1:0] select_q,
    input logic reg_busy_q
);

  localparam int unsigned LATENCY = NZC_CTX_RD_LATENCY;
  localparam int unsigned MAX_LATENCY = NZC_CTX_RD_LATENCY + 2;
  localparam int unsigned COUNT_W = 8;

  // engine ports
  for (genvar engine = 0; engine < NZC_NUM_ENGINES; engine++) begin : g_engine
    for (genvar bank = 0; bank < NZC_CTX_BANKS; bank++) begin : g_bank
      logic accept_read;
      logic [COUNT_W-1:0] accepted_q;
      logic [COUNT_W-1:0] answered_q;
      logic [MAX_LATENCY-2:0][COUNT_W-1:0] accepted_past_q;
      logic [COUNT_W-1:0] answered_now;
      logic [COUNT_W-1:0] early_margin;
      logic [COUNT_W-1:0] late_margin;

      assign accept_read = engine_ctx_req_valid[engine][bank] &&
          ctx_engine_req_ready[engine][bank] && !engine_ctx_req[engine][bank].write;
      assign answered_now = answered_q + COUNT_W'(ctx_engine_rsp_valid[engine][bank]);
      assign early_margin = accepted_past_q[LATENCY-2] - answered_q;
      assign late_margin = answered_now - accepted_past_q[MAX_LATENCY-2];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          accepted_q <= '0;
          answered_q <= '0;
          accepted_past_q <= '0;
        end else begin
          accepted_q <= accepted_q + COUNT_W'(accept_read);
          answered_q <= answered_now;
          accepted_past_q <= {accepted_past_q[MAX_LATENCY-3:0], accepted_q};
        end
      end

      assert property (@(posedge clk) disable iff (!rst_n)
          engine_ctx_req_valid[engine][bank] && !ctx_engine_req_ready[engine][bank] |=>
          engine_ctx_req_valid[engine][bank] &&
          $stable(
          engine_ctx_req[engine][bank]
      ));

      // every read is answered in order, three to five cycles after its acceptance
      assert property (@(posedge clk) disable iff (!rst_n)
          ctx_engine_rsp_valid[engine][bank] |->
          early_margin != '0 && !early_margin[COUNT_W-1]);

      assert property (@(posedge clk) disable iff (!rst_n) !late_margin[COUNT_W-1]);

      // ready never depends on valid
      assert property (@(posedge clk) disable iff (!rst_n)
          ctx_engine_req_ready[engine][bank] |-> ctx_all_ready);

      assert property (@(posedge clk) disable iff (!rst_n)
          engine_ctx_req_valid[engine][bank] && engine_ctx_req[engine][bank].write |->
          engine_ctx_req[engine][bank].region == NZC_CTX_STATE);

      assert property (@(posedge clk) disable iff (!rst_n)
          engine_ctx_req_valid[engine][bank] && engine_ctx_req[engine][bank].region == NZC_CTX_CFG
          |-> !engine_ctx_req[engine][bank].word[4]);

      if (bank == NZC_BANK_EQ && !NZC_HAS_EQ) begin : g_absent
        assert property (@(posedge clk) disable iff (!rst_n) !engine_ctx_req_valid[engine][bank]);
      end
    end
  end

  // register port
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_ctx_req_valid && !ctx_regs_req_ready |=> regs_ctx_req_valid && $stable(
      regs_ctx_req
  ));

  assert property (@(posedge clk) disable iff (!rst_n) ctx_regs_rsp_valid |-> reg_busy_q);

  assert property (@(posedge clk) disable iff (!rst_n)
      regs_ctx_req_valid && regs_ctx_req.write |-> !regs_ctx_flip[regs_ctx_req.carrier]);

  // flip
  for (genvar carrier = 0; carrier < NZC_NUM_CARRIERS; carrier++) begin : g_carrier
    assert property (@(posedge clk) disable iff (!rst_n)
        owned_q[carrier] && !release_hit[carrier] |=> select_q[carrier] == $past(
        select_q[carrier]
    ));

    assert property (@(posedge clk) disable iff (!rst_n)
        ctx_regs_flip_done[carrier] |-> regs_ctx_flip[carrier]);

    assert property (@(posedge clk) disable iff (!rst_n)
        ctx_regs_flip_done[carrier] |=> !regs_ctx_flip[carrier]);
  end

endmodule

bind nzc_ctx nzc_ctx_sva #(
    .NZC_NUM_CARRIERS(NZC_NUM_CARRIERS),
    .NZC_HAS_EQ      (NZC_HAS_EQ)
) u_nzc_ctx_sva (
    .clk                 (clk),
    .rst_n               (rst_n),
    .engine_ctx_req_valid(engine_ctx_req_valid),
    .engine_ctx_req      (engine_ctx_req),
    .ctx_engine_req_ready(ctx_engine_req_ready),
    .ctx_engine_rsp_valid(ctx_engine_rsp_valid),
    .regs_ctx_req_valid  (regs_ctx_req_valid),
    .regs_ctx_req        (regs_ctx_req),
    .ctx_regs_req_ready  (ctx_regs_req_ready),
    .ctx_regs_rsp_valid  (ctx_regs_rsp_valid),
    .regs_ctx_flip       (regs_ctx_flip),
    .ctx_regs_flip_done  (ctx_regs_flip_done),
    .ctx_all_ready       (ctx_all_ready),
    .owned_q             (owned_q),
    .release_hit         (release_hit),
    .select_q            (select_q),
    .reg_busy_q          (reg_busy_q)
);

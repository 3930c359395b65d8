module nzc_regs_sva
  import nzc_pkg::*;
#(
    parameter int unsigned NZC_NUM_CARRIERS = NZC_MAX_CARRIERS
) (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pready,
    input logic pslverr,
    input logic regs_ctx_req_valid,
    input nzc_ctx_reg_req_t regs_ctx_req,
    input logic ctx_regs_req_ready,
    input logic [NZC_NUM_CARRIERS-1:0] regs_ctx_flip,
    input logic [NZC_NUM_CARRIERS-1:0] ctx_regs_flip_done,
    input logic [NZC_NUM_CARRIERS-1:0] regs_tuner_epoch,
    input logic [NZC_NUM_CARRIERS-1:0] regs_buf_epoch,
    input logic [NZC_NUM_CARRIERS-1:0] carrier_pending
);

  // apb response
  always_comb begin
    if (!rst_n) begin
      assert (!pready);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable);

  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  // registered response, one cycle per transfer
  assert property (@(posedge clk) disable iff (!rst_n) pready |=> !pready);

  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |-> !pready);

  // context port handshake
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_ctx_req_valid && !ctx_regs_req_ready |=> regs_ctx_req_valid && $stable(
      regs_ctx_req
  ));

  // no shadow write reaches the store while a command is pending
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_ctx_req_valid && regs_ctx_req.write |->
      !regs_ctx_flip[regs_ctx_req.carrier]);

  for (genvar carrier = 0; carrier < NZC_NUM_CARRIERS; carrier++) begin : g_carrier
    // the flip request falls the cycle after done
    assert property (@(posedge clk) disable iff (!rst_n)
        ctx_regs_flip_done[carrier] && regs_ctx_flip[carrier] |=> !regs_ctx_flip[carrier]);

    // a flip request always belongs to a pending command
    assert property (@(posedge clk) disable iff (!rst_n)
        regs_ctx_flip[carrier] == carrier_pending[carrier]);

    assert property (@(posedge clk) disable iff (!rst_n)
        regs_tuner_epoch[carrier] == regs_buf_epoch[carrier]);

    assert property (@(posedge clk) disable iff (!rst_n)
        regs_tuner_epoch[carrier] |=> !regs_tuner_epoch[carrier]);
  end

endmodule

bind nzc_regs nzc_regs_sva #(
    .NZC_NUM_CARRIERS(NZC_NUM_CARRIERS)
) u_nzc_regs_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .psel              (psel),
    .penable           (penable),
    .pready            (pready),
    .pslverr           (pslverr),
    .regs_ctx_req_valid(regs_ctx_req_valid),
    .regs_ctx_req      (regs_ctx_req),
    .ctx_regs_req_ready(ctx_regs_req_ready),
    .regs_ctx_flip     (regs_ctx_flip),
    .ctx_regs_flip_done(ctx_regs_flip_done),
    .regs_tuner_epoch  (regs_tuner_epoch),
    .regs_buf_epoch    (regs_buf_epoch),
    .carrier_pending   (carrier_pending)
);

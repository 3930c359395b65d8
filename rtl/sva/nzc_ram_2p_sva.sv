module nzc_ram_2p_sva #(
    parameter int unsigned DEPTH = 128
) (
    input logic                     clk,
    input logic                     wr_req,
    input logic [$clog2(DEPTH)-1:0] wr_addr,
    input logic                     rd_req,
    input logic [$clog2(DEPTH)-1:0] rd_addr
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  assert property (@(posedge clk) !$isunknown({wr_req, rd_req}));
  assert property (@(posedge clk) wr_req |-> !$isunknown(wr_addr));
  assert property (@(posedge clk) rd_req |-> !$isunknown(rd_addr));

  if (DEPTH != 2 ** ADDR_W) begin : g_range
    assert property (@(posedge clk) wr_req |-> wr_addr <= ADDR_W'(DEPTH - 1));
    assert property (@(posedge clk) rd_req |-> rd_addr <= ADDR_W'(DEPTH - 1));
  end

  // the read result of a word written in the same cycle is undefined
  assert property (@(posedge clk) wr_req && rd_req |-> wr_addr != rd_addr);

endmodule

bind nzc_ram_2p nzc_ram_2p_sva #(
    .DEPTH(DEPTH)
) u_nzc_ram_2p_sva (
    .clk    (clk),
    .wr_req (wr_req),
    .wr_addr(wr_addr),
    .rd_req (rd_req),
    .rd_addr(rd_addr)
);

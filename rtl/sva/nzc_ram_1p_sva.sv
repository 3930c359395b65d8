module nzc_ram_1p_sva #(
    parameter int unsigned DEPTH = 256
) (
    input logic                     clk,
    input logic                     ram_req,
    input logic                     ram_we,
    input logic [$clog2(DEPTH)-1:0] ram_addr
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  assert property (@(posedge clk) !$isunknown(ram_req));
  assert property (@(posedge clk) ram_req |-> !$isunknown({ram_we, ram_addr}));

  if (DEPTH != 2 ** ADDR_W) begin : g_range
    assert property (@(posedge clk) ram_req |-> ram_addr <= ADDR_W'(DEPTH - 1));
  end

endmodule

bind nzc_ram_1p nzc_ram_1p_sva #(
    .DEPTH(DEPTH)
) u_nzc_ram_1p_sva (
    .clk     (clk),
    .ram_req (ram_req),
    .ram_we  (ram_we),
    .ram_addr(ram_addr)
);

module nzc_carrier_oqpsk_sva
  import nzc_pkg::*;
#(
    parameter int unsigned SWAP_DELAY = 8
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  oqpsk,
    input logic                  load_valid,
    input logic                  swap_fb,
    input logic                  swap_q,
    input logic [SWAP_DELAY-1:0] swap_pending_q
);

  logic [2:0] armed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= '0;
    end else if (armed_q != 3'd7) begin
      armed_q <= armed_q + 1'b1;
    end
  end

  // checks are at least eight symbols apart, so one swap at a time is in flight
  assert property (@(posedge clk) disable iff (!rst_n || armed_q != 3'd7) $onehot0(
      {swap_pending_q, oqpsk && swap_fb}
  ));

  // the swap moves only at a load or when a pulse has run through the delay
  assert property (@(posedge clk) disable iff (!rst_n || armed_q != 3'd7) swap_q != $past(
      swap_q
  ) |-> $past(
      load_valid
  ) || $past(
      swap_pending_q[SWAP_DELAY-1]
  ));

endmodule

bind nzc_carrier_oqpsk nzc_carrier_oqpsk_sva #(
    .SWAP_DELAY(SWAP_DELAY)
) u_nzc_carrier_oqpsk_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .oqpsk         (oqpsk),
    .load_valid    (load_valid),
    .swap_fb       (swap_fb),
    .swap_q        (swap_q),
    .swap_pending_q(swap_pending_q)
);

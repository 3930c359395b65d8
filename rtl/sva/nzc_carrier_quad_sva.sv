module nzc_carrier_quad_sva
  import nzc_pkg::*;
#(
    parameter int unsigned WINDOW_W = 36
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       step,
    input logic signed [WINDOW_W-1:0] norm_re_q,
    input logic signed [WINDOW_W-1:0] norm_im_q,
    input nzc_cplx_t                  sum_q
);

  logic [WINDOW_W-2:0] norm_bits;
  logic loaded_q;

  // the window and its shift are loaded together, so the checks start after the first load
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= 1'b0;
    end else if (step) begin
      loaded_q <= 1'b1;
    end
  end

  assign norm_bits = (norm_re_q[WINDOW_W-2:0] ^ {(WINDOW_W - 1) {norm_re_q[WINDOW_W-1]}})
      | (norm_im_q[WINDOW_W-2:0] ^ {(WINDOW_W - 1) {norm_im_q[WINDOW_W-1]}});

  // the normalized window keeps its sign and has its highest significant bit at bit 14
  assert property (@(posedge clk) disable iff (!rst_n) step && loaded_q && norm_bits != '0 |=>
      (sum_q.re[15] != sum_q.re[14]) || (sum_q.im[15] != sum_q.im[14]));

  assert property (@(posedge clk) disable iff (!rst_n) step && loaded_q |=> sum_q.re[15] == $past(
      norm_re_q[WINDOW_W-1]
  ) && sum_q.im[15] == $past(
      norm_im_q[WINDOW_W-1]
  ));

endmodule

bind nzc_carrier_quad nzc_carrier_quad_sva #(
    .WINDOW_W(WINDOW_W)
) u_nzc_carrier_quad_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .step     (step),
    .norm_re_q(norm_re_q),
    .norm_im_q(norm_im_q),
    .sum_q    (sum_q)
);

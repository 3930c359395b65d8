module nzc_tuner_los_fir_sva
  import nzc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic run,
    input logic flush,
    input logic take,
    input logic start_q,
    input logic busy_q,
    input logic product_valid_q,
    input logic pair_valid_q,
    input logic pair_first_q,
    input logic acc_done_q,
    input logic [NZC_LOS_COEFS-1:0][NZC_LOS_COEF_W-1:0] regs_los_coef,
    input logic [NZC_LOS_COEFS-1:0][NZC_LOS_COEF_W-1:0] los_coef_q
);

  // the products of one result end before the next pre-add overwrites their operands
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n || flush) start_q |-> !busy_q && !product_valid_q);

  // the sum of one result is read before the first pair of the next one restarts it
  a_sum_read_first :
  assert property (@(posedge clk) disable iff (!rst_n || flush) acc_done_q |-> !(pair_valid_q && pair_first_q));

  // the registered coefficients are current whenever a product reads them
  a_coef_current :
  assert property (@(posedge clk) disable iff (!rst_n || flush) run && busy_q |-> los_coef_q == regs_los_coef);

  // two presented samples are at least four run cycles apart
  a_take_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || flush) take |=> !take [* 3]);

  c_result :
  cover property (@(posedge clk) run && acc_done_q);

endmodule

bind nzc_tuner_los_fir nzc_tuner_los_fir_sva u_nzc_tuner_los_fir_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .run            (run),
    .flush          (flush),
    .take           (take),
    .start_q        (start_q),
    .busy_q         (busy_q),
    .product_valid_q(product_valid_q),
    .pair_valid_q   (pair_valid_q),
    .pair_first_q   (pair_first_q),
    .acc_done_q     (acc_done_q),
    .regs_los_coef  (regs_los_coef),
    .los_coef_q     (los_coef_q)
);

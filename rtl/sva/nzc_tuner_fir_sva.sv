module nzc_tuner_fir_sva #(
    localparam int unsigned ACC_W  = 36,
    localparam int unsigned DATA_W = 20,
    localparam int unsigned STAGES = 7
) (
    input logic clk,
    input logic rst_n,
    input logic run,
    input logic [STAGES-1:1] valid_q,
    input logic sum_valid,
    input logic signed [ACC_W-1:0] rounded
);

  localparam logic signed [ACC_W-1:0] LIMIT = ACC_W'(1) <<< (DATA_W - 1);

  // the rails share the products, so outputs are at least two run cycles apart
  a_fir_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) !(valid_q[1] && valid_q[2]));

  // the fir output fits 20 bits without saturation
  a_fir_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    run && sum_valid |-> rounded < LIMIT && rounded >= -LIMIT);

endmodule

bind nzc_tuner_fir nzc_tuner_fir_sva u_nzc_tuner_fir_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .run      (run),
    .valid_q  (valid_q),
    .sum_valid(valid_q[5] || valid_q[6]),
    .rounded  (rounded)
);

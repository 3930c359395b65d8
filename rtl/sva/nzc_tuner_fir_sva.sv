module nzc_tuner_fir_sva #(
    localparam int unsigned ACC_W = 36,
    localparam int unsigned OUT_SHIFT = 15,
    localparam int unsigned DATA_W = 20
) (
    input logic clk,
    input logic rst_n,
    input logic run,
    input logic sum_valid,
    input logic signed [ACC_W-1:0] sum_re_s6,
    input logic signed [ACC_W-1:0] sum_im_s6
);

  localparam logic signed [ACC_W-1:0] ROUND = ACC_W'(1) <<< (OUT_SHIFT - 1);
  localparam logic signed [ACC_W-1:0] LIMIT = ACC_W'(1) <<< (DATA_W - 1);

  logic signed [ACC_W-1:0] rounded_re;
  logic signed [ACC_W-1:0] rounded_im;

  assign rounded_re = (sum_re_s6 + ROUND) >>> OUT_SHIFT;
  assign rounded_im = (sum_im_s6 + ROUND) >>> OUT_SHIFT;

  // the fir output fits 20 bits without saturation
  a_fir_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    run && sum_valid |-> rounded_re < LIMIT && rounded_re >= -LIMIT &&
                          rounded_im < LIMIT && rounded_im >= -LIMIT);

endmodule

bind nzc_tuner_fir nzc_tuner_fir_sva u_nzc_tuner_fir_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .run      (run),
    .sum_valid(valid_q[6]),
    .sum_re_s6(sum_re_s6),
    .sum_im_s6(sum_im_s6)
);

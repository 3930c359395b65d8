module nzc_tuner_hb_sva
  import nzc_pkg::*;
#(
    localparam int unsigned STAGES = NZC_HB_MAX,
    localparam int unsigned FILL_W = 4
) (
    input logic clk,
    input logic rst_n,
    input logic run,
    input logic flush,
    input logic [STAGES-1:0] line_write,
    input logic [STAGES-1:0] next_odd_q,
    input logic [STAGES-1:0] pair_valid_q,
    input logic [STAGES-1:0] slot_take,
    input logic [STAGES-1:0] stage_used,
    input logic [STAGES-1:0] stage_used_q,
    input logic result_valid,
    input logic [FILL_W-1:0] fill_q[STAGES],
    input logic line_store,
    input logic line_clear
);

  a_clear_before_store :
  assert property (@(posedge clk) disable iff (!rst_n) !(line_store && line_clear));

  a_one_slot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(slot_take));

  // the registered stage decode lags hb_count by a cycle, so it may differ from the count only while
  // no pair waits for a slot and no result leaves the datapath
  a_decode_current :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    stage_used_q != stage_used |-> pair_valid_q == '0 && !result_valid);

  for (genvar i = 0; i < STAGES; i++) begin : g_stage
    // the schedule takes every pair before the next input of the stage lands
    a_pair_taken_before_even :
    assert property (@(posedge clk) disable iff (!rst_n || flush)
      run && line_write[i] && !next_odd_q[i] |-> !pair_valid_q[i]);

    a_pair_taken_before_odd :
    assert property (@(posedge clk) disable iff (!rst_n || flush)
      run && line_write[i] && next_odd_q[i] |-> !pair_valid_q[i] && !slot_take[i]);

    // a slot reads a line only after its first pair was counted
    a_slot_after_fill :
    assert property (@(posedge clk) disable iff (!rst_n) slot_take[i] |-> fill_q[i] != '0);

    c_stage_slot :
    cover property (@(posedge clk) run && slot_take[i]);
  end

endmodule

bind nzc_tuner_hb nzc_tuner_hb_sva u_nzc_tuner_hb_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .run         (run),
    .flush       (flush),
    .line_write  (line_write),
    .next_odd_q  (next_odd_q),
    .pair_valid_q(pair_valid_q),
    .slot_take   (slot_take),
    .stage_used  (stage_used),
    .stage_used_q(stage_used_q),
    .result_valid(tag_q[PIPE].valid),
    .fill_q      (fill_q),
    .line_store  (line_store),
    .line_clear  (line_clear)
);

module nzc_ctx_bank_sva (
    input logic clk,
    input logic rst_n,
    input logic init_active_q,
    input logic engine0_win,
    input logic engine1_win,
    input logic reg_win,
    input logic writeback_win,
    input logic copy_win,
    input logic [1:0] hold_valid_q,
    input logic [1:0] hold_win,
    input logic background_want,
    input logic guard_expired,
    input logic ctrl_bank_reg_start,
    input logic ctrl_bank_copy_start,
    input logic bank_ctrl_reg_done,
    input logic [1:0] reg_state_q,
    input logic [1:0] copy_state_q
);

  localparam int unsigned GUARD_LIMIT = 64;

  // one slot a cycle
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {init_active_q, engine0_win, engine1_win, reg_win, writeback_win, copy_win}
  ));

  // a held engine request takes a slot within two cycles
  for (genvar engine = 0; engine < 2; engine++) begin : g_hold
    assert property (@(posedge clk) disable iff (!rst_n)
        hold_valid_q[engine] |-> ##[0:2] hold_win[engine]);
  end

  // sweep runs alone and once
  assert property (@(posedge clk) disable iff (!rst_n) !init_active_q |=> !init_active_q);

  // guard gives the slot to the background
  assert property (@(posedge clk) disable iff (!rst_n)
      guard_expired |-> reg_win || writeback_win || copy_win);

  // no background request waits longer than the guard while engines take the slot
  assert property (@(posedge clk) disable iff (!rst_n)
      background_want && !init_active_q |-> ##[0:GUARD_LIMIT] (reg_win || writeback_win || copy_win
      || !background_want));

  // one register operation and one copy-back at a time
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_bank_reg_start |-> reg_state_q == 2'd0);

  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_bank_copy_start |-> copy_state_q == 2'd0);

  assert property (@(posedge clk) disable iff (!rst_n) bank_ctrl_reg_done |=> !bank_ctrl_reg_done);

endmodule

bind nzc_ctx_bank nzc_ctx_bank_sva u_nzc_ctx_bank_sva (
    .clk                 (clk),
    .rst_n               (rst_n),
    .init_active_q       (init_active_q),
    .engine0_win         (engine0_win),
    .engine1_win         (engine1_win),
    .reg_win             (reg_win),
    .writeback_win       (writeback_win),
    .copy_win            (copy_win),
    .hold_valid_q        (hold_valid_q),
    .hold_win            (hold_win),
    .background_want     (background_want),
    .guard_expired       (guard_expired),
    .ctrl_bank_reg_start (ctrl_bank_reg_start),
    .ctrl_bank_copy_start(ctrl_bank_copy_start),
    .bank_ctrl_reg_done  (bank_ctrl_reg_done),
    .reg_state_q         (reg_state_q),
    .copy_state_q        (copy_state_q)
);

module nzc_frame_corr_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       step_valid,
    input logic [1:0] sync_state,
    input logic [1:0] sync_seg,
    input logic [6:0] sync_pos,
    input logic       sync_late,
    input logic [7:0] cfg_uw_len,
    input logic       uw_phase_valid,
    input logic       search_phase_valid
);

  // the unique-word angle leaves with its check
  assert property (@(posedge clk) disable iff (!rst_n)
    uw_phase_valid == (step_valid && sync_state != 2'd0 && sync_seg == 2'd0
        && {1'b0, sync_pos} + 8'd1 == cfg_uw_len && !sync_late));

  // every symbol's search angle leaves with its decisions
  assert property (@(posedge clk) disable iff (!rst_n) search_phase_valid == step_valid);

endmodule

bind nzc_frame_corr nzc_frame_corr_sva u_nzc_frame_corr_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .step_valid        (step_valid),
    .sync_state        (sync_state),
    .sync_seg          (sync_seg),
    .sync_pos          (sync_pos),
    .sync_late         (sync_late),
    .cfg_uw_len        (cfg_uw_len),
    .uw_phase_valid    (uw_phase_valid),
    .search_phase_valid(search_phase_valid)
);

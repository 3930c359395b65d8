module nzc_buf_sva
  import nzc_pkg::*;
#(
    parameter int unsigned NZC_NUM_CARRIERS = NZC_MAX_CARRIERS
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic        [ NZC_NUM_ENGINES-1:0] engine_buf_rd_valid,
    input nzc_buf_rd_t [ NZC_NUM_ENGINES-1:0] engine_buf_rd,
    input logic        [ NZC_NUM_ENGINES-1:0] buf_engine_rd_valid,
    input logic                               sched_all_grant_valid,
    input nzc_grant_t                         sched_all_grant,
    input logic        [ NZC_NUM_ENGINES-1:0] buf_engine_job_valid,
    input logic        [NZC_NUM_CARRIERS-1:0] buf_sched_ready
);

  for (genvar engine = 0; engine < NZC_NUM_ENGINES; engine++) begin : g_engine
    // one read in four cycles, data exactly three cycles later
    assert property (@(posedge clk) disable iff (!rst_n)
                     engine_buf_rd_valid[engine] |=> !engine_buf_rd_valid[engine]
                     ##1 !engine_buf_rd_valid[engine] ##1 !engine_buf_rd_valid[engine]);
    assert property (@(posedge clk) disable iff (!rst_n)
                     engine_buf_rd_valid[engine] |-> ##3 buf_engine_rd_valid[engine]);
    assert property (@(posedge clk) disable iff (!rst_n) buf_engine_rd_valid[engine] |-> $past(
        engine_buf_rd_valid[engine], 3
    ));
    assert property (@(posedge clk) disable iff (!rst_n)
                     engine_buf_rd_valid[engine] |->
                     32'(engine_buf_rd[engine].carrier) < NZC_NUM_CARRIERS);

    // descriptor one cycle after the grant
    assert property (@(posedge clk) disable iff (!rst_n) buf_engine_job_valid[engine] == $past(
        sched_all_grant_valid && sched_all_grant.engine == 1'(engine)
    ));
  end

  // one engine per carrier
  assert property (@(posedge clk) disable iff (!rst_n)
                   &engine_buf_rd_valid |-> engine_buf_rd[0].carrier != engine_buf_rd[1].carrier);

  // grants name a ready carrier
  assert property (@(posedge clk) disable iff (!rst_n)
                   sched_all_grant_valid |->
                   32'(sched_all_grant.carrier) < NZC_NUM_CARRIERS
                   && buf_sched_ready[sched_all_grant.carrier]);

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(buf_sched_ready));
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(buf_engine_job_valid));
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(buf_engine_rd_valid));

endmodule

bind nzc_buf nzc_buf_sva #(
    .NZC_NUM_CARRIERS(NZC_NUM_CARRIERS)
) u_nzc_buf_sva (
    .clk                  (clk),
    .rst_n                (rst_n),
    .engine_buf_rd_valid  (engine_buf_rd_valid),
    .engine_buf_rd        (engine_buf_rd),
    .buf_engine_rd_valid  (buf_engine_rd_valid),
    .sched_all_grant_valid(sched_all_grant_valid),
    .sched_all_grant      (sched_all_grant),
    .buf_engine_job_valid (buf_engine_job_valid),
    .buf_sched_ready      (buf_sched_ready)
);

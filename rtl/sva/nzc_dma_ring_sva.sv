module nzc_dma_ring_sva
  import nzc_pkg::*;
#(
    parameter int unsigned NZC_NUM_CARRIERS = NZC_MAX_CARRIERS,
    parameter int unsigned COUNT_W = 5,
    localparam int unsigned CARRIER_IDX_W = NZC_NUM_CARRIERS > 1 ? $clog2(NZC_NUM_CARRIERS) : 1
) (
    input logic clk,
    input logic rst_n,

    input nzc_ring_cfg_t [NZC_NUM_CARRIERS-1:0]                     ring,
    input logic          [NZC_NUM_CARRIERS-1:0][NZC_RING_IDX_W-1:0] rd_idx,
    input logic          [NZC_NUM_CARRIERS-1:0][NZC_RING_IDX_W-1:0] alloc_idx,
    input logic          [NZC_NUM_CARRIERS-1:0][NZC_RING_IDX_W-1:0] wr_idx,
    input logic          [NZC_NUM_CARRIERS-1:0][       COUNT_W-1:0] records,
    input logic          [NZC_NUM_CARRIERS-1:0]                     commit,

    input logic                      slot_taken,
    input logic [ CARRIER_IDX_W-1:0] slot_carrier,
    input logic                      apply_valid,
    input logic [ CARRIER_IDX_W-1:0] apply_carrier,
    input logic                      rec_valid,
    input logic [ NZC_CARRIER_W-1:0] rec_carrier,
    input logic [NZC_RING_IDX_W-1:0] rec_slot
);

  localparam int unsigned IDX_W = NZC_RING_IDX_W;

  // high from the first rising edge out of reset on
  logic run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  function automatic logic [IDX_W:0] ring_distance(
      input logic [IDX_W-1:0] to, input logic [IDX_W-1:0] from, input logic [IDX_W-1:0] ring_slots);
    return to >= from ? {1'b0, to} - {1'b0, from} : {1'b0, to} + {1'b0, ring_slots} - {1'b0, from};
  endfunction

  for (genvar c = 0; c < NZC_NUM_CARRIERS; c++) begin : g_carrier
    // slots allocated and neither committed nor abandoned
    logic [IDX_W:0] inflight_q;
    logic taken;
    logic apply;
    logic record;
    logic [IDX_W:0] committed;
    logic [IDX_W:0] pending;
    logic [IDX_W+1:0] rec_target;
    logic [IDX_W:0] rec_expected;
    logic valid_indices;

    assign taken  = slot_taken && slot_carrier == CARRIER_IDX_W'(c);
    assign apply  = apply_valid && apply_carrier == CARRIER_IDX_W'(c);
    assign record = rec_valid && rec_carrier == NZC_CARRIER_W'(c);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        inflight_q <= '0;
      end else if (apply) begin
        inflight_q <= (IDX_W + 1)'(taken);
      end else if (taken != commit[c]) begin
        inflight_q <= taken ? inflight_q + 1'b1 : inflight_q - 1'b1;
      end
    end

    assign valid_indices = alloc_idx[c] < ring[c].slots && wr_idx[c] < ring[c].slots &&
        rd_idx[c] < ring[c].slots;
    assign committed = ring_distance(wr_idx[c], rd_idx[c], ring[c].slots);
    assign pending = ring_distance(alloc_idx[c], wr_idx[c], ring[c].slots);
    assign rec_target = (IDX_W + 2)'(wr_idx[c]) + (IDX_W + 2)'(records[c]);
    assign rec_expected = rec_target >= (IDX_W + 2)'(ring[c].slots) ?
        (IDX_W + 1)'(rec_target - (IDX_W + 2)'(ring[c].slots)) : (IDX_W + 1)'(rec_target);

    // write index never passes the allocation index
    a_wr_behind_alloc :
    assert property (@(posedge clk) !rst_n || !run_q || !valid_indices || pending == inflight_q);

    // allocation never passes the read index
    a_alloc_behind_rd :
    assert property (@(posedge clk) !rst_n || !run_q || !valid_indices ||
        committed + inflight_q <= (IDX_W + 1)'(ring[c].slots) - 1'b1);

    // only allocated slots commit
    a_commit_allocated :
    assert property (@(posedge clk) !rst_n || !run_q || !commit[c] || inflight_q != '0);

    // records go out once each, in slot order
    a_record_order :
    assert property (@(posedge clk) !rst_n || !run_q || !record || !valid_indices ||
        ({1'b0, rec_slot} == rec_expected && (IDX_W + 1)'(records[c]) < inflight_q));
  end

endmodule

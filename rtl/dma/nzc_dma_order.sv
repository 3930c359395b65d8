module nzc_dma_order
  import nzc_pkg::*;
#(
    parameter int unsigned NZC_NUM_CARRIERS = NZC_MAX_CARRIERS,
    parameter int unsigned FIFO_DEPTH = 1024
) (
    input logic clk,
    input logic rst_n,

    input  logic         [NZC_NUM_ENGINES-1:0] engine_dma_valid,
    input  nzc_eng_out_t [NZC_NUM_ENGINES-1:0] engine_dma_out,
    output logic         [NZC_NUM_ENGINES-1:0] dma_sched_room,

    output logic         order_alloc_valid,
    output nzc_eng_out_t order_alloc_entry,
    input  logic         alloc_order_ready
);

  localparam int unsigned CARRIERS = NZC_NUM_CARRIERS;
  localparam int unsigned CARRIER_IDX_W = CARRIERS > 1 ? $clog2(CARRIERS) : 1;
  localparam int unsigned ENTRY_W = $bits(nzc_eng_out_t);
  localparam int unsigned COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned ROOM_ENTRIES = NZC_OUT_ROOM_JOBS * NZC_JOB_OUT_MAX;
  localparam int unsigned ROOM_LIMIT = FIFO_DEPTH > ROOM_ENTRIES ? FIFO_DEPTH - ROOM_ENTRIES : 0;
  localparam int unsigned SKID_DEPTH = 2;

  logic [NZC_NUM_ENGINES-1:0] fifo_push_ready;
  logic [NZC_NUM_ENGINES-1:0] fifo_pop_valid;
  logic [NZC_NUM_ENGINES-1:0] fifo_pop_ready;
  nzc_eng_out_t [NZC_NUM_ENGINES-1:0] fifo_head;
  logic [NZC_NUM_ENGINES-1:0][COUNT_W-1:0] fifo_count;
  logic [NZC_NUM_ENGINES-1:0] room_q;
  logic [NZC_NUM_ENGINES-1:0] head_go;

  logic [CARRIERS-1:0][NZC_JOB_SEQ_W-1:0] exp_seq_q;

  logic skid_push_ready;
  logic select_valid;
  logic select_engine;
  nzc_eng_out_t select_entry;
  logic select_fire;
  logic last_engine_q;
  logic lock_q;
  logic lock_engine_q;

  // engine fifos
  for (genvar engine = 0; engine < NZC_NUM_ENGINES; engine++) begin : g_fifo
    logic [CARRIER_IDX_W-1:0] head_carrier;

    nzc_fifo #(
        .WIDTH(ENTRY_W),
        .DEPTH(FIFO_DEPTH)
    ) u_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(engine_dma_valid[engine]),
        .push_ready(fifo_push_ready[engine]),
        .push_data (engine_dma_out[engine]),
        .pop_valid (fifo_pop_valid[engine]),
        .pop_ready (fifo_pop_ready[engine]),
        .pop_data  (fifo_head[engine]),
        .fifo_count(fifo_count[engine])
    );

    assign head_carrier = CARRIER_IDX_W'(fifo_head[engine].carrier);
    assign head_go[engine] = fifo_pop_valid[engine] &&
        fifo_head[engine].seq == exp_seq_q[head_carrier];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        room_q[engine] <= 1'b0;
      end else begin
        room_q[engine] <= fifo_count[engine] <= COUNT_W'(ROOM_LIMIT);
      end
    end
  end

  assign dma_sched_room = room_q;

  // head selection
  always_comb begin
    select_valid  = 1'b0;
    select_engine = 1'b0;
    if (lock_q) begin
      select_valid  = head_go[lock_engine_q];
      select_engine = lock_engine_q;
    end else if (head_go[0] && head_go[1]) begin
      select_valid  = 1'b1;
      select_engine = !last_engine_q;
    end else if (head_go[0] || head_go[1]) begin
      select_valid  = 1'b1;
      select_engine = head_go[1];
    end
  end

  assign select_entry = fifo_head[select_engine];
  assign select_fire  = select_valid && skid_push_ready;

  for (genvar engine = 0; engine < NZC_NUM_ENGINES; engine++) begin : g_pop
    assign fifo_pop_ready[engine] = select_fire && select_engine == engine;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_engine_q <= 1'b0;
      lock_q <= 1'b0;
      lock_engine_q <= 1'b0;
    end else if (select_fire) begin
      last_engine_q <= select_engine;
      lock_q <= select_entry.kind == NZC_OUT_REC_LO;
      lock_engine_q <= select_engine;
    end
  end

  // expected job seq
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_seq_q <= '0;
    end else if (select_fire && select_entry.kind == NZC_OUT_JOB_END) begin
      exp_seq_q[CARRIER_IDX_W'(select_entry.carrier)] <= select_entry.seq + 1'b1;
    end
  end

  // output skid
  nzc_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(SKID_DEPTH)
  ) u_skid (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(select_fire),
      .push_ready(skid_push_ready),
      .push_data (select_entry),
      .pop_valid (order_alloc_valid),
      .pop_ready (alloc_order_ready),
      .pop_data  (order_alloc_entry),
      /* verilator lint_off PINCONNECTEMPTY */
      .fifo_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

endmodule

module nzc_dma_order_sva
  import nzc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         [NZC_NUM_ENGINES-1:0] fifo_pop_valid,
    input logic         [NZC_NUM_ENGINES-1:0] fifo_pop_ready,
    input logic         [NZC_NUM_ENGINES-1:0] head_go,
    input logic                               select_fire,
    /* verilator lint_off UNUSEDSIGNAL */
    input nzc_eng_out_t                       select_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                               lock_q
);

  // high from the first rising edge out of reset on
  logic run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  logic [NZC_CARRIER_W-1:0] lock_carrier_q;

  always_ff @(posedge clk) begin
    if (select_fire) begin
      lock_carrier_q <= select_entry.carrier;
    end
  end


  // two waiting heads never block each other
  a_no_deadlock :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q) fifo_pop_valid == '1 |-> head_go != '0);

  // only a head whose job is next leaves
  a_pop_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q)
    fifo_pop_ready == (fifo_pop_ready & head_go));
  a_one_pop :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q) !(fifo_pop_ready[0] && fifo_pop_ready[1]));

  // engine of each carrier's last job end
  logic [NZC_MAX_CARRIERS-1:0] ended_q;
  logic [NZC_MAX_CARRIERS-1:0] end_engine_q;
  logic job_end;

  assign job_end = select_fire && select_entry.kind == NZC_OUT_JOB_END;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ended_q <= '0;
      end_engine_q <= '0;
    end else if (job_end) begin
      ended_q[select_entry.carrier] <= 1'b1;
      end_engine_q[select_entry.carrier] <= fifo_pop_ready[1];
    end
  end

  c_engines_alternate :
  cover property (@(posedge clk) disable iff (!rst_n)
    job_end && ended_q[select_entry.carrier] && end_engine_q[select_entry.carrier] != fifo_pop_ready[1]);

  // record halves stay together
  a_record_pair :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q)
    lock_q && select_fire |-> select_entry.kind == NZC_OUT_REC_HI &&
      select_entry.carrier == lock_carrier_q);

endmodule

bind nzc_dma_order nzc_dma_order_sva u_order_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .fifo_pop_valid(fifo_pop_valid),
    .fifo_pop_ready(fifo_pop_ready),
    .head_go       (head_go),
    .select_fire   (select_fire),
    .select_entry  (select_entry),
    .lock_q        (lock_q)
);

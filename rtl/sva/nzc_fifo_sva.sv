module nzc_fifo_sva #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       push_valid,
    input logic                       push_ready,
    input logic [          WIDTH-1:0] push_data,
    input logic                       pop_valid,
    input logic                       pop_ready,
    input logic [          WIDTH-1:0] pop_data,
    input logic [$clog2(DEPTH+1)-1:0] fifo_count
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic push_fire;
  logic pop_fire;
  logic [WIDTH-1:0] expected_queue[$];
  logic [WIDTH-1:0] expected_head;

  assign push_fire = push_valid && push_ready;
  assign pop_fire  = pop_valid && pop_ready;

  // high from the first rising edge out of reset on
  logic run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // scoreboard of accepted words
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_queue.delete();
    end else begin
      if (pop_fire && expected_queue.size() != 0) begin
        void'(expected_queue.pop_front());
      end
      if (push_fire) begin
        expected_queue.push_back(push_data);
      end
    end
  end

  always_comb begin
    expected_head = expected_queue.size() != 0 ? expected_queue[0] : '0;
  end

  // reset
  assert property (@(posedge clk) rst_n && !run_q |-> !push_ready && !pop_valid && fifo_count == '0);

  // bounds
  assert property (@(posedge clk) disable iff (!rst_n || !run_q) fifo_count <= COUNT_W'(DEPTH));
  assert property (@(posedge clk) disable iff (!rst_n || !run_q) fifo_count == COUNT_W'(DEPTH) |-> !push_ready);
  assert property (@(posedge clk) disable iff (!rst_n || !run_q) fifo_count != COUNT_W'(DEPTH) |-> push_ready);
  assert property (@(posedge clk) disable iff (!rst_n || !run_q) fifo_count == '0 |-> !pop_valid);

  // accounting
  assert property (@(posedge clk) disable iff (!rst_n || !run_q) ##1 fifo_count == $past(
      fifo_count
  ) + COUNT_W'($past(
      push_fire
  )) - COUNT_W'($past(
      pop_fire
  )));
  assert property (@(posedge clk) disable iff (!rst_n || !run_q)
    fifo_count == COUNT_W'(expected_queue.size()));

  // order
  assert property (@(posedge clk) disable iff (!rst_n || !run_q) pop_valid |-> pop_data == expected_head);

  // prefetch delay
  assert property (@(posedge clk) disable iff (!rst_n || !run_q) fifo_count != '0 |-> ##[0:2] pop_valid);

endmodule

bind nzc_fifo nzc_fifo_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_nzc_fifo_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .push_data (push_data),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .pop_data  (pop_data),
    .fifo_count(fifo_count)
);

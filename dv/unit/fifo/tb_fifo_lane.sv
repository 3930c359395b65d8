module tb_fifo_lane #(
  parameter int unsigned WIDTH = 32,
  parameter int unsigned DEPTH = 4
) (
  input  logic        clk,
  input  logic        rst_n,
  input  int unsigned push_percent,
  input  int unsigned pop_percent,
  input  logic        measure,
  output int          errors,
  output int          full_cycles,
  output int          empty_cycles,
  output int          measured_cycles,
  output int          measured_pops,
  output int          pops
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic push_valid;
  logic push_ready;
  logic [WIDTH-1:0] push_data;
  logic pop_valid;
  logic pop_ready;
  logic [WIDTH-1:0] pop_data;
  logic [COUNT_W-1:0] fifo_count;

  logic [WIDTH-1:0] model[$];
  logic reset_seen;
  logic started;

  nzc_fifo #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
  ) u_dut (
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

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int index = 0; index < WIDTH; index++) begin
      word[index] = 1'($urandom());
    end
    return word;
  endfunction

  task automatic fail(input string what);
    if (errors < 10) begin
      $display("error: fifo %0dx%0d %s", DEPTH, WIDTH, what);
    end
    errors++;
  endtask

  initial begin
    errors = 0;
    full_cycles = 0;
    empty_cycles = 0;
    measured_cycles = 0;
    measured_pops = 0;
    pops = 0;
    push_valid = 1'b0;
    pop_ready = 1'b0;
    push_data = '0;
    reset_seen = 1'b0;
    started = 1'b0;
  end

  // inputs change at the falling edge, the transfer happens at the next rising edge
  // testbench process, blocking on purpose
  // verilator lint_off BLKSEQ
  always @(negedge clk) begin
    if (!rst_n) begin
      model.delete();
      if (push_ready !== 1'b0 || pop_valid !== 1'b0) begin
        fail("ready or valid in reset");
      end
      reset_seen = 1'b1;
      started = 1'b1;
      push_valid = 1'($urandom_range(1));
      pop_ready = 1'($urandom_range(1));
      push_data = random_word();
    end else if (started) begin
      if (int'(fifo_count) != model.size()) begin
        fail($sformatf("count %0d, model %0d", fifo_count, model.size()));
      end
      if (!reset_seen && push_ready !== (model.size() < DEPTH)) begin
        fail($sformatf("push_ready %b with %0d words", push_ready, model.size()));
      end
      reset_seen = 1'b0;
      if (pop_valid && model.size() == 0) begin
        fail("pop_valid when empty");
      end
      if (pop_valid && pop_data !== model[0]) begin
        fail($sformatf("pop %h expected %h", pop_data, model[0]));
      end
      full_cycles += int'(model.size() == DEPTH);
      empty_cycles += int'(model.size() == 0);
      measured_cycles += int'(measure);
      push_valid = $urandom_range(99) < push_percent;
      pop_ready  = $urandom_range(99) < pop_percent;
      if (pop_valid && pop_ready) begin
        void'(model.pop_front());
        pops++;
        measured_pops += int'(measure);
      end
      push_data = random_word();
      if (push_valid && push_ready) begin
        model.push_back(push_data);
      end
    end
  end
  // verilator lint_on BLKSEQ

endmodule

module tb_ram_2p_lane #(
  parameter int unsigned DEPTH = 128,
  parameter int unsigned WIDTH = 64,
  parameter int unsigned RANDOM_CYCLES = 20000
) (
  input  logic clk,
  output logic done,
  output int   errors
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic wr_req;
  logic [ADDR_W-1:0] wr_addr;
  logic [WIDTH-1:0] wr_data;
  logic rd_req;
  logic [ADDR_W-1:0] rd_addr;
  logic [WIDTH-1:0] rd_data;

  logic [WIDTH-1:0] model[int unsigned];
  logic expect_valid;
  logic [WIDTH-1:0] expect_data;

  nzc_ram_2p #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
  ) u_dut (
    .clk    (clk),
    .wr_req (wr_req),
    .wr_addr(wr_addr),
    .wr_data(wr_data),
    .rd_req (rd_req),
    .rd_addr(rd_addr),
    .rd_data(rd_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int index = 0; index < WIDTH; index++) begin
      word[index] = 1'($urandom());
    end
    return word;
  endfunction

  task automatic step(input logic write, input int unsigned waddr, input logic read,
                      input int unsigned raddr);
    logic [WIDTH-1:0] data;
    @(negedge clk);
    if (expect_valid && rd_data !== expect_data) begin
      if (errors < 10) begin
        $display("error: ram_2p %0dx%0d read %h expected %h", DEPTH, WIDTH, rd_data, expect_data);
      end
      errors++;
    end

    // a read of the word written in the same cycle is not allowed
    if (write && read && waddr == raddr) begin
      read = 1'b0;
    end
    data = random_word();
    wr_req = write;
    wr_addr = ADDR_W'(waddr);
    wr_data = data;
    rd_req = read;
    rd_addr = ADDR_W'(raddr);
    if (read) begin
      expect_valid = model.exists(raddr);
      expect_data  = expect_valid ? model[raddr] : '0;
    end
    if (write) begin
      model[waddr] = data;
    end
  endtask

  initial begin
    done = 1'b0;
    errors = 0;
    expect_valid = 1'b0;
    wr_req = 1'b0;
    rd_req = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;

    // fill while reading the previous word
    for (int unsigned addr = 0; addr < DEPTH; addr++) begin
      step(1'b1, addr, addr != 0, addr == 0 ? 0 : addr - 1);
    end
    for (int unsigned cycle = 0; cycle < RANDOM_CYCLES; cycle++) begin
      step($urandom_range(1) == 0, $urandom_range(DEPTH - 1), $urandom_range(2) != 0,
           $urandom_range(DEPTH - 1));
    end
    step(1'b0, 0, 1'b0, 0);
    step(1'b0, 0, 1'b0, 0);
    expect_valid = 1'b0;
    done = 1'b1;
  end

endmodule

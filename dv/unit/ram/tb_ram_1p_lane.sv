module tb_ram_1p_lane #(
  parameter int unsigned DEPTH = 256,
  parameter int unsigned WIDTH = 64,
  parameter int unsigned RANDOM_CYCLES = 20000
) (
  input  logic clk,
  output logic done,
  output int   errors
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic ram_req;
  logic ram_we;
  logic [ADDR_W-1:0] ram_addr;
  logic [WIDTH-1:0] ram_wdata;
  logic [WIDTH-1:0] ram_rdata;

  logic [WIDTH-1:0] model[int unsigned];
  logic expect_valid;
  logic [WIDTH-1:0] expect_data;
  int unsigned reads_checked;

  nzc_ram_1p #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
  ) u_dut (
    .clk      (clk),
    .ram_req  (ram_req),
    .ram_we   (ram_we),
    .ram_addr (ram_addr),
    .ram_wdata(ram_wdata),
    .ram_rdata(ram_rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int index = 0; index < WIDTH; index++) begin
      word[index] = 1'($urandom());
    end
    return word;
  endfunction

  // checks the output of the last read, then drives one operation
  task automatic step(input logic req, input logic we, input int unsigned addr,
                      input logic [WIDTH-1:0] data);
    @(negedge clk);
    if (expect_valid) begin
      reads_checked++;
      if (ram_rdata !== expect_data) begin
        if (errors < 10) begin
          $display("error: ram %0dx%0d read %h expected %h", DEPTH, WIDTH, ram_rdata, expect_data);
        end
        errors++;
      end
    end
    ram_req = req;
    ram_we = we;
    ram_addr = ADDR_W'(addr);
    ram_wdata = data;
    if (req && we) begin
      model[addr] = data;
    end
    if (req && !we) begin
      expect_valid = model.exists(addr);
      expect_data  = expect_valid ? model[addr] : '0;
    end
  endtask

  task automatic idle();
    step(1'b0, 1'b0, 0, random_word());
  endtask

  task automatic write_word(input int unsigned addr, input logic [WIDTH-1:0] data);
    step(1'b1, 1'b1, addr, data);
  endtask

  // the model entry is updated after the call so a forced bit can be expected
  task automatic read_word(input int unsigned addr);
    step(1'b1, 1'b0, addr, random_word());
  endtask

  task automatic expect_word(input int unsigned addr, input logic [WIDTH-1:0] data);
    model[addr] = data;
  endtask

  initial begin
    done = 1'b0;
    errors = 0;
    reads_checked = 0;
    expect_valid = 1'b0;
    ram_req = 1'b0;
    ram_we = 1'b0;
    ram_addr = '0;
    ram_wdata = '0;

    // fill, then read back in reverse with idle and write cycles between
    for (int unsigned addr = 0; addr < DEPTH; addr++) begin
      write_word(addr, random_word());
    end
    for (int addr = int'(DEPTH) - 1; addr >= 0; addr--) begin
      read_word(addr);
      if ($urandom_range(3) == 0) begin
        idle();
      end
      if ($urandom_range(3) == 0) begin
        write_word($urandom_range(DEPTH - 1), random_word());
      end
    end

    // random mix, half of it on a few hot words
    for (int unsigned cycle = 0; cycle < RANDOM_CYCLES; cycle++) begin
      int unsigned addr;
      int unsigned choice;
      addr   = $urandom_range(1) == 0 ? $urandom_range(DEPTH - 1) : $urandom_range(7) * (DEPTH / 8);
      choice = $urandom_range(9);
      if (choice < 4) begin
        write_word(addr, random_word());
      end else if (choice < 8) begin
        read_word(addr);
      end else begin
        idle();
      end
    end
    idle();
    idle();
    expect_valid = 1'b0;
    done = 1'b1;
  end

endmodule

module nzc_gate_reset #(
    parameter int unsigned RESET_CYCLES = 4
) (
    output logic clk,
    output logic rst_n
);

  // released between two edges, so the first cycle after reset is a whole one
  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
    repeat (RESET_CYCLES + 1) @(posedge clk);
    #500;
    rst_n = 1'b1;
  end

  always #1111 clk = ~clk;
endmodule

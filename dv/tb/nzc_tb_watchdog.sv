module nzc_tb_watchdog (
    input logic        clk,
    input logic        progress,
    input logic [63:0] cycle_limit,
    input logic [63:0] idle_limit
);
  import nzc_tb_pkg::*;

  longint unsigned cycles;
  longint unsigned idle;

  initial begin
    cycles = 0;
    idle   = 0;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    idle   <= progress ? 0 : idle + 1;
    if (cycle_limit != 0 && cycles >= cycle_limit) begin
      nzc_tb_report::error($sformatf("watchdog: %0d cycles", cycles));
      nzc_tb_report::finish();
    end
    if (idle_limit != 0 && idle >= idle_limit) begin
      nzc_tb_report::error($sformatf("watchdog: no progress for %0d cycles", idle));
      nzc_tb_report::finish();
    end
  end
endmodule

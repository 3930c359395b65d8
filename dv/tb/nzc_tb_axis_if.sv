// driven and sampled through virtual interfaces
// verilator lint_off UNDRIVEN
// verilator lint_off UNUSEDSIGNAL
interface nzc_tb_axis_if (
    input logic clk,
    input logic rst_n
);
  logic [63:0] tdata;
  logic        tvalid;
  logic        tready;
endinterface

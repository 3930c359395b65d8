// driven and sampled through virtual interfaces
// verilator lint_off UNDRIVEN
// verilator lint_off UNUSEDSIGNAL
interface nzc_tb_apb_if (
    input logic clk,
    input logic rst_n
);
  import nzc_pkg::*;

  logic                      psel;
  logic                      penable;
  logic                      pwrite;
  logic [NZC_APB_ADDR_W-1:0] paddr;
  logic [              31:0] pwdata;
  logic [               3:0] pstrb;
  logic [               2:0] pprot;
  logic                      pready;
  logic [              31:0] prdata;
  logic                      pslverr;
endinterface

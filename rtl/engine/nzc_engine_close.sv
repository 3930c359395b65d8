module nzc_engine_close
  import nzc_pkg::*;
#(
    parameter int unsigned DELAY = 23
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     start,
    input  logic [NZC_CARRIER_W-1:0] start_carrier,
    input  logic                     report_busy,
    output logic                     report_valid,
    output logic [NZC_CARRIER_W-1:0] report_carrier
);

  localparam int unsigned COUNT_W = $clog2(DELAY);

  logic run_q;
  logic [COUNT_W-1:0] count_q;
  logic [NZC_CARRIER_W-1:0] carrier_q;
  logic fire;
  logic report_q;

  // close jobs load and save nothing, and report after a fixed delay
  assign fire = run_q && count_q == COUNT_W'(DELAY - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
      count_q <= '0;
      carrier_q <= '0;
      report_q <= 1'b0;
    end else begin
      if (start) begin
        run_q <= 1'b1;
        count_q <= '0;
        carrier_q <= start_carrier;
      end else if (fire) begin
        run_q <= 1'b0;
      end else if (run_q) begin
        count_q <= count_q + 1'b1;
      end
      if (fire) begin
        report_q <= 1'b1;
      end else if (report_valid) begin
        report_q <= 1'b0;
      end
    end
  end

  // the report waits for a cycle without a saved report of a real job
  assign report_valid   = report_q && !report_busy;
  assign report_carrier = carrier_q;

endmodule

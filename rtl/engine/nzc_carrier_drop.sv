module nzc_carrier_drop
  import nzc_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       job_start,
    input  logic       load_init,
    input  logic       load_state,
    input  logic       load_lost,
    input  logic [3:0] load_carry,
    input  logic       load_low,
    input  logic       sym_valid,
    input  logic       sym_good,
    input  logic [6:0] cfg_drop_thr,
    output logic       drop_pulse,
    output logic [3:0] save_carry,
    output logic       save_low
);

  localparam logic [5:0] WINDOW_END = 6'd55;

  logic [7:0] sym_index_q;
  logic [6:0] count_q;
  logic [6:0] count_next;
  logic low_q;
  logic window_end;
  logic low_now;

  assign count_next = count_q + 7'(sym_good);
  assign window_end = sym_index_q[5:0] == WINDOW_END;
  assign low_now = count_next < cfg_drop_thr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_index_q <= '0;
    end else if (job_start) begin
      sym_index_q <= '0;
    end else if (sym_valid) begin
      sym_index_q <= sym_index_q + 1'b1;
    end
  end

  // a fresh carrier counts as low, so acquisition itself raises no drop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      low_q <= 1'b1;
      drop_pulse <= 1'b0;
    end else begin
      drop_pulse <= 1'b0;
      if (load_init || (load_state && load_lost)) begin
        count_q <= '0;
        low_q   <= 1'b1;
      end else if (load_state) begin
        count_q <= 7'(load_carry);
        low_q   <= load_low;
      end else if (sym_valid && window_end) begin
        count_q <= '0;
        low_q <= low_now;
        drop_pulse <= low_now && !low_q;
      end else if (sym_valid) begin
        count_q <= count_next;
      end
    end
  end

  assign save_carry = count_q[3:0];
  assign save_low   = low_q;

endmodule

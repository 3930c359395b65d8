module nzc_tb_swap_check
  import nzc_pkg::*;
  import nzc_tb_pkg::*;
#(
    parameter int unsigned SWAP_LIMIT = 64,
    parameter int unsigned SWAP_GAP   = 16
) (
    input logic clk,
    input logic rst_n,

    input logic [NZC_NUM_ENGINES-1:0][NZC_CTX_BANKS-1:0] engine_ctx_req_valid,
    input logic [NZC_NUM_ENGINES-1:0][NZC_CTX_BANKS-1:0] ctx_engine_req_ready
);

  localparam int unsigned SPAN_W = 16;

  typedef logic [SPAN_W-1:0] span_t;

  // A swap is one burst of requests of an engine on a bank, closed by SWAP_GAP idle cycles. Boundaries of
  // one engine are at least 576 cycles apart, so the loads and saves of a boundary always fall in one burst.
  logic [NZC_NUM_ENGINES-1:0][NZC_CTX_BANKS-1:0] swap_open;
  span_t [NZC_NUM_ENGINES-1:0][NZC_CTX_BANKS-1:0] swap_span;
  span_t [NZC_NUM_ENGINES-1:0][NZC_CTX_BANKS-1:0] swap_idle;
  span_t [NZC_NUM_ENGINES-1:0][NZC_CTX_BANKS-1:0] swap_last;

  longint unsigned swap_count[NZC_NUM_ENGINES][NZC_CTX_BANKS];
  int unsigned swap_longest[NZC_NUM_ENGINES][NZC_CTX_BANKS];
  bit enabled;
  int unsigned limit;

  // +swap_limit lowers the bound, to show that the assertion fires
  initial begin
    enabled = $test$plusargs("swap_check");
    if (!$value$plusargs("swap_limit=%d", limit)) limit = SWAP_LIMIT;
  end

  // burst tracking
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_open <= '0;
      swap_span <= '0;
      swap_idle <= '0;
      swap_last <= '0;
    end else begin
      for (int e = 0; e < int'(NZC_NUM_ENGINES); e++) begin
        for (int b = 0; b < int'(NZC_CTX_BANKS); b++) begin
          if (engine_ctx_req_valid[e][b]) begin
            swap_open[e][b] <= 1'b1;
            swap_idle[e][b] <= '0;
            swap_span[e][b] <= swap_open[e][b] ? swap_span[e][b] + 1'b1 : span_t'(1);
            if (ctx_engine_req_ready[e][b])
              swap_last[e][b] <= swap_open[e][b] ? swap_span[e][b] + 1'b1 : span_t'(1);
          end else if (swap_open[e][b]) begin
            swap_span[e][b] <= swap_span[e][b] + 1'b1;
            swap_idle[e][b] <= swap_idle[e][b] + 1'b1;
            if (swap_idle[e][b] == span_t'(SWAP_GAP - 1)) swap_open[e][b] <= 1'b0;
          end
        end
      end
    end
  end

  // each burst length, from its first request to the acceptance of its last
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      for (int e = 0; e < int'(NZC_NUM_ENGINES); e++) begin
        for (int b = 0; b < int'(NZC_CTX_BANKS); b++) begin
          if (swap_open[e][b] && !engine_ctx_req_valid[e][b] &&
              swap_idle[e][b] == span_t'(SWAP_GAP - 1)) begin
            swap_count[e][b]++;
            if (int'(swap_last[e][b]) > swap_longest[e][b])
              swap_longest[e][b] = int'(swap_last[e][b]);
            if (enabled) nzc_tb_report::count("swap");
          end
        end
      end
    end
  end

  for (genvar e = 0; e < NZC_NUM_ENGINES; e++) begin : gen_engine
    for (genvar b = 0; b < NZC_CTX_BANKS; b++) begin : gen_bank
      assert property (@(posedge clk) disable iff (!rst_n || !enabled)
          engine_ctx_req_valid[e][b] && swap_open[e][b] |-> swap_span[e][b] < span_t'(limit))
      else
        nzc_tb_report::error($sformatf(
                             "swap: engine %0d bank %0d still requesting %0d cycles into its swap",
                             e,
                             b,
                             swap_span[e][b] + 1'b1
                             ));
    end
  end

  // longest swap per bank
  bit ended;
  initial ended = 1'b0;
  always @(posedge clk) begin
    if (nzc_tb_report::ending && !ended && enabled) begin
      ended = 1'b1;
      for (int b = 0; b < int'(NZC_CTX_BANKS); b++) begin
        nzc_tb_report::note($sformatf(
                            "swap: bank %0d longest %0d and %0d cycles over %0d and %0d swaps (engines 0 and 1), limit %0d",
                            b,
                            swap_longest[0][b],
                            swap_longest[1][b],
                            swap_count[0][b],
                            swap_count[1][b],
                            limit
                            ));
      end
      if (nzc_tb_report::count_of("swap") == 0) nzc_tb_report::error("swap: no swap measured");
    end
  end

endmodule

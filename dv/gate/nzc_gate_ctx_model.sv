module nzc_gate_ctx_model
  import nzc_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         req_valid,
    input  nzc_ctx_req_t req,
    output logic         req_ready,
    output logic         rsp_valid,
    output nzc_ctx_rsp_t rsp,
    output int unsigned  writes
);

  // one bank of the context store as a stage sees it: every request is taken, and a read is answered
  // three cycles later with the word last written there, or zero
  localparam int unsigned KEY_W = NZC_CARRIER_W + 1 + NZC_CTX_WORD_IDX_W;

  logic [NZC_CTX_WORD_W-1:0] words[2**KEY_W];
  logic [2**KEY_W-1:0] written_q;
  logic [NZC_CTX_RD_LATENCY-1:0] pending_q;
  logic [NZC_CTX_RD_LATENCY-1:0][NZC_CTX_WORD_W-1:0] data_q;
  logic [KEY_W-1:0] key;

  assign key = {req.carrier, req.region, req.word};

  assign req_ready = rst_n;
  assign rsp_valid = pending_q[NZC_CTX_RD_LATENCY-1];
  assign rsp = {data_q[NZC_CTX_RD_LATENCY-1], 1'b0, 1'b0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      data_q <= '0;
      written_q <= '0;
      writes <= 0;
    end else begin
      pending_q <= {pending_q[NZC_CTX_RD_LATENCY-2:0], req_valid && !req.write};
      data_q <= {data_q[NZC_CTX_RD_LATENCY-2:0], NZC_CTX_WORD_W'(0)};
      if (req_valid && !req.write) begin
        data_q[0] <= written_q[key] ? words[key] : '0;
      end
      if (req_valid && req.write) begin
        words[key] <= req.wdata;
        written_q[key] <= 1'b1;
        writes <= writes + 1;
      end
    end
  end
endmodule

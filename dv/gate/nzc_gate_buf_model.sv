module nzc_gate_buf_model
  import nzc_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             rd_valid,
    input  nzc_buf_rd_t                      rd,
    output logic                             rsp_valid,
    output logic        [NZC_BUF_DATA_W-1:0] rsp_data,
    output int unsigned                      reads
);

  // the sample buffer as an engine sees it: a word read is answered three cycles later, each lane a
  // small tone that depends on the word address
  logic [NZC_BUF_RD_LATENCY-1:0] pending_q;
  logic [NZC_BUF_RD_LATENCY-1:0][NZC_BUF_ADDR_W-1:0] addr_q;
  logic [NZC_BUF_DATA_W-1:0] word;

  for (genvar lane = 0; lane < NZC_BUF_WORD_SAMPLES; lane++) begin : g_lane
    assign word[lane*2*NZC_SAMPLE_W+:2*NZC_SAMPLE_W] = {
      16'(((addr_q[NZC_BUF_RD_LATENCY-1] * 8 + lane) % 16) * 1024 - 8192),
      16'(((addr_q[NZC_BUF_RD_LATENCY-1] * 8 + lane + 4) % 16) * 1024 - 8192)
    };
  end

  assign rsp_valid = pending_q[NZC_BUF_RD_LATENCY-1];
  assign rsp_data  = word;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      addr_q <= '0;
      reads <= 0;
    end else begin
      pending_q <= {pending_q[NZC_BUF_RD_LATENCY-2:0], rd_valid};
      addr_q <= {addr_q[NZC_BUF_RD_LATENCY-2:0], rd.addr};
      if (rd_valid) reads <= reads + 1;
    end
  end
endmodule

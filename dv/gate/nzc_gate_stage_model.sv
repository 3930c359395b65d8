module nzc_gate_stage_model
  import nzc_pkg::*;
  import nzc_gate_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    output logic       valid,
    output nzc_stage_t sample,
    output nzc_token_t token
);

  // one fresh QPSK job as the stage before sends it: its token in the first cycle after
  // reset, 63 idle cycles, then 512 samples of a tone
  localparam int unsigned FIRST_SAMPLE = NZC_JOB_SWAP;
  localparam int unsigned LAST_SAMPLE = NZC_JOB_SWAP + NZC_JOB_OUTPUTS - 1;

  int unsigned cycle_q;
  int unsigned index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle_q <= 0;
    else if (cycle_q <= LAST_SAMPLE) cycle_q <= cycle_q + 1;
  end

  assign index = cycle_q - FIRST_SAMPLE;

  always_comb begin
    valid = rst_n && (cycle_q == 0 || (cycle_q >= FIRST_SAMPLE && cycle_q <= LAST_SAMPLE));
    sample = '0;
    sample.tok = (cycle_q == 0);
    sample.last = (cycle_q == LAST_SAMPLE);
    sample.sym = (cycle_q != 0) && index[0];
    sample.data.re = (cycle_q == 0) ? 16'sd0 : (index[2] ? 16'sd5000 : -16'sd5000);
    sample.data.im = (cycle_q == 0) ? 16'sd0 : (index[3] ? 16'sd5000 : -16'sd5000);
    token = '0;
    token.job = fresh_job();
    token.modulation = NZC_MOD_QPSK;
    token.fresh = 1'b1;
  end
endmodule

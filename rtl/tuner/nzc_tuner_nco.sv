module nzc_tuner_nco
  import nzc_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 run,
    input  logic                 flush,
    input  logic [NZC_NCO_W-1:0] regs_nco_freq,
    output logic [NZC_NCO_W-9:0] nco_sincos_phase0_s1,
    output logic [NZC_NCO_W-9:0] nco_sincos_phase1_s1
);

  logic [NZC_NCO_W-1:0] phase_q;
  logic [NZC_NCO_W-1:0] phase_base;
  logic [NZC_NCO_W-1:0] freq_double;
  // the low bits of the odd phase only produce the carry
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NZC_NCO_W-1:0] phase_odd;
  /* verilator lint_on UNUSEDSIGNAL */

  // the flush cycle carries sample 0 at phase 0
  assign phase_base  = flush ? '0 : phase_q;
  assign freq_double = {regs_nco_freq[NZC_NCO_W-2:0], 1'b0};
  assign phase_odd   = phase_base + regs_nco_freq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
    end else if (run || flush) begin
      phase_q <= run ? phase_base + freq_double : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (run) begin
      nco_sincos_phase0_s1 <= phase_base[NZC_NCO_W-1:8];
      nco_sincos_phase1_s1 <= phase_odd[NZC_NCO_W-1:8];
    end
  end

endmodule

module nzc_frame_align
  import nzc_pkg::*;
  import nzc_frame_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     carrier_frame_valid,
    input  nzc_stage_t               carrier_frame_sample,
    input  logic                     job_suppress_q,
    output logic                     in_sample,
    output logic                     in_sym,
    output logic                     sym_last_s1,
    output logic                     sym_last_s7,
    output logic                     sym_valid_s8,
    output logic               [8:0] sym_pos_s7,
    output logic               [8:0] sym_pos_s8,
    output nzc_cplx_t                sym_data_s7,
    output nzc_cplx_t                sym_data_s8,
    output nzc_frame_sym_evt_t       sym_evt_s7
);

  localparam int unsigned ALIGN_STAGES = 8;

  logic align_valid_q[ALIGN_STAGES];
  logic align_last_q[ALIGN_STAGES];
  logic [8:0] align_pos_q[ALIGN_STAGES];
  nzc_cplx_t align_data_q[ALIGN_STAGES];
  nzc_frame_sym_evt_t align_evt_q[ALIGN_STAGES];
  logic [8:0] pos_q;
  nzc_stage_evt_t mid_evt_q;
  nzc_frame_sym_evt_t sym_evt;
  logic job_token;

  assign job_token = carrier_frame_valid && carrier_frame_sample.tok;
  assign in_sample = carrier_frame_valid && !carrier_frame_sample.tok;
  assign in_sym = in_sample && carrier_frame_sample.sym && !job_suppress_q;

  // stream positions
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_q <= '0;
    end else if (job_token) begin
      pos_q <= '0;
    end else if (in_sample) begin
      pos_q <= pos_q + 1'b1;
    end
  end

  // alignment to the synchronizer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < ALIGN_STAGES; i++) begin
        align_valid_q[i] <= 1'b0;
        align_last_q[i]  <= 1'b0;
      end
    end else begin
      align_valid_q[0] <= in_sym;
      align_last_q[0]  <= in_sample && carrier_frame_sample.last;
      for (int i = 1; i < ALIGN_STAGES; i++) begin
        align_valid_q[i] <= align_valid_q[i-1];
        align_last_q[i]  <= align_last_q[i-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    align_pos_q[0]  <= pos_q;
    align_data_q[0] <= carrier_frame_sample.data;
    align_evt_q[0]  <= sym_evt;
    for (int i = 1; i < ALIGN_STAGES; i++) begin
      align_pos_q[i]  <= align_pos_q[i-1];
      align_data_q[i] <= align_data_q[i-1];
      align_evt_q[i]  <= align_evt_q[i-1];
    end
  end

  // a mid sample's events wait for the next symbol of the job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_evt_q <= '0;
    end else if (job_token) begin
      mid_evt_q <= '0;
    end else if (in_sym) begin
      mid_evt_q <= '0;
    end else if (in_sample && !carrier_frame_sample.sym && !job_suppress_q) begin
      mid_evt_q <= mid_evt_q | carrier_frame_sample.evt;
    end
  end

  assign sym_evt = '{
          eq: carrier_frame_sample.evt.eq_div || mid_evt_q.eq_div,
          eq_mid: mid_evt_q.eq_div,
          drop: carrier_frame_sample.evt.carrier_drop || mid_evt_q.carrier_drop,
          drop_mid: mid_evt_q.carrier_drop,
          acq: carrier_frame_sample.evt.eq_acq || mid_evt_q.eq_acq,
          slip: carrier_frame_sample.evt.carrier_slip || mid_evt_q.carrier_slip
      };

  // taps of the alignment line
  assign sym_last_s1 = align_last_q[0];
  assign sym_last_s7 = align_last_q[6];
  assign sym_valid_s8 = align_valid_q[7];
  assign sym_pos_s7 = align_pos_q[6];
  assign sym_pos_s8 = align_pos_q[7];
  assign sym_data_s7 = align_data_q[6];
  assign sym_data_s8 = align_data_q[7];
  assign sym_evt_s7 = align_evt_q[6];

endmodule

module nzc_frame_pilot
  import nzc_pkg::*;
#(
    parameter int unsigned WORD_BITS = 64,
    parameter int unsigned LEN_W = 7,
    parameter logic [1:0] SEGMENT = 2'd2,
    parameter int unsigned PART_W = 23
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      job_token,
    input  logic                      close_step,
    input  logic                      sym_valid,
    input  nzc_cplx_t                 sym_sample,
    input  logic      [WORD_BITS-1:0] cfg_known,
    input  logic      [    LEN_W-1:0] cfg_known_len,
    input  logic      [          1:0] sync_state,
    input  logic      [          1:0] sync_seg,
    input  logic      [          6:0] sync_pos,
    input  logic                      sync_late,
    input  logic                      step_valid,
    input  nzc_cplx_t                 step_sample,
    input  logic                      part_load_valid,
    input  logic      [   PART_W-1:0] part_load_re,
    input  logic      [   PART_W-1:0] part_load_im,
    input  logic                      part_clear,
    output logic      [   PART_W-1:0] part_re,
    output logic      [   PART_W-1:0] part_im,
    output logic                      phase_valid,
    output logic      [         15:0] phase
);

  localparam int unsigned SUM_W = 17 + $clog2(WORD_BITS);
  localparam int unsigned BIT_W = $clog2(WORD_BITS);
  localparam int unsigned COUNT_W = LEN_W + 1;
  localparam int unsigned PENDING = 3;

  typedef logic signed [SUM_W-1:0] sum_t;

  logic [1:0] pending_q;
  nzc_cplx_t [PENDING-1:0] recent_q;
  sum_t early_re_q;
  sum_t early_im_q;
  sum_t late_re;
  sum_t late_im;
  sum_t total_re_q;
  sum_t total_im_q;
  logic total_valid_q;
  logic in_block;
  logic part_open;
  logic block_last;
  logic [BIT_W-1:0] step_bit;
  logic step_sign;

  function automatic sum_t signed_term(input logic [15:0] value, input logic negate);
    return negate ? -sum_t'($signed(value)) : sum_t'($signed(value));
  endfunction

  assign in_block = sync_state != 2'd0 && sync_seg == SEGMENT;

  // symbols entered but not yet stepped by the synchronizer, at most three after the first of a job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      recent_q  <= '0;
    end else if (job_token) begin
      pending_q <= '0;
      recent_q  <= '0;
    end else if (sym_valid) begin
      if (pending_q != 2'(PENDING)) begin
        pending_q <= pending_q + 1'b1;
      end
      recent_q <= {recent_q[PENDING-2:0], sym_sample};
    end
  end

  // the entering symbol closes a block when the stepped symbols and the pending ones fill it. The
  // symbol after a late unique word would match too when it is the first of its job.
  assign block_last = sym_valid && in_block && !sync_late
      && COUNT_W'(sync_pos) + COUNT_W'(pending_q) + 1'b1 == COUNT_W'(cfg_known_len);

  // the last symbols of the block, whose known bits are the word's lowest bits
  always_comb begin
    late_re = signed_term(sym_sample.re, cfg_known[0]);
    late_im = signed_term(sym_sample.im, cfg_known[0]);
    for (int j = 1; j <= int'(PENDING); j++) begin
      if (j <= int'(pending_q)) begin
        late_re = late_re + signed_term(recent_q[j-1].re, cfg_known[j]);
        late_im = late_im + signed_term(recent_q[j-1].im, cfg_known[j]);
      end
    end
  end

  // stepped symbols of the block in this job, bit len - 1 - pos of the word
  assign step_bit  = BIT_W'(cfg_known_len - LEN_W'(1) - LEN_W'(sync_pos));
  assign step_sign = cfg_known[step_bit];

  // a block open at the job boundary resumes from its saved sum, which a closing step discards
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_re_q <= '0;
      early_im_q <= '0;
    end else if (part_load_valid) begin
      early_re_q <= part_open ? sum_t'($signed(part_load_re)) : '0;
      early_im_q <= part_open ? sum_t'($signed(part_load_im)) : '0;
    end else if (close_step && part_clear) begin
      early_re_q <= '0;
      early_im_q <= '0;
    end else if (step_valid && in_block) begin
      if (LEN_W'(sync_pos) + LEN_W'(1) == cfg_known_len) begin
        early_re_q <= '0;
        early_im_q <= '0;
      end else begin
        early_re_q <= early_re_q + signed_term(step_sample.re, step_sign);
        early_im_q <= early_im_q + signed_term(step_sample.im, step_sign);
      end
    end
  end

  assign part_open = in_block && !sync_late;
  assign part_re   = part_open ? PART_W'(early_re_q) : '0;
  assign part_im   = part_open ? PART_W'(early_im_q) : '0;

  // block sum, then its angle in time for the feedback of the check
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_valid_q <= 1'b0;
    end else begin
      total_valid_q <= block_last;
    end
  end

  always_ff @(posedge clk) begin
    if (block_last) begin
      total_re_q <= early_re_q + late_re;
      total_im_q <= early_im_q + late_im;
    end
  end

  nzc_frame_cordic #(
      .IN_W(SUM_W)
  ) u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (total_valid_q),
      .in_re    (total_re_q),
      .in_im    (total_im_q),
      .out_valid(phase_valid),
      .out_angle(phase)
  );

endmodule

module nzc_carrier_known
  import nzc_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        job_start,
    input  logic                        load_init,
    input  logic                        load_state,
    input  logic                        load_clear,
    input  logic [ NZC_KNOWN_GAP_W-1:0] load_gap,
    input  logic [NZC_KNOWN_SPAN_W-1:0] load_span,
    input  logic                        load_framed,
    input  logic                        fb_valid,
    input  logic [ NZC_KNOWN_GAP_W-1:0] fb_gap,
    input  logic [NZC_KNOWN_SPAN_W-1:0] fb_span,
    input  logic                        sample_valid,
    input  logic                        sample_sym,
    output logic                        sample_known,
    output logic                        sample_framed,
    output logic [ NZC_KNOWN_GAP_W-1:0] save_gap,
    output logic [NZC_KNOWN_SPAN_W-1:0] save_span,
    output logic                        save_framed
);

  localparam int unsigned FB_STAGES = 2;

  typedef struct packed {
    logic valid;
    logic [NZC_KNOWN_GAP_W-1:0] gap;
    logic [NZC_KNOWN_SPAN_W-1:0] span;
  } span_fb_t;

  span_fb_t fb_q[FB_STAGES];
  logic [NZC_KNOWN_GAP_W-1:0] gap_q;
  logic [NZC_KNOWN_SPAN_W-1:0] span_q;
  logic framed_q;
  logic last_known_q;
  logic sym_known;

  // the span lands with the rotation, two cycles after the pulse
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < FB_STAGES; i++) begin
        fb_q[i] <= '0;
      end
    end else begin
      fb_q[0] <= '{valid: fb_valid, gap: fb_gap, span: fb_span};
      for (int i = 1; i < FB_STAGES; i++) begin
        fb_q[i] <= fb_q[i-1];
      end
    end
  end

  // countdown of the payload before the span, then of the span
  assign sym_known = gap_q == '0 && span_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q  <= '0;
      span_q <= '0;
    end else if (load_init || (load_state && load_clear)) begin
      gap_q  <= '0;
      span_q <= '0;
    end else if (load_state) begin
      gap_q  <= load_gap;
      span_q <= load_span;
    end else if (fb_q[FB_STAGES-1].valid) begin
      gap_q  <= fb_q[FB_STAGES-1].gap;
      span_q <= fb_q[FB_STAGES-1].span;
    end else if (sample_valid && sample_sym) begin
      if (gap_q != '0) begin
        gap_q <= gap_q - 1'b1;
      end else if (span_q != '0) begin
        span_q <= span_q - 1'b1;
      end
    end
  end

  // frame position held by nzc_frame, as announced by the last span landed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      framed_q <= 1'b0;
    end else if (load_init) begin
      framed_q <= 1'b0;
    end else if (load_state) begin
      framed_q <= load_framed;
    end else if (fb_q[FB_STAGES-1].valid) begin
      framed_q <= fb_q[FB_STAGES-1].gap != '0 || fb_q[FB_STAGES-1].span != '0;
    end
  end

  // a mid sample takes the flag of the symbol centre before it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_known_q <= 1'b0;
    end else if (job_start) begin
      last_known_q <= 1'b0;
    end else if (sample_valid && sample_sym) begin
      last_known_q <= sym_known;
    end
  end

  assign sample_known = sample_sym ? sym_known : last_known_q;
  assign sample_framed = framed_q;
  assign save_gap = gap_q;
  assign save_span = span_q;
  assign save_framed = framed_q;

endmodule

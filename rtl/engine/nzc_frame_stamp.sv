module nzc_frame_stamp
  import nzc_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           job_start,
    input  logic [           NZC_TS_W-1:0] job_base_ts,
    input  logic [NZC_SAMPLE_NUMBER_W-1:0] job_sample_number,
    input  logic [           NZC_HB_W-1:0] job_hb_count,
    input  logic [                   15:0] cfg_ts_offset,
    input  logic [                   31:0] cfg_step,
    input  logic [                    7:0] cfg_uw_len,
    input  logic                           event_valid,
    input  logic [                    8:0] event_position,
    input  logic                           event_back,
    output logic                           stamp_valid,
    output logic [           NZC_TS_W-1:0] stamp_value
);

  logic start_q;
  logic signed [NZC_TS_W-1:0] offset_q;
  logic [NZC_TS_W-1:0] base_q;
  logic [39:0] span_q;
  logic [39:0] span_back_q;
  logic back_q;
  logic [4:0] frac_shift;
  logic [2:0] event_q;
  logic [40:0] product_q;
  logic signed [42:0] delta_q;
  logic signed [NZC_TS_W-1:0] moved_q;

  assign frac_shift = 5'd28 - 5'(job_hb_count);

  // job base and unique-word span
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= '0;
    end else begin
      start_q <= job_start;
    end
  end

  always_ff @(posedge clk) begin
    if (job_start) begin
      offset_q <= NZC_TS_W'(job_sample_number) + NZC_TS_W'($signed(cfg_ts_offset));
      span_q   <= (40'(cfg_uw_len) - 40'd1) * 40'(cfg_step) << 1;
    end
    if (start_q) begin
      base_q <= job_base_ts + NZC_TS_W'(offset_q <<< (job_hb_count + 3'd2));
      // two positions more, for a frame opened at the symbol after its word's place
      span_back_q <= span_q + (40'(cfg_step) << 1);
    end
  end

  // stamp of an event position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= '0;
    end else begin
      event_q <= {event_q[1:0], event_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (event_valid) begin
      product_q <= 41'(event_position) * 41'(cfg_step);
      back_q <= event_back;
    end
    if (event_q[0]) begin
      delta_q <= 43'(product_q) - 43'(back_q ? span_back_q : span_q);
    end
    if (event_q[1]) begin
      moved_q <= NZC_TS_W'(delta_q >>> frac_shift);
    end
    if (event_q[2]) begin
      stamp_value <= base_q + moved_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_valid <= 1'b0;
    end else begin
      stamp_valid <= event_q[2];
    end
  end

endmodule

module nzc_frame_feedback
  import nzc_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 close_step,
    input  logic          [   NZC_CARRIER_W-1:0] job_carrier,
    input  logic                                 step_valid,
    input  logic                                 step_payload,
    input  logic                                 step_frame_start,
    input  logic                                 step_fb,
    input  logic          [                 2:0] step_fb_rot,
    input  logic                                 step_check,
    input  logic          [ NZC_KNOWN_GAP_W-1:0] step_gap,
    input  logic          [NZC_KNOWN_SPAN_W-1:0] step_span,
    input  logic          [                 1:0] sync_state,
    input  logic          [                 1:0] sync_seg,
    input  logic          [                 6:0] sync_pos,
    input  logic          [                 6:0] cfg_pilot_len,
    input  logic          [                15:0] pilot_phase,
    input  logic          [                 8:0] sym_pos_s7,
    input  logic          [                 8:0] sym_pos_s8,
    output logic                                 pilot_check,
    output logic                                 frame_carrier_fb_valid,
    output nzc_frame_fb_t                        frame_carrier_fb,
    output logic                                 payload_s8,
    output logic                                 known_s8,
    output logic                                 frame_start_s8,
    output logic                                 rot_apply,
    output logic          [                 2:0] rot_r_q
);

  localparam logic [9:0] ROTATE_SPAN = 10'd16;

  logic rot_active_q;
  logic [9:0] rot_first_q;
  logic [9:0] rot_last_q;

  assign pilot_check = step_valid && sync_state != 2'd0 && sync_seg == 2'd2
      && sync_pos + 7'd1 == cfg_pilot_len;

  // feedback and the symbols in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_carrier_fb_valid <= 1'b0;
      frame_carrier_fb <= '0;
      payload_s8 <= 1'b0;
      known_s8 <= 1'b0;
      frame_start_s8 <= 1'b0;
    end else begin
      frame_carrier_fb_valid <= step_fb || step_check;
      if (step_fb || step_check) begin
        frame_carrier_fb <= '{
            carrier: job_carrier,
            rotate: step_fb,
            rotation: step_fb ? step_fb_rot : 3'd0,
            pilot: pilot_check,
            phase: pilot_check ? pilot_phase : 16'd0,
            gap: step_gap,
            span: step_span
        };
      end
      payload_s8 <= step_payload;
      known_s8 <= step_valid && sync_state != 2'd0 && !step_payload;
      frame_start_s8 <= step_frame_start;
    end
  end

  // rotation of the symbols behind a unique word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_active_q <= 1'b0;
      rot_r_q <= '0;
      rot_first_q <= '0;
      rot_last_q <= '0;
    end else if (close_step) begin
      rot_active_q <= 1'b0;
    end else if (step_fb) begin
      rot_active_q <= 1'b1;
      rot_r_q <= step_fb_rot;
      // the check symbol of a word found early is payload and turns with the symbols behind it
      rot_first_q <= 10'(sym_pos_s7) + 10'(!step_payload);
      rot_last_q <= 10'(sym_pos_s7) + ROTATE_SPAN;
    end
  end

  assign rot_apply = rot_active_q && 10'(sym_pos_s8) >= rot_first_q
      && 10'(sym_pos_s8) <= rot_last_q;

endmodule

module nzc_frame_save
  import nzc_ctx_word_pkg::*;
#(
    parameter int unsigned SAVE_WORDS = 10
) (
    input  logic                [          22:0] pilot_part_re,
    input  logic                [          22:0] pilot_part_im,
    input  logic                [          22:0] uw_part_re,
    input  logic                [          22:0] uw_part_im,
    input  logic                [         127:0] hist_i,
    input  logic                [         127:0] hist_q,
    input  logic                [           7:0] hist_count,
    input  logic                [          23:0] a_est_q,
    input  logic                [          31:0] p_est_q,
    input  logic                                 est_valid_q,
    input  logic                [           1:0] sync_state,
    input  logic                [           1:0] sync_seg,
    input  logic                [           6:0] sync_pos,
    input  logic                [          12:0] sync_ch,
    input  logic                [          16:0] sync_pay,
    input  logic                [           3:0] sync_miss,
    input  logic                                 sync_early,
    input  logic                [           2:0] sync_early_rot,
    input  logic                                 sync_late,
    input  logic                                 prev_timing_lock_q,
    input  logic                [          31:0] next_seq_q,
    input  logic                [          15:0] rec_flags_q,
    input  logic                [          63:0] rec_ts_q,
    input  logic                [          63:0] cl_word_ts,
    input  logic                [          63:0] cl_word_info,
    output nzc_frame_ctx_word_t [SAVE_WORDS-1:0] state_word
);

  logic [22:0] block_re;
  logic [22:0] block_im;
  nzc_frame_state_closing_t closing_word;

  // at most one block is open, so the other sum reads zero
  assign block_re = pilot_part_re | uw_part_re;
  assign block_im = pilot_part_im | uw_part_im;

  assign state_word[0].state_history = '{signs: hist_i[63:0]};
  assign state_word[1].state_history = '{signs: hist_i[127:64]};
  assign state_word[2].state_history = '{signs: hist_q[63:0]};
  assign state_word[3].state_history = '{signs: hist_q[127:64]};
  assign state_word[4].state_estimate = '{
          block_im_high: block_im[22:16],
          est_valid: est_valid_q,
          p_est: p_est_q,
          a_est: a_est_q,
          default: '0
      };
  assign state_word[5].state_sync = '{
          block_re_high: block_re[22:20],
          late: sync_late,
          early_rot: sync_early_rot,
          early: sync_early,
          prev_timing_lock: prev_timing_lock_q,
          hist_count: hist_count,
          miss: sync_miss,
          pay: sync_pay,
          ch: sync_ch,
          pos: sync_pos,
          seg: sync_seg,
          state: sync_state,
          default: '0
      };
  assign state_word[6].state_record = '{
          block_im_low: block_im[15:0],
          flags: rec_flags_q,
          next_seq: next_seq_q
      };
  assign state_word[7].state_stamp = '{ts: rec_ts_q};
  assign state_word[8] = nzc_frame_ctx_word_t'(cl_word_ts);

  always_comb begin
    closing_word = nzc_frame_state_closing_t'(cl_word_info);
    closing_word.block_re_low = block_re[19:0];
  end

  assign state_word[9].state_closing = closing_word;

endmodule

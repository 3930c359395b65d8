module nzc_frame
  import nzc_pkg::*;
  import nzc_ctx_word_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                carrier_frame_valid,
    input  nzc_stage_t                          carrier_frame_sample,
    input  nzc_token_t                          carrier_frame_token,
    output logic                                frame_carrier_fb_valid,
    output nzc_frame_fb_t                       frame_carrier_fb,
    output logic                                frame_ctx_req_valid,
    output nzc_ctx_req_t                        frame_ctx_req,
    input  logic                                ctx_frame_req_ready,
    input  logic                                ctx_frame_rsp_valid,
    input  nzc_ctx_rsp_t                        ctx_frame_rsp,
    output logic                                frame_dma_valid,
    output nzc_eng_out_t                        frame_dma_out,
    output logic                                frame_engine_saved_valid,
    output logic            [NZC_CARRIER_W-1:0] frame_engine_saved_carrier,
    output logic                                frame_regs_status_valid,
    output nzc_eng_status_t                     frame_regs_status,
    output logic            [    NZC_SAT_W-1:0] frame_regs_sat
);

  localparam int unsigned ALIGN_STAGES = 8;
  localparam int unsigned SAVE_WORDS = 10;
  localparam int unsigned TAIL_W = 5;
  localparam logic [TAIL_W-1:0] TAIL_LOAD = 5'd3;
  localparam logic [TAIL_W-1:0] TAIL_ESTIMATE = 5'd18;
  localparam logic [TAIL_W-1:0] TAIL_CAPTURE = 5'd19;
  localparam logic [TAIL_W-1:0] TAIL_JOB_END = 5'd20;
  localparam logic [9:0] ROTATE_SPAN = 10'd16;

  typedef enum logic [2:0] {
    HEAD_IDLE,
    HEAD_WAIT,
    HEAD_LOAD,
    HEAD_SCALE,
    HEAD_CLOSE,
    HEAD_RUN
  } head_e;

  typedef struct packed {
    logic [127:0] uw;
    logic [63:0] pilot;
    logic [7:0] uw_len;
    logic [16:0] payload_len;
    logic [6:0] pilot_len;
    logic [12:0] pilot_spacing;
    logic pilot_after_last;
    logic [7:0] search_thr;
    logic [7:0] check_thr;
    logic [7:0] pilot_thr;
    logic [3:0] max_miss;
    logic [2:0] est_shift;
    logic [3:0] llr_frac;
    logic [15:0] lock_snr;
    logic [31:0] step;
    logic [15:0] ts_offset;
  } frame_cfg_t;

  // job registers
  head_e head_q;
  nzc_token_t pend_q;
  nzc_token_t job_q;
  logic job_lost_q;
  logic job_suppress_q;
  logic job_close_q;
  logic own_state_dbe_q;
  logic own_cfg_dbe_q;
  frame_cfg_t cfg_q;
  logic [1:0] bits_per_symbol;

  // stream alignment
  logic align_valid_q[ALIGN_STAGES];
  logic align_last_q[ALIGN_STAGES];
  logic [8:0] align_pos_q[ALIGN_STAGES];
  nzc_cplx_t align_data_q[ALIGN_STAGES];
  logic [8:0] pos_q;
  logic in_sample;
  logic in_sym;

  // stage events, each taken at the symbol at or after its sample
  typedef struct packed {
    logic eq;
    logic eq_mid;
    logic drop;
    logic drop_mid;
    logic acq;
    logic slip;
  } sym_evt_t;

  nzc_stage_evt_t mid_evt_q;
  sym_evt_t sym_evt;
  sym_evt_t align_evt_q[ALIGN_STAGES];
  logic [63:0] cl_word_ts;
  logic [63:0] cl_word_info;

  // correlator and synchronizer
  logic [127:0] hist_i;
  logic [127:0] hist_q;
  logic [7:0] hist_count;
  logic corr_valid_s7;
  logic corr_full_s7;
  logic corr_search_s7;
  logic corr_check_s7;
  logic [2:0] corr_uw_rot_s7;
  logic [2:0] corr_sign_rot_s7;
  logic corr_pilot_s7;
  logic [2:0] corr_pilot_rot_s7;
  logic [1:0] sync_state;
  logic [1:0] sync_seg;
  logic [6:0] sync_pos;
  logic [12:0] sync_ch;
  logic [16:0] sync_pay;
  logic [3:0] sync_miss;
  logic sync_early;
  logic [2:0] sync_early_rot;
  logic sync_late;
  logic step_payload;
  logic step_frame_start;
  logic step_fb;
  logic [2:0] step_fb_rot;
  logic step_slip;
  logic step_shift;
  logic step_release;
  logic step_unchecked;
  logic step_open;
  logic step_open_flywheel;
  logic step_open_slip;
  logic step_frame_loss;
  logic step_check;
  logic [NZC_KNOWN_GAP_W-1:0] step_gap;
  logic [NZC_KNOWN_SPAN_W-1:0] step_span;
  logic pilot_check;
  logic pilot_phase_valid;
  logic [15:0] pilot_phase;
  logic sync_load;
  logic sync_force_search;
  logic sync_force_init;
  logic hist_load_valid;
  logic [1:0] hist_load_word;
  logic hist_zero;
  logic count_clear;
  logic count_load_valid;

  // symbol path
  logic payload_s8;
  logic frame_start_s8;
  logic rot_active_q;
  logic [2:0] rot_r_q;
  logic [9:0] rot_first_q;
  logic [9:0] rot_last_q;
  logic rot_apply;
  logic power_valid;
  logic [23:0] power_value;
  logic radial_valid;
  logic [16:0] radial_value;
  logic llr_valid;
  nzc_out_llr_t llr_entry;
  logic llr_next;
  logic [1:0] rot_sat;
  logic [1:0] llr_sat;
  logic hard_mismatch;

  // estimators and scale
  logic [23:0] a_est_q;
  logic [31:0] p_est_q;
  logic est_valid_q;
  logic [31:0] sum_a_q;
  logic [31:0] sum_p_q;
  logic scale_start;
  logic scale_done;
  logic [15:0] scale_value;
  logic [5:0] shift_value;
  logic [15:0] snr_value;
  logic [15:0] noise_var_value;
  logic noise_var_sat;
  logic scale_ready_q;
  logic scale_kick_q;
  logic [15:0] lock_snr_q;
  logic [2:0] est_shift_q;
  logic frame_lock_q;
  logic signed [33:0] a_diff;
  logic signed [33:0] p_diff;
  logic [23:0] a_next;
  logic [31:0] p_next;

  // records
  logic [31:0] next_seq_q;
  logic [15:0] rec_flags_q;
  logic [63:0] rec_ts_q;
  logic prev_timing_lock_q;
  logic stamp_start;
  logic stamp_event;
  logic stamp_valid;
  logic [63:0] stamp_value;
  logic [15:0] job_flag_bits;
  logic job_acquire_q;
  logic rq_valid_q;
  logic rq_push;

  // tail, status and output
  logic tail_run_q;
  logic [TAIL_W-1:0] tail_count_q;
  logic job_end_pending_q;
  logic job_end_sent_q;
  logic job_end_fire;
  logic capture_fire;
  logic capture_wait;
  logic captured_q;
  nzc_evt_t evt_q;

  // context access
  logic load_start;
  logic load_done;
  logic rsp_fire;
  logic [4:0] rsp_word;
  logic block_load;
  logic [22:0] pilot_part_re;
  logic [22:0] pilot_part_im;
  logic [22:0] uw_part_re;
  logic [22:0] uw_part_im;
  logic [22:0] block_re;
  logic [22:0] block_im;
  logic [22:0] block_load_re;
  logic [22:0] block_load_im;
  logic [2:0] block_re_high_q;
  logic [6:0] block_im_high_q;
  logic [15:0] block_im_low_q;
  nzc_frame_state_closing_t closing_word;
  nzc_frame_ctx_word_t rsp_data;
  logic save_hold;
  logic save_pending_q;
  nzc_frame_ctx_word_t [SAVE_WORDS-1:0] state_word;

  // read data arrives corrected, so a single-bit error needs no action here
  logic unused_rsp_sbe;
  assign unused_rsp_sbe = ctx_frame_rsp.sbe;
  assign rsp_data = nzc_frame_ctx_word_t'(ctx_frame_rsp.rdata);

  assign in_sample = carrier_frame_valid && !carrier_frame_sample.tok;
  assign in_sym = in_sample && carrier_frame_sample.sym && !job_suppress_q;

  always_comb begin
    case (job_q.modulation)
      NZC_MOD_BPSK: bits_per_symbol = 2'd1;
      NZC_MOD_8PSK: bits_per_symbol = 2'd3;
      default: bits_per_symbol = 2'd2;
    endcase
  end

  always_comb begin
    job_flag_bits = '0;
    job_flag_bits[NZC_FLAG_LOS] = job_q.job.flags.los;
    job_flag_bits[NZC_FLAG_OVR] = job_q.job.flags.ovr;
    job_flag_bits[NZC_FLAG_OVERFLOW] = job_q.job.flags.overflow;
    job_flag_bits[NZC_FLAG_TIMING_UNLOCK] = !job_q.timing_lock;
    job_flag_bits[NZC_FLAG_ACQUIRE] = job_acquire_q;
  end

  // stream positions and alignment to the synchronizer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_q <= '0;
    end else if (carrier_frame_valid && carrier_frame_sample.tok) begin
      pos_q <= '0;
    end else if (in_sample) begin
      pos_q <= pos_q + 1'b1;
    end
  end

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
    end else if (carrier_frame_valid && carrier_frame_sample.tok) begin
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

  // unique-word and pilot correlator
  nzc_frame_corr u_corr (
      .clk               (clk),
      .rst_n             (rst_n),
      .job_token         (carrier_frame_valid && carrier_frame_sample.tok),
      .close_step        (head_q == HEAD_CLOSE),
      .sym_valid         (in_sym),
      .sym_sample        (carrier_frame_sample.data),
      .cfg_uw            (cfg_q.uw),
      .cfg_pilot         (cfg_q.pilot),
      .cfg_uw_len        (cfg_q.uw_len),
      .cfg_pilot_len     (cfg_q.pilot_len),
      .cfg_search_thr    (cfg_q.search_thr),
      .cfg_check_thr     (cfg_q.check_thr),
      .cfg_pilot_thr     (cfg_q.pilot_thr),
      .cfg_all_rotations (job_q.modulation == NZC_MOD_8PSK),
      .hist_load_valid   (hist_load_valid),
      .hist_load_word    (hist_load_word),
      .hist_load_data    (rsp_data.state_history.signs),
      .hist_zero         (hist_zero),
      .count_clear       (count_clear),
      .count_load_valid  (count_load_valid),
      .count_load_data   (rsp_data.state_sync.hist_count),
      .sync_state        (sync_state),
      .sync_seg          (sync_seg),
      .sync_pos          (sync_pos),
      .sync_late         (sync_late),
      .step_valid        (corr_valid_s7),
      .step_sample       (align_data_q[6]),
      .uw_part_load_valid(block_load),
      .uw_part_load_re   (block_load_re),
      .uw_part_load_im   (block_load_im),
      .uw_part_clear     (sync_force_init || sync_force_search),
      .uw_part_re        (uw_part_re),
      .uw_part_im        (uw_part_im),
      .pilot_phase_valid (pilot_phase_valid),
      .pilot_phase       (pilot_phase),
      .hist_i            (hist_i),
      .hist_q            (hist_q),
      .hist_count        (hist_count),
      .corr_valid_s7     (corr_valid_s7),
      .corr_full_s7      (corr_full_s7),
      .corr_search_s7    (corr_search_s7),
      .corr_check_s7     (corr_check_s7),
      .corr_uw_rot_s7    (corr_uw_rot_s7),
      .corr_sign_rot_s7  (corr_sign_rot_s7),
      .corr_pilot_s7     (corr_pilot_s7),
      .corr_pilot_rot_s7 (corr_pilot_rot_s7)
  );

  // frame synchronizer
  nzc_frame_sync #(
      .GAP_W (NZC_KNOWN_GAP_W),
      .SPAN_W(NZC_KNOWN_SPAN_W)
  ) u_sync (
      .clk                 (clk),
      .rst_n               (rst_n),
      .step_valid          (corr_valid_s7),
      .step_position       (align_pos_q[6]),
      .corr_full           (corr_full_s7),
      .corr_search         (corr_search_s7),
      .corr_check          (corr_check_s7),
      .corr_uw_rot         (corr_uw_rot_s7),
      .corr_uw_sign_rot    (corr_sign_rot_s7),
      .corr_pilot          (corr_pilot_s7),
      .corr_pilot_rot      (corr_pilot_rot_s7),
      .oqpsk               (job_q.modulation == NZC_MOD_OQPSK),
      .cfg_uw_len          (cfg_q.uw_len),
      .cfg_payload_len     (cfg_q.payload_len),
      .cfg_pilot_len       (cfg_q.pilot_len),
      .cfg_pilot_spacing   (cfg_q.pilot_spacing),
      .cfg_pilot_after_last(cfg_q.pilot_after_last),
      .cfg_max_miss        (cfg_q.max_miss),
      .load_valid          (sync_load),
      .load_state          (rsp_data.state_sync.state),
      .load_seg            (rsp_data.state_sync.seg),
      .load_pos            (rsp_data.state_sync.pos),
      .load_ch             (rsp_data.state_sync.ch),
      .load_pay            (rsp_data.state_sync.pay),
      .load_miss           (rsp_data.state_sync.miss),
      .load_early          (rsp_data.state_sync.early),
      .load_early_rot      (rsp_data.state_sync.early_rot),
      .load_late           (rsp_data.state_sync.late),
      .force_search        (sync_force_search),
      .force_init          (sync_force_init),
      .sync_state          (sync_state),
      .sync_seg            (sync_seg),
      .sync_pos            (sync_pos),
      .sync_ch             (sync_ch),
      .sync_pay            (sync_pay),
      .sync_miss           (sync_miss),
      .sync_early          (sync_early),
      .sync_early_rot      (sync_early_rot),
      .sync_late           (sync_late),
      .step_payload        (step_payload),
      .step_frame_start    (step_frame_start),
      .step_fb             (step_fb),
      .step_fb_rot         (step_fb_rot),
      .step_slip           (step_slip),
      .step_shift          (step_shift),
      .step_release        (step_release),
      .step_unchecked      (step_unchecked),
      .step_open           (step_open),
      .step_open_flywheel  (step_open_flywheel),
      .step_frame_loss     (step_frame_loss),
      .step_check          (step_check),
      .step_gap            (step_gap),
      .step_span           (step_span)
  );

  // phase of every pilot block
  nzc_frame_pilot u_pilot (
      .clk            (clk),
      .rst_n          (rst_n),
      .job_token      (carrier_frame_valid && carrier_frame_sample.tok),
      .close_step     (head_q == HEAD_CLOSE),
      .sym_valid      (in_sym),
      .sym_sample     (carrier_frame_sample.data),
      .cfg_known      (cfg_q.pilot),
      .cfg_known_len  (cfg_q.pilot_len),
      .sync_state     (sync_state),
      .sync_seg       (sync_seg),
      .sync_pos       (sync_pos),
      .sync_late      (1'b0),
      .step_valid     (corr_valid_s7),
      .step_sample    (align_data_q[6]),
      .part_load_valid(block_load),
      .part_load_re   (block_load_re),
      .part_load_im   (block_load_im),
      .part_clear     (sync_force_init || sync_force_search),
      .part_re        (pilot_part_re),
      .part_im        (pilot_part_im),
      .phase_valid    (pilot_phase_valid),
      .phase          (pilot_phase)
  );

  assign pilot_check = corr_valid_s7 && sync_state != 2'd0 && sync_seg == 2'd2
      && sync_pos + 7'd1 == cfg_q.pilot_len;

  // feedback and the symbols in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_carrier_fb_valid <= 1'b0;
      frame_carrier_fb <= '0;
      payload_s8 <= 1'b0;
      frame_start_s8 <= 1'b0;
    end else begin
      frame_carrier_fb_valid <= step_fb || step_check;
      if (step_fb || step_check) begin
        frame_carrier_fb <= '{
            carrier: job_q.job.carrier,
            rotate: step_fb,
            rotation: step_fb ? step_fb_rot : 3'd0,
            pilot: pilot_check,
            phase: pilot_check ? pilot_phase : 16'd0,
            gap: step_gap,
            span: step_span
        };
      end
      payload_s8 <= step_payload;
      frame_start_s8 <= step_frame_start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_active_q <= 1'b0;
      rot_r_q <= '0;
      rot_first_q <= '0;
      rot_last_q <= '0;
    end else if (head_q == HEAD_CLOSE) begin
      rot_active_q <= 1'b0;
    end else if (step_fb) begin
      rot_active_q <= 1'b1;
      rot_r_q <= step_fb_rot;
      rot_first_q <= 10'(align_pos_q[6]) + 10'd1;
      rot_last_q <= 10'(align_pos_q[6]) + ROTATE_SPAN;
    end
  end

  assign rot_apply = rot_active_q && 10'(align_pos_q[7]) >= rot_first_q
      && 10'(align_pos_q[7]) <= rot_last_q;

  nzc_frame_llr u_llr (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (align_valid_q[7]),
      .in_sample     (align_data_q[7]),
      .in_rotate     (rot_apply),
      .in_rotation   (rot_r_q),
      .in_payload    (payload_s8),
      .in_frame_start(frame_start_s8),
      .job_modulation(job_q.modulation),
      .job_scale     (scale_value),
      .job_shift     (shift_value),
      .power_valid   (power_valid),
      .power_value   (power_value),
      .radial_valid  (radial_valid),
      .radial_value  (radial_value),
      .llr_valid     (llr_valid),
      .llr_entry     (llr_entry),
      .llr_next      (llr_next),
      .rot_sat       (rot_sat),
      .llr_sat       (llr_sat),
      .hard_mismatch (hard_mismatch)
  );

  // per-job scale, SNR and noise variance
  nzc_frame_scale u_scale (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (scale_start),
      .est_amplitude(a_est_q[23:8]),
      .est_power    (p_est_q),
      .modulation   (pend_q.modulation),
      .llr_frac     (cfg_q.llr_frac),
      .done         (scale_done),
      .scale        (scale_value),
      .shift        (shift_value),
      .snr          (snr_value),
      .noise_var    (noise_var_value),
      .noise_var_sat(noise_var_sat)
  );

  nzc_frame_stamp u_stamp (
      .clk              (clk),
      .rst_n            (rst_n),
      .job_start        (stamp_start),
      .job_base_ts      (job_q.job.base_ts),
      .job_sample_number(job_q.job.sample_number),
      .job_hb_count     (job_q.job.hb_count),
      .cfg_ts_offset    (cfg_q.ts_offset),
      .cfg_step         (cfg_q.step),
      .cfg_uw_len       (cfg_q.uw_len),
      .event_valid      (stamp_event),
      .event_position   (align_pos_q[6]),
      .stamp_valid      (stamp_valid),
      .stamp_value      (stamp_value)
  );

  assign stamp_event = step_open;

  // an offset-qpsk rail swap at a unique word also reaches the first symbols of the frame it opens,
  // and so does any rotation of a word found a symbol away from its place
  assign step_open_slip = step_slip && step_fb && (step_fb_rot[1] || step_shift)
      && job_q.modulation == NZC_MOD_OQPSK;
  assign stamp_start = head_q == HEAD_CLOSE;

  // job head: wait for the previous tail, load, scale, close
  assign load_start = head_q == HEAD_WAIT && (!tail_run_q || tail_count_q >= TAIL_LOAD);
  assign scale_start = scale_kick_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= HEAD_IDLE;
      pend_q <= '0;
      job_q <= '0;
      scale_ready_q <= 1'b0;
      scale_kick_q <= 1'b0;
    end else begin
      scale_kick_q <= rsp_fire && rsp_word == 5'h14;
      if (carrier_frame_valid && carrier_frame_sample.tok) begin
        pend_q <= carrier_frame_token;
      end
      if (scale_start) begin
        scale_ready_q <= 1'b0;
      end else if (scale_done) begin
        scale_ready_q <= 1'b1;
      end
      case (head_q)
        HEAD_IDLE, HEAD_RUN: begin
          if (carrier_frame_valid && carrier_frame_sample.tok) begin
            head_q <= HEAD_WAIT;
          end
        end
        HEAD_WAIT: begin
          if (load_start) begin
            head_q <= HEAD_LOAD;
          end
        end
        HEAD_LOAD: begin
          if (load_done) begin
            head_q <= HEAD_SCALE;
          end
        end
        // the previous job keeps the job registers until its JOB_END, and the closing step waits
        // for the job's own SNR, which decides its carrier lock
        HEAD_SCALE: begin
          if (!tail_run_q && scale_ready_q) begin
            head_q <= HEAD_CLOSE;
            job_q  <= pend_q;
          end
        end
        HEAD_CLOSE: begin
          head_q <= job_q.job.flags.close ? HEAD_IDLE : HEAD_RUN;
        end
        default: head_q <= HEAD_IDLE;
      endcase
    end
  end

  // context responses
  always_comb begin
    hist_load_valid = 1'b0;
    hist_load_word = '0;
    count_load_valid = 1'b0;
    sync_load = 1'b0;
    // a state word with a double-bit error is not used, the job closes into the initial state
    if (rsp_fire && !ctx_frame_rsp.dbe) begin
      case (rsp_word)
        5'h10, 5'h11, 5'h12, 5'h13: begin
          hist_load_valid = 1'b1;
          hist_load_word  = rsp_word[1:0];
        end
        5'h15: begin
          count_load_valid = 1'b1;
          sync_load = 1'b1;
        end
        default: begin
        end
      endcase
    end
  end

  // saved block sum, split over the spare fields of state words 4, 5, 6 and 9
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_re_high_q <= '0;
      block_im_high_q <= '0;
      block_im_low_q  <= '0;
    end else if (rsp_fire) begin
      if (rsp_word == 5'h14) begin
        block_im_high_q <= rsp_data.state_estimate.block_im_high;
      end
      if (rsp_word == 5'h15) begin
        block_re_high_q <= rsp_data.state_sync.block_re_high;
      end
      if (rsp_word == 5'h16) begin
        block_im_low_q <= rsp_data.state_record.block_im_low;
      end
    end
  end

  assign block_load = rsp_fire && !ctx_frame_rsp.dbe && rsp_word == 5'h19;
  assign block_load_re = {block_re_high_q, rsp_data.state_closing.block_re_low};
  assign block_load_im = {block_im_high_q, block_im_low_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= '0;
      own_state_dbe_q <= 1'b0;
      own_cfg_dbe_q <= 1'b0;
    end else begin
      if (load_start) begin
        own_state_dbe_q <= 1'b0;
        own_cfg_dbe_q   <= 1'b0;
      end
      if (rsp_fire) begin
        if (ctx_frame_rsp.dbe) begin
          if (rsp_word[4]) begin
            own_state_dbe_q <= 1'b1;
          end else begin
            own_cfg_dbe_q <= 1'b1;
          end
        end
        case (rsp_word)
          5'h00: cfg_q.uw[63:0] <= rsp_data.cfg_pattern.pattern;
          5'h01: cfg_q.uw[127:64] <= rsp_data.cfg_pattern.pattern;
          5'h02: cfg_q.pilot <= rsp_data.cfg_pattern.pattern;
          5'h03: begin
            cfg_q.uw_len <= rsp_data.cfg_length.uw_len;
            cfg_q.payload_len <= rsp_data.cfg_length.payload_len;
            cfg_q.pilot_len <= rsp_data.cfg_length.pilot_len;
            cfg_q.pilot_spacing <= rsp_data.cfg_length.pilot_spacing;
            cfg_q.pilot_after_last <= rsp_data.cfg_length.pilot_after_last;
          end
          5'h04: begin
            cfg_q.search_thr <= rsp_data.cfg_threshold.search_thr;
            cfg_q.check_thr  <= rsp_data.cfg_threshold.check_thr;
            cfg_q.pilot_thr  <= rsp_data.cfg_threshold.pilot_thr;
            cfg_q.max_miss   <= rsp_data.cfg_threshold.max_miss;
            cfg_q.est_shift  <= rsp_data.cfg_threshold.est_shift;
            cfg_q.llr_frac   <= rsp_data.cfg_threshold.llr_frac;
            cfg_q.lock_snr   <= rsp_data.cfg_threshold.lock_snr;
          end
          5'h05: begin
            cfg_q.step <= rsp_data.cfg_stamp.step;
            cfg_q.ts_offset <= rsp_data.cfg_stamp.ts_offset;
          end
          default: begin
          end
        endcase
      end
    end
  end

  // job start actions
  assign job_lost_q = job_q.ctx_lost || own_cfg_dbe_q || own_state_dbe_q;
  assign job_close_q = job_q.job.flags.close;
  assign sync_force_init = head_q == HEAD_CLOSE && (job_q.fresh || job_lost_q);
  assign sync_force_search = head_q == HEAD_CLOSE && (job_close_q || job_q.job.flags.disc);
  assign hist_zero = sync_force_init;
  assign count_clear = head_q == HEAD_CLOSE && job_q.job.flags.disc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_suppress_q <= 1'b0;
    end else if (head_q == HEAD_CLOSE) begin
      job_suppress_q <= job_lost_q;
    end
  end

  // carrier lock of the job, from its own SNR
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_acquire_q <= 1'b0;
    end else if (head_q == HEAD_SCALE && !tail_run_q && scale_ready_q) begin
      job_acquire_q <= $signed(snr_value) < $signed(cfg_q.lock_snr);
    end
  end

  // record holding and output entries
  nzc_frame_record u_record (
      .clk               (clk),
      .rst_n             (rst_n),
      .close_step        (head_q == HEAD_CLOSE),
      .job_close_q       (job_close_q),
      .job_fresh         (job_q.fresh),
      .job_lost_q        (job_lost_q),
      .job_disc          (job_q.job.flags.disc),
      .job_timing_lock   (job_q.timing_lock),
      .job_modulation    (job_q.modulation),
      .job_carrier       (job_q.job.carrier),
      .job_seq           (job_q.job.seq),
      .job_flag_bits     (job_flag_bits),
      .own_state_dbe_q   (own_state_dbe_q),
      .bits_per_symbol   (bits_per_symbol),
      .sync_state        (sync_state),
      .sync_seg          (sync_seg),
      .sync_pay          (sync_pay),
      .sync_force_init   (sync_force_init),
      .step_valid        (corr_valid_s7),
      .step_last         (corr_valid_s7 && align_last_q[6]),
      .tail_free         (tail_run_q && tail_count_q >= TAIL_CAPTURE),
      .sync_pos          (sync_pos),
      .cfg_uw_len        (cfg_q.uw_len),
      .ev_eq             (align_evt_q[6].eq),
      .ev_eq_mid         (align_evt_q[6].eq_mid),
      .ev_drop           (align_evt_q[6].drop),
      .ev_drop_mid       (align_evt_q[6].drop_mid),
      .ev_acq            (align_evt_q[6].acq),
      .ev_slip           (align_evt_q[6].slip),
      .step_release      (step_release),
      .step_slip         (step_slip),
      .step_unchecked    (step_unchecked),
      .step_open         (step_open),
      .step_open_flywheel(step_open_flywheel),
      .step_open_slip    (step_open_slip),
      .rot_sat           (rot_sat),
      .stamp_valid       (stamp_valid),
      .stamp_value       (stamp_value),
      .rsp_fire          (rsp_fire),
      .rsp_word          (rsp_word),
      .rsp_rdata         (ctx_frame_rsp.rdata),
      .rsp_dbe           (ctx_frame_rsp.dbe),
      .llr_valid         (llr_valid),
      .llr_entry         (llr_entry),
      .llr_next          (llr_next),
      .scale_ready_q     (scale_ready_q),
      .job_end_pending_q (job_end_pending_q),
      .snr_value         (snr_value),
      .noise_var_value   (noise_var_value),
      .rq_push           (rq_push),
      .rq_valid_q        (rq_valid_q),
      .next_seq_q        (next_seq_q),
      .rec_flags_q       (rec_flags_q),
      .rec_ts_q          (rec_ts_q),
      .cl_word_ts        (cl_word_ts),
      .cl_word_info      (cl_word_info),
      .prev_timing_lock_q(prev_timing_lock_q),
      .job_end_fire      (job_end_fire),
      .frame_dma_valid   (frame_dma_valid),
      .frame_dma_out     (frame_dma_out)
  );

  // estimators
  always_comb begin
    a_diff = $signed({2'b0, sum_a_q}) - $signed({10'd0, a_est_q});
    p_diff = $signed({2'b0, sum_p_q}) - $signed({2'd0, p_est_q});
    a_next = 24'($signed({10'd0, a_est_q}) + (a_diff >>> est_shift_q));
    p_next = 32'($signed({2'd0, p_est_q}) + (p_diff >>> est_shift_q));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_est_q <= '0;
      p_est_q <= '0;
      est_valid_q <= 1'b0;
      sum_a_q <= '0;
      sum_p_q <= '0;
    end else begin
      if (rsp_fire && rsp_word == 5'h14) begin
        a_est_q <= ctx_frame_rsp.dbe ? '0 : rsp_data.state_estimate.a_est;
        p_est_q <= ctx_frame_rsp.dbe ? '0 : rsp_data.state_estimate.p_est;
        est_valid_q <= ctx_frame_rsp.dbe ? 1'b0 : rsp_data.state_estimate.est_valid;
      end else if (head_q == HEAD_CLOSE && sync_force_init) begin
        a_est_q <= '0;
        p_est_q <= '0;
        est_valid_q <= 1'b0;
      end else if (tail_run_q && tail_count_q == TAIL_ESTIMATE && !job_close_q && !job_suppress_q) begin
        if (!est_valid_q) begin
          a_est_q <= sum_a_q[23:0];
          p_est_q <= sum_p_q;
          est_valid_q <= 1'b1;
        end else begin
          a_est_q <= a_next;
          p_est_q <= p_next;
        end
      end
      if (head_q == HEAD_CLOSE) begin
        sum_a_q <= '0;
        sum_p_q <= '0;
      end else begin
        if (radial_valid) begin
          sum_a_q <= sum_a_q + 32'(radial_value);
        end
        if (power_valid) begin
          sum_p_q <= sum_p_q + 32'(power_value);
        end
      end
    end
  end

  // job tail: estimator update, JOB_END, capture
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_run_q <= 1'b0;
      tail_count_q <= '0;
      captured_q <= 1'b0;
      job_end_pending_q <= 1'b0;
      job_end_sent_q <= 1'b0;
    end else begin
      if (align_last_q[0] || (head_q == HEAD_CLOSE && job_close_q)) begin
        tail_run_q <= 1'b1;
        tail_count_q <= job_close_q ? TAIL_CAPTURE : '0;
        job_end_sent_q <= 1'b0;
        captured_q <= 1'b0;
      end else begin
        if (tail_run_q && tail_count_q != TAIL_JOB_END) begin
          tail_count_q <= tail_count_q + 1'b1;
        end
        if (capture_fire) begin
          captured_q <= 1'b1;
        end
        if (tail_run_q && (job_end_sent_q || job_end_fire) && (captured_q || capture_fire)) begin
          tail_run_q <= 1'b0;
        end
      end
      if (tail_run_q && tail_count_q == TAIL_JOB_END && !job_end_sent_q && !job_end_pending_q) begin
        job_end_pending_q <= 1'b1;
      end else if (job_end_fire) begin
        job_end_pending_q <= 1'b0;
        job_end_sent_q <= 1'b1;
      end
    end
  end

  // one save register: a capture waits for the previous job's write-back
  assign capture_wait = tail_run_q && tail_count_q >= TAIL_CAPTURE && !captured_q;
  assign capture_fire = capture_wait && !save_pending_q;

  // settings used after the next job's configuration has landed, kept per job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_lock_q <= 1'b0;
      est_shift_q  <= '0;
      lock_snr_q   <= '0;
    end else begin
      // taken at the earliest capture cycle, because a close job's capture can follow its JOB_END
      if (tail_run_q && tail_count_q == TAIL_CAPTURE) begin
        frame_lock_q <= sync_state[1];
      end
      if (head_q == HEAD_CLOSE) begin
        est_shift_q <= cfg_q.est_shift;
        lock_snr_q  <= cfg_q.lock_snr;
      end
    end
  end

  // status with the JOB_END
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_q <= '0;
    end else if (head_q == HEAD_CLOSE) begin
      evt_q <= '0;
      evt_q.ctx_error <= job_lost_q;
      evt_q.los <= job_q.job.flags.los;
      evt_q.timing_unlock <= !job_q.timing_lock && prev_timing_lock_q && !job_q.fresh
          && !own_state_dbe_q;
      evt_q.frame_loss <= (job_lost_q || job_q.job.flags.disc) && sync_state != 2'd0
          && !own_state_dbe_q;
    end else begin
      if (step_slip || (corr_valid_s7 && align_evt_q[6].slip)) begin
        evt_q.slip <= 1'b1;
      end
      if (step_frame_loss) begin
        evt_q.frame_loss <= 1'b1;
      end
      if (in_sample && !job_suppress_q && (carrier_frame_sample.evt.eq_div
          || carrier_frame_sample.evt.eq_acq)) begin
        evt_q.eq_reset <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_regs_status_valid <= 1'b0;
      frame_regs_status <= '0;
    end else begin
      frame_regs_status_valid <= job_end_fire;
      if (job_end_fire) begin
        frame_regs_status.carrier <= job_q.job.carrier;
        frame_regs_status.lock.timing_lock <= job_q.timing_lock;
        frame_regs_status.lock.carrier_lock <= $signed(snr_value) >= $signed(lock_snr_q);
        frame_regs_status.lock.frame_lock <= frame_lock_q;
        frame_regs_status.evt <= evt_q;
        frame_regs_status.snr <= snr_value;
      end
    end
  end

  // capture and write-back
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

  // context loads and write-back
  assign save_hold = head_q == HEAD_WAIT || head_q == HEAD_LOAD || head_q == HEAD_SCALE;

  nzc_frame_ctx #(
      .SAVE_WORDS(SAVE_WORDS)
  ) u_ctx (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .load_start                (load_start),
      .load_carrier              (pend_q.job.carrier),
      .save_hold                 (save_hold),
      .tail_run_q                (tail_run_q),
      .captured_q                (captured_q),
      .capture_fire              (capture_fire),
      .capture_wait              (capture_wait),
      .capture_carrier           (job_q.job.carrier),
      .state_word                (state_word),
      .load_done                 (load_done),
      .rsp_fire                  (rsp_fire),
      .rsp_word                  (rsp_word),
      .save_pending_q            (save_pending_q),
      .frame_ctx_req_valid       (frame_ctx_req_valid),
      .frame_ctx_req             (frame_ctx_req),
      .ctx_frame_req_ready       (ctx_frame_req_ready),
      .ctx_frame_rsp_valid       (ctx_frame_rsp_valid),
      .frame_engine_saved_valid  (frame_engine_saved_valid),
      .frame_engine_saved_carrier(frame_engine_saved_carrier)
  );

  // saturation count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_regs_sat <= '0;
    end else begin
      frame_regs_sat <= NZC_SAT_W'(rot_sat[0]) + NZC_SAT_W'(rot_sat[1]) + NZC_SAT_W'(llr_sat)
          + NZC_SAT_W'(scale_done && noise_var_sat);
    end
  end

endmodule

package nzc_ctx_word_pkg;

  import nzc_pkg::*;

  localparam int unsigned NZC_CTX_COEF_W = 16;
  localparam int unsigned NZC_CTX_WORD_COEFS = 4;
  localparam int unsigned NZC_CTX_RAIL_W = 21;
  localparam int unsigned NZC_CTX_WORD_RAILS = 3;
  localparam int unsigned NZC_CTX_WORD_SAMPLES = 2;

  // mf bank
  typedef struct packed {
    logic [60:0] reserved0;
    nzc_mod_e    modulation;
  } nzc_mf_cfg_job_t;

  typedef struct packed {
    logic [6:0]  reserved0;
    logic        agc_enable;
    logic [3:0]  agc_tol_shift;
    logic [3:0]  agc_step_shift;
    logic [15:0] agc_init_gain;
    logic [31:0] agc_target;
  } nzc_mf_cfg_agc_t;

  typedef struct packed {
    logic [NZC_CTX_WORD_COEFS-1:0][NZC_CTX_COEF_W-1:0] coef;
  } nzc_mf_cfg_coef_t;

  typedef struct packed {
    logic [47:0]               reserved0;
    logic [NZC_CTX_COEF_W-1:0] coef;
  } nzc_mf_cfg_centre_t;

  typedef struct packed {
    logic [47:0] reserved0;
    logic [15:0] gain;
  } nzc_mf_state_gain_t;

  typedef union packed {
    nzc_mf_cfg_job_t    cfg_job;
    nzc_mf_cfg_agc_t    cfg_agc;
    nzc_mf_cfg_coef_t   cfg_coef;
    nzc_mf_cfg_centre_t cfg_centre;
    nzc_mf_state_gain_t state_gain;
  } nzc_mf_ctx_word_t;

  // timing bank
  typedef struct packed {
    logic [15:0] ki;
    logic [15:0] kp;
    logic [31:0] step;
  } nzc_timing_cfg_loop_t;

  typedef struct packed {
    logic [32:0] reserved2;
    logic [2:0]  ki_track;
    logic [2:0]  kp_track;
    logic        loop_enable;
    logic [3:0]  unlock_shift;
    logic [3:0]  lock_shift;
    logic [2:0]  reserved1;
    logic [4:0]  ki_shift;
    logic [2:0]  reserved0;
    logic [4:0]  kp_shift;
  } nzc_timing_cfg_shift_t;

  typedef struct packed {
    logic [30:0] reserved1;
    logic        lock;
    logic [1:0]  reserved0;
    logic [29:0] mu;
  } nzc_timing_state_phase_t;

  typedef struct packed {
    logic signed [31:0] v;
    logic signed [31:0] integral;
  } nzc_timing_state_filter_t;

  typedef struct packed {
    logic [31:0] reserved0;
    nzc_cplx_t   centre;
  } nzc_timing_state_centre_t;

  typedef union packed {
    nzc_timing_cfg_loop_t     cfg_loop;
    nzc_timing_cfg_shift_t    cfg_shift;
    nzc_timing_state_phase_t  state_phase;
    nzc_timing_state_filter_t state_filter;
    nzc_timing_state_centre_t state_centre;
  } nzc_timing_ctx_word_t;

  // eq bank
  typedef struct packed {
    logic [7:0]  dd_off;
    logic [7:0]  dd_on;
    logic        reserved1;
    logic        div_en;
    logic        dd_en;
    logic [4:0]  mu_dd;
    logic [1:0]  dd_gate;
    logic        cma_en;
    logic [4:0]  mu_cma;
    logic [31:0] cma_r2;
  } nzc_eq_cfg_cma_t;

  typedef struct packed {
    logic [31:0] err_limit;
    logic [31:0] tap_limit;
  } nzc_eq_cfg_limit_t;

  typedef struct packed {
    logic [59:0] reserved0;
    logic [3:0]  leak;
  } nzc_eq_cfg_leak_t;

  // rail 3w + k of tap word w, even rails real and odd rails imaginary
  typedef struct packed {
    logic reserved0;
    logic [NZC_CTX_WORD_RAILS-1:0][NZC_CTX_RAIL_W-1:0] rail;
  } nzc_eq_state_taps_t;

  typedef struct packed {
    logic [7:0]                reserved0;
    logic                      level;
    logic [15:0]               div_count;
    logic [7:0]                run_nd;
    logic [7:0]                run_dd;
    logic                      acq;
    logic                      mode;
    logic [NZC_CTX_RAIL_W-1:0] rail;
  } nzc_eq_state_mode_t;

  // sample 0 of line word i is x[-(2i+1)], sample 1 is x[-(2i+2)]
  typedef struct packed {nzc_cplx_t [NZC_CTX_WORD_SAMPLES-1:0] sample;} nzc_eq_state_line_t;

  typedef union packed {
    nzc_eq_cfg_cma_t    cfg_cma;
    nzc_eq_cfg_limit_t  cfg_limit;
    nzc_eq_cfg_leak_t   cfg_leak;
    nzc_eq_state_taps_t state_taps;
    nzc_eq_state_mode_t state_mode;
    nzc_eq_state_line_t state_line;
  } nzc_eq_ctx_word_t;

  // carrier bank
  typedef struct packed {
    logic [2:0] reserved5;
    logic [4:0] kpil;
    logic [2:0] reserved4;
    logic [4:0] kb;
    logic [7:0] lock_off;
    logic [7:0] lock_on;
    logic [3:0] reserved3;
    logic       pilot_en;
    logic       blk_en;
    logic       fll_en;
    logic       pll_en;
    logic [2:0] reserved2;
    logic [4:0] kf;
    logic [2:0] reserved1;
    logic [4:0] ki;
    logic [2:0] reserved0;
    logic [4:0] kp;
  } nzc_carrier_cfg_loop_t;

  typedef struct packed {
    logic        reserved1;
    logic [7:0]  blk_min;
    logic [6:0]  drop_thr;
    logic        reserved0;
    logic [14:0] ref_radius;
    logic [31:0] nu_init;
  } nzc_carrier_cfg_init_t;

  typedef struct packed {
    logic [31:0] nu;
    logic [31:0] theta;
  } nzc_carrier_state_phase_t;

  typedef struct packed {
    logic [7:0]  known_span;
    logic [16:0] known_gap;
    logic        detect;
    logic        timing;
    logic        low;
    logic [2:0]  gear;
    logic        lock;
    logic [7:0]  score;
    logic        held;
    logic        framed;
    logic        recover;
    logic [3:0]  drop_count;
    logic        prev_valid;
    logic [15:0] phi_prev;
  } nzc_carrier_state_lock_t;

  typedef struct packed {
    logic        reserved0;
    logic        turn_back;
    logic        turn;
    logic [1:0]  hold_count;
    logic        slip_pending;
    logic        slip_locked;
    logic [7:0]  slip_carry;
    logic        swap;
    logic [15:0] d511_im;
    logic [15:0] d511_re;
    logic [15:0] d510_re;
  } nzc_carrier_state_history_t;

  typedef union packed {
    nzc_carrier_cfg_loop_t      cfg_loop;
    nzc_carrier_cfg_init_t      cfg_init;
    nzc_carrier_state_phase_t   state_phase;
    nzc_carrier_state_lock_t    state_lock;
    nzc_carrier_state_history_t state_history;
  } nzc_carrier_ctx_word_t;

  // frame bank
  // load index of a frame word, the state region bit above the word number
  localparam int unsigned NZC_FRAME_WORD_W = 5;
  localparam logic [NZC_FRAME_WORD_W-1:0] NZC_FRAME_CFG_UW_LOW = 5'h00;
  localparam logic [NZC_FRAME_WORD_W-1:0] NZC_FRAME_CFG_UW_HIGH = 5'h01;
  localparam logic [NZC_FRAME_WORD_W-1:0] NZC_FRAME_CFG_PILOT = 5'h02;
  localparam logic [NZC_FRAME_WORD_W-1:0] NZC_FRAME_CFG_LENGTH = 5'h03;
  localparam logic [NZC_FRAME_WORD_W-1:0] NZC_FRAME_CFG_THRESHOLD = 5'h04;
  localparam logic [NZC_FRAME_WORD_W-1:0] NZC_FRAME_CFG_STAMP = 5'h05;
  localparam logic [NZC_FRAME_WORD_W-1:0] NZC_FRAME_STATE_HISTORY_I_LOW = 5'h10;
  localparam logic [NZC_FRAME_WORD_W-1:0] NZC_FRAME_STATE_HISTORY_I_HIGH = 5'h11;
  localparam logic [NZC_FRAME_WORD_W-1:0] NZC_FRAME_STATE_HISTORY_Q_LOW = 5'h12;
  localparam logic [NZC_FRAME_WORD_W-1:0] NZC_FRAME_STATE_HISTORY_Q_HIGH = 5'h13;
  localparam logic [NZC_FRAME_WORD_W-1:0] NZC_FRAME_STATE_ESTIMATE = 5'h14;
  localparam logic [NZC_FRAME_WORD_W-1:0] NZC_FRAME_STATE_SYNC = 5'h15;
  localparam logic [NZC_FRAME_WORD_W-1:0] NZC_FRAME_STATE_RECORD = 5'h16;
  localparam logic [NZC_FRAME_WORD_W-1:0] NZC_FRAME_STATE_STAMP = 5'h17;
  localparam logic [NZC_FRAME_WORD_W-1:0] NZC_FRAME_STATE_CLOSING_STAMP = 5'h18;
  localparam logic [NZC_FRAME_WORD_W-1:0] NZC_FRAME_STATE_CLOSING = 5'h19;

  typedef struct packed {logic [63:0] pattern;} nzc_frame_cfg_pattern_t;

  typedef struct packed {
    logic [17:0] reserved0;
    logic        pilot_after_last;
    logic [12:0] pilot_spacing;
    logic [6:0]  pilot_len;
    logic [16:0] payload_len;
    logic [7:0]  uw_len;
  } nzc_frame_cfg_length_t;

  typedef struct packed {
    logic [15:0] lock_snr;
    logic [11:0] reserved1;
    logic [3:0]  llr_frac;
    logic        reserved0;
    logic [2:0]  est_shift;
    logic [3:0]  max_miss;
    logic [7:0]  pilot_thr;
    logic [7:0]  check_thr;
    logic [7:0]  search_thr;
  } nzc_frame_cfg_threshold_t;

  typedef struct packed {
    logic [15:0] reserved0;
    logic [15:0] ts_offset;
    logic [31:0] step;
  } nzc_frame_cfg_stamp_t;

  typedef struct packed {logic [63:0] signs;} nzc_frame_state_history_t;

  typedef struct packed {
    logic [6:0]  block_im_high;
    logic        est_valid;
    logic [31:0] p_est;
    logic [23:0] a_est;
  } nzc_frame_state_estimate_t;

  typedef struct packed {
    logic [1:0]  reserved0;
    logic [2:0]  block_re_high;
    logic        late;
    logic [2:0]  early_rot;
    logic        early;
    logic        prev_timing_lock;
    logic [7:0]  hist_count;
    logic [3:0]  miss;
    logic [16:0] pay;
    logic [12:0] ch;
    logic [6:0]  pos;
    logic [1:0]  seg;
    logic [1:0]  state;
  } nzc_frame_state_sync_t;

  typedef struct packed {
    logic [15:0] block_im_low;
    logic [15:0] flags;
    logic [31:0] next_seq;
  } nzc_frame_state_record_t;

  typedef struct packed {logic [NZC_TS_W-1:0] ts;} nzc_frame_state_stamp_t;

  typedef struct packed {
    logic [19:0] block_re_low;
    logic        newer;
    logic        valid;
    logic [7:0]  since;
    logic [17:0] count;
    logic [15:0] flags;
  } nzc_frame_state_closing_t;

  typedef union packed {
    nzc_frame_cfg_pattern_t    cfg_pattern;
    nzc_frame_cfg_length_t     cfg_length;
    nzc_frame_cfg_threshold_t  cfg_threshold;
    nzc_frame_cfg_stamp_t      cfg_stamp;
    nzc_frame_state_history_t  state_history;
    nzc_frame_state_estimate_t state_estimate;
    nzc_frame_state_sync_t     state_sync;
    nzc_frame_state_record_t   state_record;
    nzc_frame_state_stamp_t    state_stamp;
    nzc_frame_state_closing_t  state_closing;
  } nzc_frame_ctx_word_t;

endpackage

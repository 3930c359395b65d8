package nzc_frame_pkg;

  localparam int unsigned NZC_FRAME_TAIL_W = 5;
  localparam logic [NZC_FRAME_TAIL_W-1:0] NZC_FRAME_TAIL_LOAD = 5'd3;
  localparam logic [NZC_FRAME_TAIL_W-1:0] NZC_FRAME_TAIL_ESTIMATE = 5'd18;
  localparam logic [NZC_FRAME_TAIL_W-1:0] NZC_FRAME_TAIL_CAPTURE = 5'd19;
  localparam logic [NZC_FRAME_TAIL_W-1:0] NZC_FRAME_TAIL_JOB_END = 5'd20;

  typedef enum logic [2:0] {
    NZC_FRAME_HEAD_IDLE,
    NZC_FRAME_HEAD_WAIT,
    NZC_FRAME_HEAD_LOAD,
    NZC_FRAME_HEAD_SCALE,
    NZC_FRAME_HEAD_CLOSE,
    NZC_FRAME_HEAD_RUN
  } nzc_frame_head_e;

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
  } nzc_frame_cfg_t;

  // stage events, each taken at the symbol at or after its sample
  typedef struct packed {
    logic eq;
    logic eq_mid;
    logic drop;
    logic drop_mid;
    logic acq;
    logic slip;
  } nzc_frame_sym_evt_t;

endpackage

package nzc_pkg;

  // build
  localparam int unsigned NZC_NUM_ENGINES = 2;
  localparam int unsigned NZC_ENGINE_W = 1;
  localparam int unsigned NZC_MAX_CARRIERS = 16;
  localparam int unsigned NZC_CARRIER_W = 4;
  localparam logic [31:0] NZC_ID = 32'h4e5a_4344;
  localparam logic [31:0] NZC_VERSION = 32'h0001_0000;

  // samples and time
  localparam int unsigned NZC_SAMPLE_W = 16;
  localparam int unsigned NZC_TS_W = 64;
  localparam int unsigned NZC_AGE_W = 32;
  localparam int unsigned NZC_SAT_W = 4;
  localparam int unsigned NZC_COUNT_W = 32;

  typedef logic signed [NZC_SAMPLE_W-1:0] nzc_sample_t;

  typedef struct packed {
    nzc_sample_t re;
    nzc_sample_t im;
  } nzc_cplx_t;

  // ingest
  localparam int unsigned NZC_BEAT_SAMPLES = 2;
  localparam int unsigned NZC_AXIS_DATA_W = 64;

  typedef struct packed {
    logic gap;
    logic [NZC_BEAT_SAMPLES-1:0] ovr;
    nzc_cplx_t [NZC_BEAT_SAMPLES-1:0] smp;
  } nzc_beat_t;

  typedef struct packed {
    logic dc_enable;
    logic [3:0] dc_shift;
    logic [4:0] power_window_log2;
    logic [15:0] ovr_level;
  } nzc_ingest_cfg_t;

  typedef struct packed {
    nzc_cplx_t dc;
    logic [NZC_COUNT_W-1:0] power;
    logic [NZC_COUNT_W-1:0] ovr_count;
    logic [NZC_COUNT_W-1:0] gap_count;
  } nzc_ingest_stat_t;

  // tuner
  localparam int unsigned NZC_NCO_W = 32;
  localparam int unsigned NZC_HB_MAX = 8;
  localparam int unsigned NZC_HB_W = 4;
  localparam int unsigned NZC_LOS_LEVEL_W = 16;
  localparam int unsigned NZC_LOS_COEFS = 12;
  localparam int unsigned NZC_LOS_COEF_W = 16;

  typedef struct packed {
    logic enable;
    logic [NZC_NCO_W-1:0] freq;
    logic [NZC_HB_W-1:0] hb_count;
    logic [3:0] gain_shift;
    logic [3:0] los_window_log2;
    logic [NZC_LOS_LEVEL_W-1:0] los_assert;
    logic [NZC_LOS_LEVEL_W-1:0] los_release;
    logic [NZC_LOS_COEFS-1:0][NZC_LOS_COEF_W-1:0] los_coef;
  } nzc_tuner_cfg_t;

  typedef struct packed {
    logic epoch;
    logic gap;
    logic ovr;
    nzc_cplx_t smp;
  } nzc_tsmp_t;

  typedef struct packed {
    logic los;
    logic [NZC_LOS_LEVEL_W-1:0] power;
  } nzc_tuner_stat_t;

  // sample buffer and jobs
  localparam int unsigned NZC_BUF_SAMPLES = 4096;
  localparam int unsigned NZC_BUF_IDX_W = 12;
  localparam int unsigned NZC_BUF_WORD_SAMPLES = 8;
  localparam int unsigned NZC_BUF_WORDS = 512;
  localparam int unsigned NZC_BUF_ADDR_W = 9;
  localparam int unsigned NZC_BUF_DATA_W = NZC_BUF_WORD_SAMPLES * 2 * NZC_SAMPLE_W;
  localparam int unsigned NZC_BUF_RD_LATENCY = 3;
  localparam int unsigned NZC_HISTORY = 48;
  localparam int unsigned NZC_LOOKAHEAD = 3;
  localparam int unsigned NZC_STEP_W = 32;
  localparam int unsigned NZC_STEP_FRAC = 30;
  localparam int unsigned NZC_SAMPLE_NUMBER_W = 32;
  localparam int unsigned NZC_JOB_SEQ_W = 8;

  localparam int unsigned NZC_JOB_SYMBOLS = 256;
  localparam int unsigned NZC_JOB_OUTPUTS = 512;
  localparam int unsigned NZC_JOB_SWAP = 64;
  localparam int unsigned NZC_JOB_CYCLES = NZC_JOB_SWAP + NZC_JOB_OUTPUTS;

  typedef struct packed {
    logic enable;
    logic [NZC_HB_W-1:0] hb_count;
    logic [NZC_STEP_W-1:0] step;
  } nzc_buf_cfg_t;

  typedef struct packed {
    logic close;
    logic disc;
    logic epoch;
    logic ctx_reset;
    logic overflow;
    logic ovr;
    logic los;
  } nzc_job_flags_t;

  typedef struct packed {
    logic [NZC_CARRIER_W-1:0] carrier;
    logic [NZC_JOB_SEQ_W-1:0] seq;
    nzc_job_flags_t flags;
    logic [NZC_BUF_IDX_W-1:0] resume;
    logic [NZC_SAMPLE_NUMBER_W-1:0] sample_number;
    logic [NZC_TS_W-1:0] base_ts;
    logic [NZC_HB_W-1:0] hb_count;
  } nzc_job_t;

  typedef struct packed {
    logic [NZC_CARRIER_W-1:0]  carrier;
    logic [NZC_BUF_ADDR_W-1:0] addr;
  } nzc_buf_rd_t;

  typedef struct packed {
    logic [NZC_CARRIER_W-1:0] carrier;
    logic [NZC_BUF_IDX_W-1:0] resume;
  } nzc_buf_done_t;

  typedef struct packed {
    logic [NZC_COUNT_W-1:0] dropped_jobs;
    logic [NZC_BUF_IDX_W:0] high_water;
  } nzc_buf_stat_t;

  // scheduler
  typedef struct packed {
    logic [NZC_ENGINE_W-1:0]  engine;
    logic [NZC_CARRIER_W-1:0] carrier;
  } nzc_grant_t;

  typedef struct packed {
    logic [3:0] window_log2;
    logic [NZC_AGE_W-1:0] wait_bound;
  } nzc_sched_cfg_t;

  typedef struct packed {
    logic [NZC_NUM_ENGINES-1:0][NZC_COUNT_W-1:0] busy;
    logic [NZC_COUNT_W-1:0] window_count;
    logic [NZC_COUNT_W-1:0] longest_wait;
    logic [NZC_COUNT_W-1:0] late_grants;
    logic [NZC_COUNT_W-1:0] long_jobs;
  } nzc_sched_stat_t;

  // context store
  typedef enum logic [2:0] {
    NZC_BANK_MF = 3'd0,
    NZC_BANK_TIMING = 3'd1,
    NZC_BANK_EQ = 3'd2,
    NZC_BANK_CARRIER = 3'd3,
    NZC_BANK_FRAME = 3'd4
  } nzc_bank_e;

  localparam int unsigned NZC_CTX_BANKS = 5;
  localparam int unsigned NZC_CTX_BANK_W = 3;
  localparam int unsigned NZC_CTX_WORD_W = 64;
  localparam int unsigned NZC_CTX_CODE_W = 72;
  localparam int unsigned NZC_CTX_CFG_WORDS = 16;
  localparam int unsigned NZC_CTX_STATE_WORDS = 32;
  localparam int unsigned NZC_CTX_WORD_IDX_W = 5;
  localparam int unsigned NZC_CTX_RD_LATENCY = 3;

  typedef enum logic {
    NZC_CTX_CFG   = 1'b0,
    NZC_CTX_STATE = 1'b1
  } nzc_ctx_region_e;

  typedef struct packed {
    logic write;
    logic [NZC_CARRIER_W-1:0] carrier;
    nzc_ctx_region_e region;
    logic [NZC_CTX_WORD_IDX_W-1:0] word;
    logic [NZC_CTX_WORD_W-1:0] wdata;
  } nzc_ctx_req_t;

  typedef struct packed {
    logic [NZC_CTX_WORD_W-1:0] rdata;
    logic sbe;
    logic dbe;
  } nzc_ctx_rsp_t;

  typedef struct packed {
    logic write;
    logic [NZC_CARRIER_W-1:0] carrier;
    nzc_bank_e bank;
    logic [NZC_CTX_WORD_IDX_W-1:0] word;
    logic half;
    logic [31:0] wdata;
    logic [3:0] strb;
  } nzc_ctx_reg_req_t;

  typedef struct packed {
    logic [31:0] rdata;
    logic err;
  } nzc_ctx_reg_rsp_t;

  typedef struct packed {
    logic [NZC_COUNT_W-1:0] sbe_count;
    logic [NZC_COUNT_W-1:0] dbe_count;
    logic cfg_error;
  } nzc_ctx_stat_t;

  // engine status
  typedef enum logic [2:0] {
    NZC_MOD_BPSK  = 3'd0,
    NZC_MOD_QPSK  = 3'd1,
    NZC_MOD_OQPSK = 3'd2,
    NZC_MOD_8PSK  = 3'd3
  } nzc_mod_e;

  typedef struct packed {
    logic timing_lock;
    logic carrier_lock;
    logic frame_lock;
  } nzc_lock_t;

  typedef struct packed {
    logic slip;
    logic timing_unlock;
    logic frame_loss;
    logic eq_reset;
    logic ctx_error;
    logic los;
  } nzc_evt_t;

  typedef struct packed {
    logic [NZC_CARRIER_W-1:0] carrier;
    nzc_lock_t lock;
    nzc_evt_t evt;
    logic [15:0] snr;
  } nzc_eng_status_t;

  // engine stage stream
  typedef struct packed {
    logic carrier_slip;
    logic eq_div;
    logic eq_acq;
    logic carrier_drop;
  } nzc_stage_evt_t;

  typedef struct packed {
    logic tok;
    logic last;
    logic sym;
    nzc_stage_evt_t evt;
    nzc_cplx_t data;
  } nzc_stage_t;

  // offset-qpsk timing error and lock metric, nzc_carrier to nzc_timing
  localparam int unsigned NZC_TIMING_METRIC_W = 18;

  typedef struct packed {
    logic [NZC_CARRIER_W-1:0] carrier;
    logic signed [NZC_SAMPLE_W-1:0] err;
    logic signed [NZC_TIMING_METRIC_W-1:0] metric;
  } nzc_timing_fb_t;

  typedef struct packed {
    nzc_job_t job;
    nzc_mod_e modulation;
    logic fresh;
    logic ctx_lost;
    logic timing_lock;
  } nzc_token_t;

  localparam int unsigned NZC_KNOWN_GAP_W = 17;
  localparam int unsigned NZC_KNOWN_SPAN_W = 8;

  typedef struct packed {
    logic [NZC_CARRIER_W-1:0] carrier;
    logic rotate;
    logic [2:0] rotation;
    logic pilot;
    logic [15:0] phase;
    logic [NZC_KNOWN_GAP_W-1:0] gap;
    logic [NZC_KNOWN_SPAN_W-1:0] span;
  } nzc_frame_fb_t;

  // equalizer
  localparam int unsigned NZC_EQ_TAPS = 11;
  localparam int unsigned NZC_EQ_CENTRE = 4;
  localparam int unsigned NZC_EQ_LATENCY = 10;
  localparam int unsigned NZC_EQ_ERR_DELAY = 12;
  localparam int unsigned NZC_EVT_WINDOW = 128;

  typedef struct packed {
    logic [NZC_CARRIER_W-1:0] carrier;
    logic dd;
    logic known;
    nzc_cplx_t err;
  } nzc_eq_err_t;

  // engine output to the DMA
  localparam int unsigned NZC_LLR_W = 6;
  localparam int unsigned NZC_LLR_MAX = 3;
  localparam int unsigned NZC_OUT_DATA_W = 112;
  localparam int unsigned NZC_JOB_OUT_MAX = NZC_JOB_SYMBOLS + 8;
  localparam int unsigned NZC_OUT_ROOM_JOBS = 3;

  typedef enum logic [1:0] {
    NZC_OUT_LLR = 2'd0,
    NZC_OUT_REC_LO = 2'd1,
    NZC_OUT_REC_HI = 2'd2,
    NZC_OUT_JOB_END = 2'd3
  } nzc_out_kind_e;

  typedef struct packed {
    nzc_out_kind_e kind;
    logic [NZC_CARRIER_W-1:0] carrier;
    logic [NZC_JOB_SEQ_W-1:0] seq;
    logic [NZC_OUT_DATA_W-1:0] data;
  } nzc_eng_out_t;

  typedef struct packed {
    logic [NZC_OUT_DATA_W-NZC_LLR_MAX*NZC_LLR_W-4:0] pad;
    logic frame_start;
    logic [1:0] count;
    logic [NZC_LLR_MAX-1:0][NZC_LLR_W-1:0] llr;
  } nzc_out_llr_t;

  typedef struct packed {
    logic [NZC_TS_W-1:0] timestamp;
    logic [31:0] frame_seq;
    logic [15:0] flags;
  } nzc_out_rec_lo_t;

  typedef struct packed {
    logic [39:0] pad;
    logic [31:0] llr_count;
    logic [15:0] snr;
    logic [15:0] noise_var;
    logic [7:0]  modulation;
  } nzc_out_rec_hi_t;

  // frame record flags
  localparam int unsigned NZC_FLAG_DISC = 0;
  localparam int unsigned NZC_FLAG_OVR = 1;
  localparam int unsigned NZC_FLAG_SLIP = 2;
  localparam int unsigned NZC_FLAG_UNCHECKED = 3;
  localparam int unsigned NZC_FLAG_TRUNCATED = 4;
  localparam int unsigned NZC_FLAG_CTX_ERROR = 5;
  localparam int unsigned NZC_FLAG_LOS = 6;
  localparam int unsigned NZC_FLAG_TIMING_UNLOCK = 7;
  localparam int unsigned NZC_FLAG_EQ_RESET = 8;
  localparam int unsigned NZC_FLAG_FLYWHEEL = 9;
  localparam int unsigned NZC_FLAG_OVERFLOW = 10;
  localparam int unsigned NZC_FLAG_SATURATION = 11;
  localparam int unsigned NZC_FLAG_CARRIER_DROP = 12;
  localparam int unsigned NZC_FLAG_ACQUIRE = 13;

  // dma
  localparam int unsigned NZC_AXI_ADDR_W = 40;
  localparam int unsigned NZC_AXI_DATA_W = 128;
  localparam int unsigned NZC_AXI_STRB_W = NZC_AXI_DATA_W / 8;
  localparam int unsigned NZC_AXI_ID_W = 4;
  localparam int unsigned NZC_RING_IDX_W = 16;
  localparam int unsigned NZC_STRIDE_W = 12;
  localparam int unsigned NZC_RECORD_BYTES = 32;

  typedef struct packed {
    logic [NZC_AXI_ADDR_W-1:0] base;
    logic [NZC_RING_IDX_W-1:0] slots;
    logic [NZC_STRIDE_W-1:0]   stride;
  } nzc_ring_cfg_t;

  typedef struct packed {
    logic [3:0] awcache;
    logic [2:0] awprot;
  } nzc_axi_cfg_t;

  typedef struct packed {
    logic [NZC_RING_IDX_W-1:0] wr_idx;
    logic halted;
    logic [NZC_COUNT_W-1:0] dropped_frames;
  } nzc_dma_stat_t;

  // apb
  localparam int unsigned NZC_APB_ADDR_W = 16;

  // commands
  typedef enum logic [2:0] {
    NZC_CMD_NONE = 3'd0,
    NZC_CMD_START = 3'd1,
    NZC_CMD_STOP = 3'd2,
    NZC_CMD_RETUNE = 3'd3,
    NZC_CMD_UPDATE = 3'd4,
    NZC_CMD_DMA_RESTART = 3'd5
  } nzc_cmd_e;

  // saturation sources
  typedef enum logic [2:0] {
    NZC_SAT_INGEST = 3'd0,
    NZC_SAT_TUNER = 3'd1,
    NZC_SAT_MF = 3'd2,
    NZC_SAT_TIMING = 3'd3,
    NZC_SAT_EQ = 3'd4,
    NZC_SAT_CARRIER = 3'd5,
    NZC_SAT_FRAME = 3'd6
  } nzc_sat_src_e;

  localparam int unsigned NZC_SAT_SOURCES = 7;

endpackage

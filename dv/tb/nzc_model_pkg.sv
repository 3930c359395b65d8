package nzc_model_pkg;

  import "DPI-C" function string nzc_model_getenv(input string name);
  import "DPI-C" function int nzc_model_init(
    input int carriers,
    input string taps
  );

  import "DPI-C" function void nzc_model_reset();
  import "DPI-C" function void nzc_model_build(
    input int has_eq,
    input int has_oqpsk
  );

  // ingest
  import "DPI-C" function chandle nzc_model_ingest_new();
  import "DPI-C" function void nzc_model_ingest_clear(input chandle handle);
  import "DPI-C" function void nzc_model_ingest_step(
    input chandle handle,
    input int dc_enable,
    input int dc_shift,
    input int power_window_log2,
    input int ovr_level,
    input int clear,
    input int valid,
    input longint data,
    output bit [66:0] beat,
    output longint timestamp,
    output int gap_start,
    output int sat,
    output bit [127:0] stat
  );

  // tuner
  import "DPI-C" function chandle nzc_model_tuner_new();
  import "DPI-C" function void nzc_model_tuner_clear(input chandle handle);
  import "DPI-C" function int nzc_model_tuner_step(
    input chandle handle,
    input int enable,
    input int freq,
    input int hb_count,
    input int gain_shift,
    input int los_window_log2,
    input int los_assert,
    input int los_release,
    input bit [nzc_pkg::NZC_LOS_COEFS*nzc_pkg::NZC_LOS_COEF_W-1:0] los_coef,
    input int epoch,
    input bit [66:0] beat,
    output bit [34:0] sample,
    output int los,
    output int power
  );
  import "DPI-C" function longint nzc_model_tuner_saturations(input chandle handle);

  // sample buffer
  import "DPI-C" function int nzc_model_buf_cycle(
    input int carrier,
    input int enable,
    input int hb_count,
    input int step,
    input int epoch,
    input int sample_valid,
    input bit [34:0] sample,
    input int los,
    input longint timestamp
  );
  import "DPI-C" function void nzc_model_buf_ctx_pulse(
    input int carrier,
    input int seq
  );
  import "DPI-C" function int nzc_model_buf_offer(
    input  int carrier,
    output int age
  );
  import "DPI-C" function int nzc_model_buf_job(
    input int carrier,
    output bit [130:0] descriptor
  );
  import "DPI-C" function void nzc_model_buf_resume(
    input int carrier,
    input int resume
  );
  import "DPI-C" function void nzc_model_buf_clear(input int carrier);
  import "DPI-C" function int nzc_model_buf_stat(
    input  int carrier,
    output int dropped_jobs,
    output int high_water
  );

  // dma
  import "DPI-C" function void nzc_model_dma_ring(
    input int carrier,
    input longint base,
    input int slots,
    input int stride
  );
  import "DPI-C" function void nzc_model_dma_command(
    input int carrier,
    input int command
  );
  import "DPI-C" function void nzc_model_dma_event(
    input int carrier,
    input int halt,
    input int commit,
    input int rd
  );
  import "DPI-C" function int nzc_model_dma_wr(input int carrier);
  import "DPI-C" function int nzc_model_dma_push(
    input int engine,
    input int kind,
    input int carrier,
    input int seq,
    input bit [111:0] data
  );
  import "DPI-C" function int nzc_model_dma_next(
    input int carrier,
    output longint addr,
    output int beats,
    output int is_record
  );
  import "DPI-C" function void nzc_model_dma_beat(
    input int carrier,
    input int beat,
    output bit [127:0] data,
    output int strb
  );

  // engine model in the chain
  import "DPI-C" function void nzc_model_ctx_cfg(
    input int carrier,
    input int bank,
    input int word,
    input longint value
  );
  import "DPI-C" function int nzc_model_engine_entry(
    input int engine,
    input int kind,
    input int carrier,
    input int seq,
    input bit [111:0] data
  );
  import "DPI-C" function longint nzc_model_engine_mismatches();
  import "DPI-C" function string nzc_model_engine_last();
  import "DPI-C" function longint nzc_model_engine_jobs(input int carrier);
  import "DPI-C" function void nzc_model_ctx_damage(
    input int carrier,
    input int state,
    input int bank,
    input int word,
    input longint error
  );
  import "DPI-C" function void nzc_model_ctx_flip(input int carrier);
  import "DPI-C" function longint nzc_model_engine_lost_jobs(input int carrier);

  // scheduler
  import "DPI-C" function void nzc_model_sched_reset(input int carriers);
  import "DPI-C" function void nzc_model_sched_carrier(
    input int carrier,
    input int ready,
    input int age
  );
  import "DPI-C" function void nzc_model_sched_engine(
    input int engine,
    input int start,
    input int release_valid,
    input int release_carrier,
    input int room
  );
  import "DPI-C" function int nzc_model_sched_step(
    input  int timestamp,
    input  int ctx_ready,
    output int engine,
    output int carrier
  );
  import "DPI-C" function void nzc_model_sched_clear();
  import "DPI-C" function longint nzc_model_sched_jobs(input int carrier);

  // symbol-domain settings that software writes
  import "DPI-C" function void nzc_tb_cfg_build(input int has_eq);
  import "DPI-C" function int nzc_tb_cfg_load(input string path);
  import "DPI-C" function longint nzc_tb_cfg_word(
    input int carrier,
    input int bank,
    input int word
  );
  import "DPI-C" function int nzc_tb_cfg_ts_offset(input int carrier);
  import "DPI-C" function int nzc_tb_cfg_los_coef(
    input int carrier,
    input int index
  );

  // register map from the generated header
  import "DPI-C" function int nzc_tb_reg_addr(
    input string name,
    input int carrier
  );
  import "DPI-C" function int nzc_tb_reg_reset(input string name);
  import "DPI-C" function int nzc_tb_reg_count();
  import "DPI-C" function string nzc_tb_reg_name(input int row);
  import "DPI-C" function int nzc_tb_reg_row(
    input  int row,
    input  int carrier,
    output int addr,
    output int access,
    output int reset,
    output int mask
  );
  import "DPI-C" function int nzc_tb_reg_needs_eq(input int row);
  import "DPI-C" function int nzc_tb_ctx_addr(
    input int carrier,
    input int bank,
    input int word,
    input int half
  );
  import "DPI-C" function int nzc_tb_mod_addr(input int carrier);

endpackage

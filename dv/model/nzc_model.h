#ifndef NZC_MODEL_H
#define NZC_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define NZC_MAX_CARRIERS 16
#define NZC_NUM_ENGINES 2
#define NZC_BUF_SAMPLES 4096
#define NZC_BUF_WORD_SAMPLES 8
#define NZC_BUF_WORDS 512
#define NZC_HISTORY 48
#define NZC_JOB_SEQ_MOD 256
#define NZC_LLR_MAX 3
#define NZC_RECORD_BYTES 32
#define NZC_BEAT_BYTES 16

typedef struct {
    int16_t re;
    int16_t im;
} nzc_cplx_t;

/* ingest to tuner, one beat a cycle */
typedef struct {
    nzc_cplx_t smp[2];
    uint8_t ovr[2];
    uint8_t gap;
} nzc_beat_t;

/* tuner to buffer */
typedef struct {
    nzc_cplx_t smp;
    uint8_t epoch;
    uint8_t gap;
    uint8_t ovr;
} nzc_tsmp_t;

/* ingest */
typedef struct {
    int dc_enable;
    int dc_shift;
    int power_window_log2;
    uint16_t ovr_level;
} nzc_ingest_cfg_t;

#define NZC_INGEST_DELAY 7
#define NZC_INGEST_HISTORY 16

typedef struct {
    nzc_beat_t beat;
    uint64_t timestamp;
    int gap_start;
    int sat;
    int32_t dc_re;
    int32_t dc_im;
    uint32_t power;
    uint32_t ovr_count;
    uint32_t gap_count;
} nzc_ingest_out_t;

typedef struct {
    uint64_t cycle;
    nzc_ingest_cfg_t cfg[NZC_INGEST_HISTORY];
    uint8_t valid[NZC_INGEST_HISTORY];
    uint64_t data[NZC_INGEST_HISTORY];
    uint8_t previous_valid;

    /* dc loop per rail, 0 for I and 1 for Q */
    int64_t estimate[2];
    int64_t group_sum[2];
    int group_complete;
    int32_t applied[2];
    int32_t applied_history[NZC_INGEST_HISTORY][2];

    /* power and counters */
    uint64_t window_count;
    uint64_t window_sum;
    uint64_t power_sample;
    int power_waiting;
    uint32_t power;
    uint64_t power_due[NZC_INGEST_HISTORY];
    uint32_t power_value[NZC_INGEST_HISTORY];
    int power_pending;
    uint32_t ovr_count;
    uint32_t gap_count;
} nzc_ingest_t;

void nzc_model_ingest_reset(nzc_ingest_t *ingest);
void nzc_model_ingest(nzc_ingest_t *ingest, const nzc_ingest_cfg_t *cfg, int clear, int valid, uint64_t data,
                      nzc_ingest_out_t *out);

/* tuner */
typedef struct {
    int enable;
    uint32_t freq;
    int hb_count;
    int gain_shift;
    int los_window_log2;
    uint16_t los_assert;
    uint16_t los_release;
    int16_t los_coef[12];
} nzc_tuner_cfg_t;

#define NZC_TUNER_LOS_COEFS 12
#define NZC_TUNER_LOS_TAPS 23
#define NZC_TUNER_FIR_TAPS 24
#define NZC_TUNER_HB_SIDE 6
#define NZC_TUNER_HB_TAPS 23
#define NZC_TUNER_STAGES 8
#define NZC_TUNER_PENDING 64

typedef struct {
    int32_t sine[65];
    int32_t fir[NZC_TUNER_FIR_TAPS];
    int32_t hb[NZC_TUNER_HB_SIDE];
    int loaded;
} nzc_tuner_taps_t;

typedef struct {
    int64_t re[NZC_TUNER_HB_TAPS];
    int64_t im[NZC_TUNER_HB_TAPS];
    uint64_t count;
    uint8_t gap;
    uint8_t ovr;
    uint8_t pair_gap;
    uint8_t pair_ovr;
} nzc_tuner_stage_t;

typedef struct {
    nzc_tsmp_t sample;
    int64_t raw_re;
    int64_t raw_im;
    uint64_t due;
} nzc_tuner_out_t;

typedef struct {
    uint64_t due;
    uint8_t closes;
    uint16_t power;
    uint8_t level;
} nzc_tuner_los_t;

typedef struct {
    uint32_t phase;
    uint64_t beat;
    uint64_t run_cycle;
    int32_t mix_re[NZC_TUNER_FIR_TAPS];
    int32_t mix_im[NZC_TUNER_FIR_TAPS];
    uint8_t fir_gap;
    uint8_t fir_ovr;
    nzc_tuner_stage_t stage[NZC_TUNER_STAGES];
    uint64_t outputs;

    /* outputs waiting for their presentation cycle */
    nzc_tuner_out_t pending[NZC_TUNER_PENDING];
    int pending_head;
    int pending_count;
    nzc_tuner_los_t los_queue[NZC_TUNER_PENDING];
    int los_head;
    int los_count;

    /* loss of signal: filter line of presented samples, newest first, then the window */
    int32_t los_line_re[NZC_TUNER_LOS_TAPS];
    int32_t los_line_im[NZC_TUNER_LOS_TAPS];
    uint64_t los_inputs;
    uint32_t los_n;
    uint64_t los_sum;
    uint64_t los_samples;
    uint16_t power;
    uint8_t los;
    uint8_t los_pending;
    uint8_t report_los;
    uint16_t report_power;
    /* the hardware registers every input, so every result leaves one cycle later */
    int held_valid;
    nzc_tsmp_t held_out;
    uint8_t held_los;
    uint16_t held_power;

    uint64_t saturations;
} nzc_tuner_t;

int nzc_model_tuner_load_taps(const char *path);
void nzc_model_tuner_reset(nzc_tuner_t *tuner);
void nzc_model_tuner_flush(nzc_tuner_t *tuner);
void nzc_model_tuner_sincos(uint32_t phase, int64_t *sine, int64_t *cosine);
int nzc_model_tuner(nzc_tuner_t *tuner, const nzc_tuner_cfg_t *cfg, int epoch, const nzc_beat_t *beat,
                    nzc_tsmp_t *out);

/* buffer */
typedef struct {
    uint8_t close;
    uint8_t disc;
    uint8_t epoch;
    uint8_t ctx_reset;
    uint8_t overflow;
    uint8_t ovr;
    uint8_t los;
} nzc_job_flags_t;

typedef struct {
    int carrier;
    uint8_t seq;
    nzc_job_flags_t flags;
    uint16_t resume;
    uint32_t sample_number;
    uint64_t base_ts;
    int hb_count;
    uint32_t age;
    uint32_t threshold;
} nzc_job_t;

typedef struct {
    int enable;
    int hb_count;
    uint32_t step;
} nzc_buf_cfg_t;

#define NZC_BUF_RECORDS 4

typedef struct {
    uint16_t start;
    uint32_t length;
    uint64_t base_ts;
    int hb_count;
    uint32_t threshold;
    uint8_t epoch;
    uint8_t overflow;
    uint8_t closed;
    uint8_t close;
    uint8_t granted;
} nzc_buf_record_t;

typedef struct {
    uint8_t flag[16];
    uint8_t offset[16];
} nzc_buf_map_t;

typedef struct {
    int carrier;
    nzc_cplx_t ram[NZC_BUF_SAMPLES];
    uint8_t written[NZC_BUF_SAMPLES];
    uint16_t write_index;
    uint32_t occupancy;
    uint32_t high_water;
    uint32_t dropped_jobs;
    uint8_t dropping;

    nzc_buf_record_t record[NZC_BUF_RECORDS];
    int records;
    uint8_t next_epoch;
    uint8_t next_overflow;

    /* job chain in the head record */
    uint32_t base;
    int job_offered;
    int job_running;
    int job_close;
    uint8_t seq;
    uint8_t ctx_pending;
    uint8_t ctx_next;

    nzc_buf_map_t ovr_map;
    nzc_buf_map_t los_map;
    int enable_q;
} nzc_buf_t;

void nzc_model_buf_reset(nzc_buf_t *buf, int carrier);
uint32_t nzc_model_buf_threshold(uint32_t step);
int nzc_model_buf_sample(nzc_buf_t *buf, const nzc_buf_cfg_t *cfg, const nzc_tsmp_t *sample, int los,
                         uint64_t timestamp);
void nzc_model_buf_epoch(nzc_buf_t *buf);
void nzc_model_buf_enable(nzc_buf_t *buf, const nzc_buf_cfg_t *cfg, int enable);
int nzc_model_buf_step(nzc_buf_t *buf, nzc_buf_cfg_t delay[3], const nzc_buf_cfg_t *cfg, int epoch,
                       const nzc_tsmp_t *sample, int los, uint64_t timestamp);
void nzc_model_buf_ctx_reset(nzc_buf_t *buf, uint8_t seq);
int nzc_model_buf_ready(nzc_buf_t *buf, nzc_job_t *job);
int nzc_model_buf_grant(nzc_buf_t *buf, nzc_job_t *job);
void nzc_model_buf_done(nzc_buf_t *buf, uint16_t resume);
nzc_cplx_t nzc_model_buf_read(const nzc_buf_t *buf, uint16_t index, int *valid);

/* engine output entries (nzc_eng_out_t) */
enum { NZC_OUT_LLR = 0, NZC_OUT_REC_LO = 1, NZC_OUT_REC_HI = 2, NZC_OUT_JOB_END = 3 };

typedef struct {
    int kind;
    int carrier;
    uint8_t seq;
    uint32_t data[4]; /* 112 bits, data[0] holds bits 31:0 */
} nzc_entry_t;

/* dma */
typedef struct {
    uint64_t addr;
    int beats;
    int record;
    uint8_t data[16 * NZC_BEAT_BYTES];
    uint16_t strb[16];
} nzc_burst_t;

enum { NZC_FRAME_NONE = 0, NZC_FRAME_SLOT = 1, NZC_FRAME_DROP = 2 };

typedef struct {
    int state;
    uint16_t slot;
    uint32_t bytes;
    uint32_t issued;
    uint8_t tail_done;
} nzc_dma_frame_t;

#define NZC_DMA_QUEUE 4096

typedef struct {
    int carrier;
    uint64_t base;
    uint16_t slots;
    uint16_t stride;
    uint16_t alloc;
    uint16_t wr;
    uint16_t rd;
    uint8_t halted;
    uint8_t start_pending;
    uint8_t restart_pending;
    uint32_t record_drops;
    uint32_t dropped_frames;
    nzc_dma_frame_t current;
    nzc_dma_frame_t waiting;
    uint8_t frame_bytes[65536 * 3 + 64];
    uint32_t rec_lo[4];
    uint8_t rec_lo_valid;

    /* bursts in issue order and committed slots, consumed by the caller */
    nzc_burst_t burst[NZC_DMA_QUEUE];
    int burst_head;
    int burst_count;
    uint64_t bursts_issued;
} nzc_dma_t;

void nzc_model_dma_reset(nzc_dma_t *dma, int carrier);
void nzc_model_dma_config(nzc_dma_t *dma, uint64_t base, uint16_t slots, uint16_t stride);
void nzc_model_dma_start(nzc_dma_t *dma);
void nzc_model_dma_restart(nzc_dma_t *dma);
void nzc_model_dma_halt(nzc_dma_t *dma);
void nzc_model_dma_commit(nzc_dma_t *dma);
void nzc_model_dma_rd(nzc_dma_t *dma, uint16_t rd);
int nzc_model_dma(nzc_dma_t *dma, const nzc_entry_t *entry);
const nzc_burst_t *nzc_model_dma_pop(nzc_dma_t *dma);

#ifdef __cplusplus
}
#endif

#endif

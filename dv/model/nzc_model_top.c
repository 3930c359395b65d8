#include <stdlib.h>
#include <string.h>

#include <stdio.h>

#include "nzc_model.h"
#include "nzc_model_engine.h"
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

typedef struct {
    nzc_entry_t *entry;
    int count;
    int capacity;
    int ended;
} nzc_job_entries_t;

typedef struct {
    nzc_tuner_t tuner;
    nzc_buf_t buf;
    nzc_dma_t dma;

    /* buffer settings seen two cycles before a sample */
    nzc_buf_cfg_t cfg_delay[3];
    uint64_t buf_samples;
    uint64_t buf_dropped;

    /* per-carrier job order in front of the dma */
    uint8_t exp_seq;
    nzc_job_entries_t held[NZC_JOB_SEQ_MOD];
    const nzc_burst_t *popped;

    /* engine model: active configuration, saved state and the expected output of each job in flight */
    nzc_eng_ctx_t ctx;
    nzc_eng_job_out_t *expect[NZC_JOB_SEQ_MOD];
    int expect_valid[NZC_JOB_SEQ_MOD];
    int expect_next[NZC_JOB_SEQ_MOD];
    int engine_resume;
    uint64_t engine_jobs;
    uint64_t engine_entries;

    /* double-bit errors the testbench put in the carrier's context, the report to the buffer that the last
       lost job owes, and the jobs that lost their context */
    nzc_eng_dbe_t dbe;
    int report_due;
    uint8_t report_seq;
    uint64_t lost_jobs;
} nzc_carrier_model_t;

static nzc_carrier_model_t *model;
static int model_carriers;
static char engine_message[512];
static uint64_t engine_mismatches;

static uint32_t bits(const svBitVecVal *vector, int low, int width)
{
    uint64_t value = 0;
    for (int bit = 0; bit < width; bit++) {
        int position = low + bit;
        value |= (uint64_t)((vector[position / 32] >> (position % 32)) & 1u) << bit;
    }
    return (uint32_t)value;
}

static void put_bits(svBitVecVal *vector, int low, int width, uint32_t value)
{
    for (int bit = 0; bit < width; bit++) {
        int position = low + bit;
        uint32_t mask = 1u << (position % 32);
        if ((value >> bit) & 1u)
            vector[position / 32] |= mask;
        else
            vector[position / 32] &= ~mask;
    }
}

static int valid_carrier(int carrier)
{
    return model && carrier >= 0 && carrier < model_carriers;
}

const char *nzc_model_getenv(const char *name)
{
    const char *value = getenv(name);
    return value ? value : "";
}

/* the engine stages of the build under test, set before the first job */
void nzc_model_build(int has_eq, int has_oqpsk)
{
    nzc_eng_build.has_eq = has_eq != 0;
    nzc_eng_build.has_oqpsk = has_oqpsk != 0;
}

int nzc_model_init(int carriers, const char *taps)
{
    if (model) {
        for (int c = 0; c < model_carriers; c++)
            for (int s = 0; s < NZC_JOB_SEQ_MOD; s++) {
                free(model[c].held[s].entry);
                free(model[c].expect[s]);
            }
        free(model);
    }
    model_carriers = carriers;
    model = (nzc_carrier_model_t *)calloc((size_t)carriers, sizeof(*model));
    if (!model)
        return 0;
    for (int c = 0; c < carriers; c++) {
        nzc_model_tuner_reset(&model[c].tuner);
        nzc_model_buf_reset(&model[c].buf, c);
        nzc_model_dma_reset(&model[c].dma, c);
        model[c].engine_resume = -1;
    }
    engine_mismatches = 0;
    engine_message[0] = 0;
    return taps && *taps ? nzc_model_tuner_load_taps(taps) : 1;
}

/* a reset of the block: every carrier back to its state after init, the tuner taps and the mismatch count kept */
void nzc_model_reset(void)
{
    if (!model)
        return;
    for (int c = 0; c < model_carriers; c++) {
        for (int s = 0; s < NZC_JOB_SEQ_MOD; s++) {
            free(model[c].held[s].entry);
            free(model[c].expect[s]);
        }
        memset(&model[c], 0, sizeof(model[c]));
        nzc_model_tuner_reset(&model[c].tuner);
        nzc_model_buf_reset(&model[c].buf, c);
        nzc_model_dma_reset(&model[c].dma, c);
        model[c].engine_resume = -1;
    }
}

/* ingest of its own, for a checker bound to the ingest instance */
void *nzc_model_ingest_new(void)
{
    nzc_ingest_t *ingest = (nzc_ingest_t *)calloc(1, sizeof(*ingest));
    if (ingest)
        nzc_model_ingest_reset(ingest);
    return ingest;
}

void nzc_model_ingest_clear(void *handle)
{
    if (handle)
        nzc_model_ingest_reset((nzc_ingest_t *)handle);
}

/* beat is nzc_beat_t, stat is nzc_ingest_stat_t */
void nzc_model_ingest_step(void *handle, int dc_enable, int dc_shift, int power_window_log2, int ovr_level, int clear,
                           int valid, long long data, svBitVecVal *beat, long long *timestamp, int *gap_start,
                           int *sat, svBitVecVal *stat)
{
    nzc_ingest_t *ingest = (nzc_ingest_t *)handle;
    nzc_ingest_cfg_t cfg;
    nzc_ingest_out_t out;
    if (!ingest)
        return;
    cfg.dc_enable = dc_enable;
    cfg.dc_shift = dc_shift;
    cfg.power_window_log2 = power_window_log2;
    cfg.ovr_level = (uint16_t)ovr_level;
    nzc_model_ingest(ingest, &cfg, clear, valid, (uint64_t)data, &out);
    for (int i = 0; i < 2; i++) {
        put_bits(beat, 32 * i, 16, (uint16_t)out.beat.smp[i].im);
        put_bits(beat, 32 * i + 16, 16, (uint16_t)out.beat.smp[i].re);
        put_bits(beat, 64 + i, 1, out.beat.ovr[i]);
    }
    put_bits(beat, 66, 1, out.beat.gap);
    *timestamp = (long long)out.timestamp;
    *gap_start = out.gap_start;
    *sat = out.sat;
    put_bits(stat, 0, 32, out.gap_count);
    put_bits(stat, 32, 32, out.ovr_count);
    put_bits(stat, 64, 32, out.power);
    put_bits(stat, 96, 16, (uint16_t)out.dc_im);
    put_bits(stat, 112, 16, (uint16_t)out.dc_re);
}

/* one tuner of its own, for a checker bound to one tuner instance */
void *nzc_model_tuner_new(void)
{
    nzc_tuner_t *tuner = (nzc_tuner_t *)calloc(1, sizeof(*tuner));
    if (tuner)
        nzc_model_tuner_reset(tuner);
    return tuner;
}

void nzc_model_tuner_clear(void *handle)
{
    if (handle)
        nzc_model_tuner_reset((nzc_tuner_t *)handle);
}

/* beat is nzc_beat_t, sample is nzc_tsmp_t, los_coef the packed coefficients of nzc_tuner_cfg_t */
int nzc_model_tuner_step(void *handle, int enable, int freq, int hb_count, int gain_shift, int los_window_log2,
                         int los_assert, int los_release, const svBitVecVal *los_coef, int epoch,
                         const svBitVecVal *beat, svBitVecVal *sample, int *los, int *power)
{
    nzc_tuner_t *tuner = (nzc_tuner_t *)handle;
    nzc_tuner_cfg_t cfg;
    nzc_beat_t in;
    nzc_tsmp_t out;
    int valid;
    if (!tuner)
        return 0;
    cfg.enable = enable;
    cfg.freq = (uint32_t)freq;
    cfg.hb_count = hb_count;
    cfg.gain_shift = gain_shift;
    cfg.los_window_log2 = los_window_log2;
    cfg.los_assert = (uint16_t)los_assert;
    cfg.los_release = (uint16_t)los_release;
    for (int t = 0; t < NZC_TUNER_LOS_COEFS; t++)
        cfg.los_coef[t] = (int16_t)bits(los_coef, 16 * t, 16);
    for (int i = 0; i < 2; i++) {
        in.smp[i].im = (int16_t)bits(beat, 32 * i, 16);
        in.smp[i].re = (int16_t)bits(beat, 32 * i + 16, 16);
        in.ovr[i] = (uint8_t)bits(beat, 64 + i, 1);
    }
    in.gap = (uint8_t)bits(beat, 66, 1);
    memset(&out, 0, sizeof(out));
    valid = nzc_model_tuner(tuner, &cfg, epoch, &in, &out);
    put_bits(sample, 0, 16, (uint16_t)out.smp.im);
    put_bits(sample, 16, 16, (uint16_t)out.smp.re);
    put_bits(sample, 32, 1, out.ovr);
    put_bits(sample, 33, 1, out.gap);
    put_bits(sample, 34, 1, out.epoch);
    *los = tuner->report_los;
    *power = tuner->report_power;
    return valid;
}

long long nzc_model_tuner_saturations(void *handle)
{
    return handle ? (long long)((nzc_tuner_t *)handle)->saturations : 0;
}

/* buffer, one cycle of one carrier: epoch pulse, stop, then the sample */
int nzc_model_buf_cycle(int carrier, int enable, int hb_count, int step, int epoch, int sample_valid,
                        const svBitVecVal *sample, int los, long long timestamp)
{
    nzc_carrier_model_t *m;
    nzc_buf_cfg_t cfg = {.enable = enable, .hb_count = hb_count, .step = (uint32_t)step};
    nzc_tsmp_t in;
    int written;
    if (!valid_carrier(carrier))
        return 0;
    m = &model[carrier];
    in.smp.im = (int16_t)bits(sample, 0, 16);
    in.smp.re = (int16_t)bits(sample, 16, 16);
    in.ovr = (uint8_t)bits(sample, 32, 1);
    in.gap = (uint8_t)bits(sample, 33, 1);
    in.epoch = (uint8_t)bits(sample, 34, 1);
    written = nzc_model_buf_step(&m->buf, m->cfg_delay, &cfg, epoch, sample_valid ? &in : 0, los,
                                 (uint64_t)timestamp);
    if (written < 0)
        return 0;
    m->buf_samples++;
    if (!written)
        m->buf_dropped++;
    return written;
}

static void engine_fail(const char *text)
{
    engine_mismatches++;
    snprintf(engine_message, sizeof(engine_message), "%s", text);
}

/* the store's report of a state word read with a double-bit error, against the job the model lost; the
   model has already passed its own report to the buffer at that job's grant */
void nzc_model_buf_ctx_pulse(int carrier, int seq)
{
    nzc_carrier_model_t *m;
    char text[200];
    if (!valid_carrier(carrier))
        return;
    m = &model[carrier];
    if (!m->report_due || m->report_seq != (uint8_t)seq) {
        snprintf(text, sizeof(text), "ctx: carrier %d reports a state error in job %d, model %s %d", carrier,
                 seq & 0xff, m->report_due ? "job" : "none after job", m->report_seq);
        engine_fail(text);
    }
    m->report_due = 0;
}

/* the engine model runs a job at its grant on the buffer image of that cycle, which holds every sample the job
   reads because none of them is freed before the job's resume index returns */
static void engine_run(int carrier, const nzc_job_t *job)
{
    static nzc_cplx_t image[NZC_BUF_SAMPLES];
    nzc_carrier_model_t *m = &model[carrier];
    nzc_eng_job_out_t *out;
    char text[256];
    static uint8_t written[NZC_BUF_SAMPLES];
    nzc_eng_dbe_seen_t seen;
    for (int i = 0; i < NZC_BUF_SAMPLES; i++) {
        int valid;
        image[i] = nzc_model_buf_read(&m->buf, (uint16_t)i, &valid);
        written[i] = (uint8_t)valid;
    }

    /* the filter history of a data job is never a word the buffer has not written since reset */
    if (!job->flags.close) {
        for (int back = 1; back <= 44; back++) {
            if (!written[(job->resume - back) & (NZC_BUF_SAMPLES - 1)]) {
                snprintf(text, sizeof(text), "engine model: carrier %d job %d reads unwritten sample %d", carrier,
                         job->seq, (job->resume - back) & (NZC_BUF_SAMPLES - 1));
                engine_fail(text);
                break;
            }
        }
    }
    if (!m->expect[job->seq])
        m->expect[job->seq] = (nzc_eng_job_out_t *)calloc(1, sizeof(nzc_eng_job_out_t));
    out = m->expect[job->seq];
    if (!out)
        return;
    if (m->expect_valid[job->seq]) {
        snprintf(text, sizeof(text), "engine model: carrier %d job %d granted before its previous use ended",
                 carrier, job->seq);
        engine_fail(text);
    }
    if (m->report_due) {
        snprintf(text, sizeof(text), "ctx: carrier %d job %d granted before the report of job %d", carrier,
                 job->seq, m->report_seq);
        engine_fail(text);
        m->report_due = 0;
    }

    nzc_model_engine_job_dbe(&m->ctx, &m->dbe, job, image, out, &seen);
    if (seen.lost)
        m->lost_jobs++;
    if (seen.state_dbe) {
        m->report_due = 1;
        m->report_seq = job->seq;
        nzc_model_buf_ctx_reset(&m->buf, job->seq);
    }
    m->expect_valid[job->seq] = 1;
    m->expect_next[job->seq] = 0;
    m->engine_resume = job->flags.close ? -1 : (int)out->resume;
    m->engine_jobs++;
}

/* active symbol-domain configuration, as software wrote it before START */
void nzc_model_ctx_cfg(int carrier, int bank, int word, long long value)
{
    if (valid_carrier(carrier) && bank >= 0 && bank < NZC_CTX_BANKS && word >= 0 && word < NZC_CTX_CFG_WORDS)
        model[carrier].ctx.cfg[bank][word] = (uint64_t)value;
}

/* a double-bit error in an active configuration word (state 0) or a state word (state 1); error holds the
   data bits in error */
void nzc_model_ctx_damage(int carrier, int state, int bank, int word, long long error)
{
    nzc_eng_dbe_t *dbe;
    if (!valid_carrier(carrier) || bank < 0 || bank >= NZC_CTX_BANKS || word < 0)
        return;
    dbe = &model[carrier].dbe;
    if (state && word < NZC_CTX_STATE_WORDS) {
        dbe->state[bank][word] = 1;
    } else if (!state && word < NZC_CTX_CFG_WORDS) {
        dbe->cfg[bank][word] = 1;
        dbe->cfg_error[bank][word] = (uint64_t)error;
    }
}

/* the store flipped the carrier's copy select: the damaged active words are now the shadow, which the
   copy-back or software rewrites */
void nzc_model_ctx_flip(int carrier)
{
    if (!valid_carrier(carrier))
        return;
    memset(model[carrier].dbe.cfg, 0, sizeof(model[carrier].dbe.cfg));
    memset(model[carrier].dbe.cfg_error, 0, sizeof(model[carrier].dbe.cfg_error));
}

long long nzc_model_engine_lost_jobs(int carrier)
{
    return valid_carrier(carrier) ? (long long)model[carrier].lost_jobs : 0;
}

/* one engine output entry against the engine model; 0 when it matches */
int nzc_model_engine_entry(int engine, int kind, int carrier, int seq, const svBitVecVal *data)
{
    nzc_carrier_model_t *m;
    nzc_eng_job_out_t *out;
    const nzc_entry_t *want;
    uint32_t seen[4];
    char text[400];
    int index;
    if (!valid_carrier(carrier)) {
        snprintf(text, sizeof(text), "engine %d: entry for carrier %d outside the model", engine, carrier);
        engine_fail(text);
        return 1;
    }
    m = &model[carrier];
    seq &= 0xff;
    out = m->expect[seq];
    if (!m->expect_valid[seq] || !out) {
        snprintf(text, sizeof(text), "engine %d carrier %d: entry of job %d, which the model never granted", engine,
                 carrier, seq);
        engine_fail(text);
        return 1;
    }
    for (int i = 0; i < 4; i++)
        seen[i] = bits(data, 32 * i, i == 3 ? 16 : 32);
    index = m->expect_next[seq]++;
    if (kind == NZC_OUT_JOB_END)
        m->expect_valid[seq] = 0;
    m->engine_entries++;
    if (index >= out->count) {
        snprintf(text, sizeof(text), "engine %d carrier %d job %d: entry %d kind %d beyond the model's %d entries",
                 engine, carrier, seq, index, kind, out->count);
        engine_fail(text);
        return 1;
    }
    want = &out->entry[index];
    if (want->kind != kind || want->data[0] != seen[0] || want->data[1] != seen[1] || want->data[2] != seen[2] ||
        (want->data[3] & 0xffffu) != seen[3]) {
        snprintf(text, sizeof(text),
                 "engine %d carrier %d job %d entry %d: kind %d data %04x%08x%08x%08x, model kind %d data "
                 "%04x%08x%08x%08x",
                 engine, carrier, seq, index, kind, seen[3], seen[2], seen[1], seen[0], want->kind,
                 want->data[3] & 0xffffu, want->data[2], want->data[1], want->data[0]);
        engine_fail(text);
        return 1;
    }
    if (kind == NZC_OUT_JOB_END && index + 1 != out->count) {
        snprintf(text, sizeof(text), "engine %d carrier %d job %d: JOB_END after %d entries, model %d", engine,
                 carrier, seq, index + 1, out->count);
        engine_fail(text);
        return 1;
    }
    return 0;
}

/* mismatches so far and the latest one's text */
long long nzc_model_engine_mismatches(void)
{
    return (long long)engine_mismatches;
}

const char *nzc_model_engine_last(void)
{
    return engine_message;
}

long long nzc_model_engine_jobs(int carrier)
{
    return valid_carrier(carrier) ? (long long)model[carrier].engine_jobs : 0;
}

/* 1 for a data job, 2 for a close job, whose age the model does not know */
int nzc_model_buf_offer(int carrier, int *age)
{
    nzc_job_t job;
    if (!valid_carrier(carrier))
        return 0;
    if (!nzc_model_buf_ready(&model[carrier].buf, &job))
        return 0;
    *age = (int)job.age;
    return job.flags.close ? 2 : 1;
}

/* expected descriptor for a grant, as nzc_job_t; returns -1 when the model has no job */
int nzc_model_buf_job(int carrier, svBitVecVal *descriptor)
{
    nzc_job_t job;
    int kind;
    int low = 0;
    if (!valid_carrier(carrier))
        return -1;
    kind = nzc_model_buf_grant(&model[carrier].buf, &job);
    if (kind < 0)
        return -1;
    engine_run(carrier, &job);
    put_bits(descriptor, low, 4, (uint32_t)job.hb_count);
    low += 4;
    put_bits(descriptor, low, 32, (uint32_t)job.base_ts);
    put_bits(descriptor, low + 32, 32, (uint32_t)(job.base_ts >> 32));
    low += 64;
    put_bits(descriptor, low, 32, job.sample_number);
    low += 32;
    put_bits(descriptor, low, 12, job.resume);
    low += 12;
    put_bits(descriptor, low++, 1, job.flags.los);
    put_bits(descriptor, low++, 1, job.flags.ovr);
    put_bits(descriptor, low++, 1, job.flags.overflow);
    put_bits(descriptor, low++, 1, job.flags.ctx_reset);
    put_bits(descriptor, low++, 1, job.flags.epoch);
    put_bits(descriptor, low++, 1, job.flags.disc);
    put_bits(descriptor, low++, 1, job.flags.close);
    put_bits(descriptor, low, 8, job.seq);
    low += 8;
    put_bits(descriptor, low, 4, (uint32_t)carrier);
    return kind;
}

void nzc_model_buf_resume(int carrier, int resume)
{
    char text[200];
    if (!valid_carrier(carrier))
        return;
    if (model[carrier].engine_resume >= 0 && model[carrier].engine_resume != resume) {
        snprintf(text, sizeof(text), "engine: carrier %d resume index %d, engine model %d", carrier, resume,
                 model[carrier].engine_resume);
        engine_fail(text);
    }
    model[carrier].engine_resume = -1;
    nzc_model_buf_done(&model[carrier].buf, (uint16_t)resume);
}

/* a clear, called after the cycle, also drops an overflow of that cycle */
void nzc_model_buf_clear(int carrier)
{
    if (!valid_carrier(carrier))
        return;
    model[carrier].buf.dropped_jobs = 0;
    model[carrier].buf.high_water = model[carrier].buf.occupancy;
}

int nzc_model_buf_stat(int carrier, int *dropped_jobs, int *high_water)
{
    if (!valid_carrier(carrier))
        return 0;
    *dropped_jobs = (int)model[carrier].buf.dropped_jobs;
    *high_water = (int)model[carrier].buf.high_water;
    return 1;
}

void nzc_model_buf_sample_at(int carrier, int index, int *re, int *im, int *valid)
{
    nzc_cplx_t value;
    if (!valid_carrier(carrier))
        return;
    value = nzc_model_buf_read(&model[carrier].buf, (uint16_t)index, valid);
    *re = value.re;
    *im = value.im;
}

/* dma */
void nzc_model_dma_ring(int carrier, long long base, int slots, int stride)
{
    if (valid_carrier(carrier))
        nzc_model_dma_config(&model[carrier].dma, (uint64_t)base, (uint16_t)slots, (uint16_t)stride);
}

void nzc_model_dma_command(int carrier, int command)
{
    if (!valid_carrier(carrier))
        return;
    if (command == 1)
        nzc_model_dma_start(&model[carrier].dma);
    else if (command == 5)
        nzc_model_dma_restart(&model[carrier].dma);
}

void nzc_model_dma_event(int carrier, int halt, int commit, int rd)
{
    if (!valid_carrier(carrier))
        return;
    if (halt)
        nzc_model_dma_halt(&model[carrier].dma);
    if (commit)
        nzc_model_dma_commit(&model[carrier].dma);
    if (rd >= 0)
        nzc_model_dma_rd(&model[carrier].dma, (uint16_t)rd);
}

int nzc_model_dma_wr(int carrier)
{
    return valid_carrier(carrier) ? model[carrier].dma.wr : -1;
}

static void hold_entry(nzc_job_entries_t *job, const nzc_entry_t *entry)
{
    if (job->count == job->capacity) {
        int capacity = job->capacity ? 2 * job->capacity : 64;
        nzc_entry_t *grown = (nzc_entry_t *)realloc(job->entry, (size_t)capacity * sizeof(*grown));
        if (!grown)
            return;
        job->entry = grown;
        job->capacity = capacity;
    }
    job->entry[job->count++] = *entry;
    if (entry->kind == NZC_OUT_JOB_END)
        job->ended = 1;
}

/* entries of the expected job go at once, later jobs wait, as the order stage lets them */
static void release_jobs(nzc_carrier_model_t *m)
{
    for (;;) {
        nzc_job_entries_t *job = &m->held[m->exp_seq];
        int ended = job->ended;
        for (int i = 0; i < job->count; i++)
            nzc_model_dma(&m->dma, &job->entry[i]);
        job->count = 0;
        job->ended = 0;
        if (!ended)
            return;
        m->exp_seq++;
    }
}

/* one engine output entry (nzc_eng_out_t fields); returns bursts waiting for the carrier */
int nzc_model_dma_push(int engine, int kind, int carrier, int seq, const svBitVecVal *data)
{
    nzc_entry_t entry;
    nzc_carrier_model_t *m;
    (void)engine;
    if (!valid_carrier(carrier))
        return -1;
    m = &model[carrier];
    entry.kind = kind;
    entry.carrier = carrier;
    entry.seq = (uint8_t)seq;
    for (int i = 0; i < 4; i++)
        entry.data[i] = bits(data, 32 * i, i == 3 ? 16 : 32);
    hold_entry(&m->held[entry.seq], &entry);
    release_jobs(m);
    return m->dma.burst_count;
}

/* next expected burst of a carrier; returns 0 when none is waiting */
int nzc_model_dma_next(int carrier, long long *addr, int *beats, int *record)
{
    const nzc_burst_t *burst;
    if (!valid_carrier(carrier))
        return 0;
    burst = nzc_model_dma_pop(&model[carrier].dma);
    model[carrier].popped = burst;
    if (!burst)
        return 0;
    *addr = (long long)burst->addr;
    *beats = burst->beats;
    *record = burst->record;
    return 1;
}

void nzc_model_dma_beat(int carrier, int beat, svBitVecVal *data, int *strb)
{
    const nzc_burst_t *burst;
    if (!valid_carrier(carrier) || !model[carrier].popped)
        return;
    burst = model[carrier].popped;
    for (int byte = 0; byte < NZC_BEAT_BYTES; byte++)
        put_bits(data, 8 * byte, 8, burst->data[beat * NZC_BEAT_BYTES + byte]);
    *strb = burst->strb[beat];
}

#ifdef __cplusplus
}
#endif

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../../model/nzc_model.h"
#include "../../model/nzc_model_engine.h"
#include "svdpi.h"

#ifndef M_PI
#define M_PI 3.14159265358979323846
#endif

#ifdef __cplusplus
extern "C" {
#endif

#define CARRIERS 2
#define JOB_RING 4
#define MF_HALF 20

#define MAX_FRAMES 256
#define MAX_FRAME_BITS (4096 * 3)
#define EXCUSED_FLAGS ((1 << NZC_FLAG_DISC) | (1 << NZC_FLAG_SLIP) | (1 << NZC_FLAG_TRUNCATED) | \
                       (1 << NZC_FLAG_CTX_ERROR) | (1 << NZC_FLAG_LOS))
/* flags that mark a frame without excusing wrong data */
#define MARK_FLAGS ((1 << NZC_FLAG_OVR) | (1 << NZC_FLAG_SATURATION))

/* symbol periods between a record's stamp and its frame's unique word */
#define STAMP_PERIODS 3

/* symbol errors of the decoded payload against the transmitted one */
#define DONE_FRAMES 2

typedef struct {
    uint8_t bit[MAX_FRAME_BITS];
    int bits;
    int open;
    /* whole frames whose records have not arrived yet, oldest first */
    uint8_t done_bit[DONE_FRAMES][MAX_FRAME_BITS];
    int done_bits[DONE_FRAMES];
    int done_count;
    uint64_t symbols;
    uint64_t symbol_errors;
    uint32_t frames;
    uint32_t unmatched;
    /* after the first error-free unflagged frame: unflagged frames, their wrong symbols, and SLIP records */
    int locked;
    uint32_t clean_frames;
    uint64_t clean_errors;
    uint32_t late_slips;
    /* frames with a matched record, and unflagged records with wrong symbols */
    uint8_t matched[MAX_FRAMES];
    uint32_t unflagged_wrong;
    /* largest distance of a matched record's stamp from its unique word, in symbol periods */
    double stamp_error;
} ser_t;

typedef struct {
    int index;
    int hb_count;
    uint32_t nco_word;
    double sps;
    double rolloff;
    double offset_per_sample;
    int uw_length;
    char uw[160];
    int pilot_length;
    int pilot_spacing;
    char pilot[80];
    int payload_length;
    int pilot_after_last;
    int variant;
    int modulation;
    int gain_shift;
    /* tuner output of the segment */
    nzc_cplx_t *sample;
    uint32_t count;
    uint64_t base_ts;
    /* job chain: the segment starts at sample seg_offset of the stream, buffer index seg_start */
    uint32_t seg_offset;
    uint16_t seg_start;
    int close_sent;
    uint32_t next_number;
    uint16_t next_resume;
    uint32_t jobs;
    uint32_t max_jobs;
    uint32_t threshold;
    nzc_cplx_t image[NZC_BUF_SAMPLES];
    nzc_eng_ctx_t ctx;
    /* expected output per job, by seq */
    nzc_eng_job_out_t *expected[JOB_RING];
    int expected_valid[JOB_RING];
    int seen[JOB_RING];
    uint8_t expected_seq[JOB_RING];
    int bad_entry[JOB_RING];
    int bad_stage[JOB_RING][2];
    int status_next;
    uint32_t status_count;
    uint32_t jobs_checked;
    uint32_t records;
    uint32_t llr_entries;
    uint32_t stage_samples[2];
    /* top-level mode: what the engine ports showed for the job in flight */
    nzc_job_t top_job;
    int top_job_valid;
    nzc_entry_t top_entry[NZC_JOB_OUT_MAX + 8];
    int top_entries;
    int top_engine;
    int top_resume;
    nzc_cplx_t top_stage[2][NZC_JOB_OUTPUTS];
    int top_stage_count[2];
    uint16_t flag_value[16];
    uint32_t flag_count[16];
    int flag_kinds;
    uint32_t engine_jobs[NZC_NUM_ENGINES];
    /* transmitted frames, and the payload decisions of this build and of the model without the equalizer */
    int frame_count;
    double frame_uw[MAX_FRAMES];
    int frame_length[MAX_FRAMES];
    char *frame_bits[MAX_FRAMES];
    int phase_steps;
    /* statuses with frame lock so far, and frame losses after the first */
    int frame_locked;
    uint32_t frame_losses;
    double period;
    int bits_per_symbol;
    nzc_eng_ctx_t shadow_ctx;
    nzc_eng_job_out_t *shadow;
    ser_t ser[2];
} carrier_t;

static carrier_t carriers[CARRIERS];
static int carrier_count;
static uint32_t errors;
static uint64_t model_sat[NZC_CTX_BANKS];
static uint32_t cases_printed;
static int trace;
static int has_eq;
static int eq_adapt = 1;

/* events on carrier 0, by job count; close jobs on every carrier */
static struct {
    int disc_job;
    int reset_job;
    int los_job;
    int ovr_job;
    int close;
} events = {-1, -1, -1, -1, 0};

static void fail_case(const char *text)
{
    errors++;
    if (cases_printed < 20) {
        printf("MISMATCH %s\n", text);
        cases_printed++;
    }
}

static int load_config(const char *path)
{
    FILE *file = fopen(path, "r");
    char line[512];
    if (!file) return 0;
    while (fgets(line, sizeof(line), file)) {
        int index;
        char key[64];
        char value[256];
        line[strcspn(line, "\n")] = 0;
        if (sscanf(line, "carrier %d %63s %255s", &index, key, value) != 3) continue;
        if (index < 0 || index >= CARRIERS) continue;
        carrier_t *c = &carriers[index];
        c->index = index;
        if (index + 1 > carrier_count) carrier_count = index + 1;
        if (!strcmp(key, "hb_count")) c->hb_count = atoi(value);
        if (!strcmp(key, "nco_word")) c->nco_word = (uint32_t)strtoul(value, NULL, 16);
        if (!strcmp(key, "samples_per_symbol")) c->sps = atof(value);
        if (!strcmp(key, "rolloff")) c->rolloff = atof(value);
        if (!strcmp(key, "uw_length")) c->uw_length = atoi(value);
        if (!strcmp(key, "uw")) snprintf(c->uw, sizeof(c->uw), "%s", value);
        if (!strcmp(key, "pilot_length")) c->pilot_length = atoi(value);
        if (!strcmp(key, "pilot_spacing")) c->pilot_spacing = atoi(value);
        if (!strcmp(key, "pilot")) snprintf(c->pilot, sizeof(c->pilot), "%s", value);
        if (!strcmp(key, "modulation")) {
            c->modulation = !strcmp(value, "bpsk")   ? NZC_MOD_BPSK
                            : !strcmp(value, "8psk")  ? NZC_MOD_8PSK
                            : !strcmp(value, "oqpsk") ? NZC_MOD_OQPSK
                                                      : NZC_MOD_QPSK;
        }
    }
    fclose(file);
    return carrier_count > 0;
}

/* the payload length of the first frame, from the generator's carrier report */
static int load_payload(carrier_t *c, const char *dir, const char *run)
{
    char path[1024];
    static char text[1 << 22];
    snprintf(path, sizeof(path), "%s/%s.carrier%d.json", dir, run, c->index);
    FILE *file = fopen(path, "r");
    if (!file) return 0;
    size_t length = fread(text, 1, sizeof(text) - 1, file);
    fclose(file);
    text[length] = 0;
    const char *at = strstr(text, "\"payload_length\": ");
    if (!at) return 0;
    c->payload_length = atoi(at + strlen("\"payload_length\": "));
    c->pilot_after_last = strstr(text, "\"pilot_after_last\": true") != NULL;
    at = strstr(text, "\"offset\": ");
    if (at) c->offset_per_sample = atof(at + strlen("\"offset\": ")) / 2.0;
    at = strstr(text, "\"symbol_rate\": ");
    if (at) c->offset_per_sample /= atof(at + strlen("\"symbol_rate\": "));
    return c->payload_length > 0;
}

/* frames of the generator's carrier report: uw sample, payload length and the payload bits in hex */
static void load_frames(carrier_t *c, const char *dir, const char *run)
{
    char path[1024];
    static char text[1 << 22];
    const char *at;
    snprintf(path, sizeof(path), "%s/%s.carrier%d.json", dir, run, c->index);
    FILE *file = fopen(path, "r");
    if (!file) return;
    size_t length = fread(text, 1, sizeof(text) - 1, file);
    fclose(file);
    text[length] = 0;
    at = strstr(text, "\"symbol_period_samples\": ");
    c->period = at ? atof(at + strlen("\"symbol_period_samples\": ")) : 0.0;
    at = strstr(text, "\"modulation\": \"");
    c->bits_per_symbol = 2;
    if (at && !strncmp(at + 15, "bpsk", 4)) c->bits_per_symbol = 1;
    if (at && !strncmp(at + 15, "8psk", 4)) c->bits_per_symbol = 3;
    c->phase_steps = 0;
    at = strstr(text, "\"phase_steps\": [");
    for (const char *end = at ? strchr(at, ']') : NULL; at && (at = strstr(at, "\"deg\"")) != NULL && at < end; at++)
        c->phase_steps++;
    at = strstr(text, "\"frames\": [");
    c->frame_count = 0;
    while (at && c->frame_count < MAX_FRAMES && (at = strstr(at, "\"uw_sample\": ")) != NULL) {
        int f = c->frame_count;
        c->frame_uw[f] = atof(at + strlen("\"uw_sample\": "));
        at = strstr(at, "\"payload_length\": ");
        if (!at) break;
        c->frame_length[f] = atoi(at + strlen("\"payload_length\": "));
        at = strstr(at, "\"bits\": \"");
        if (!at) break;
        at += strlen("\"bits\": \"");
        const char *end = strchr(at, '"');
        if (!end) break;
        c->frame_bits[f] = (char *)calloc((size_t)(end - at) + 1, 1);
        memcpy(c->frame_bits[f], at, (size_t)(end - at));
        c->frame_count++;
    }
}

static int frame_bit(const char *hex, int i)
{
    char digit = hex[i / 4];
    int value = digit <= '9' ? digit - '0' : (digit | 0x20) - 'a' + 10;
    return (value >> (3 - i % 4)) & 1;
}

/* payload decisions from the LLR entries. A record is sent once the next unique word has been checked and
   its event windows have closed, so the next frame's LLR entries may come first: the records, one per frame
   in order, are matched to the frames in the order of their first LLR entries. */
static void ser_feed(carrier_t *c, ser_t *ser, const nzc_entry_t *entry, int count)
{
    for (int i = 0; i < count; i++) {
        const nzc_entry_t *e = &entry[i];
        if (e->kind == NZC_OUT_LLR) {
            int n = (int)((e->data[0] >> 18) & 3);
            if ((e->data[0] >> 20) & 1) {
                if (ser->open) {
                    if (ser->done_count == DONE_FRAMES) {
                        memmove(ser->done_bit[0], ser->done_bit[1], sizeof(ser->done_bit[0]));
                        ser->done_bits[0] = ser->done_bits[1];
                        ser->done_count--;
                        ser->unmatched++;
                    }
                    memcpy(ser->done_bit[ser->done_count], ser->bit, (size_t)ser->bits);
                    ser->done_bits[ser->done_count++] = ser->bits;
                }
                ser->bits = 0;
                ser->open = 1;
            }
            for (int k = 0; k < n && ser->open && ser->bits < MAX_FRAME_BITS; k++)
                ser->bit[ser->bits++] = (uint8_t)((e->data[0] >> (6 * k + 5)) & 1);
        } else if (e->kind == NZC_OUT_REC_LO && (ser->done_count > 0 || ser->open)) {
            static uint8_t bit[MAX_FRAME_BITS];
            int bits;
            uint16_t flags = (uint16_t)(e->data[0] & 0xffff);
            uint64_t stamp = ((uint64_t)e->data[1] >> 16) | ((uint64_t)e->data[2] << 16) |
                             ((uint64_t)(e->data[3] & 0xffff) << 48);
            int best = -1;
            if (ser->locked && ((flags >> NZC_FLAG_SLIP) & 1)) ser->late_slips++;
            if (ser->done_count > 0) {
                bits = ser->done_bits[0];
                memcpy(bit, ser->done_bit[0], (size_t)bits);
                memmove(ser->done_bit[0], ser->done_bit[1], sizeof(ser->done_bit[0]));
                ser->done_bits[0] = ser->done_bits[1];
                ser->done_count--;
            } else {
                bits = ser->bits;
                memcpy(bit, ser->bit, (size_t)bits);
                ser->open = 0;
            }
            for (int f = 0; f < c->frame_count; f++) {
                if (best < 0 || fabs(c->frame_uw[f] - (double)stamp) < fabs(c->frame_uw[best] - (double)stamp)) best = f;
            }
            /* an offset-qpsk step can move the timing by half a symbol, hence more than one period */
            if (best < 0 || fabs(c->frame_uw[best] - (double)stamp) > STAMP_PERIODS * c->period ||
                bits != c->frame_length[best] * c->bits_per_symbol) {
                if (ser->unmatched < 3)
                    printf("engine_model: carrier %d record at %llu unmatched: %d bits, nearest frame %.1f samples away\n",
                           c->index, (unsigned long long)stamp, bits,
                           best < 0 ? 0.0 : (double)stamp - c->frame_uw[best]);
                ser->unmatched++;
                continue;
            }
            ser->matched[best] = 1;
            if (fabs((double)stamp - c->frame_uw[best]) > ser->stamp_error * c->period)
                ser->stamp_error = fabs((double)stamp - c->frame_uw[best]) / c->period;
            if (flags & EXCUSED_FLAGS) continue;
            uint64_t errors_before = ser->symbol_errors;
            int first_wrong = -1;
            for (int sym = 0; sym < c->frame_length[best]; sym++) {
                int wrong = 0;
                for (int b = 0; b < c->bits_per_symbol; b++) {
                    int i_bit = sym * c->bits_per_symbol + b;
                    wrong |= bit[i_bit] != frame_bit(c->frame_bits[best], i_bit);
                }
                if (wrong && first_wrong < 0) first_wrong = sym;
                ser->symbol_errors += (uint64_t)wrong;
            }
            ser->symbols += (uint64_t)c->frame_length[best];
            ser->frames++;
            if (!(flags & ~MARK_FLAGS) && ser->symbol_errors != errors_before) ser->unflagged_wrong++;
            if (flags == 0) {
                uint64_t wrong = ser->symbol_errors - errors_before;
                if (wrong != 0)
                    printf("engine_model: carrier %d unflagged frame %d has %llu wrong symbols, the first at payload "
                           "symbol %d%s\n",
                           c->index, best, (unsigned long long)wrong, first_wrong,
                           ser->locked ? "" : " (before the first error-free frame)");
                if (wrong == 0) ser->locked = 1;
                if (ser->locked) {
                    ser->clean_frames++;
                    ser->clean_errors += wrong;
                }
            }
        }
    }
}

/* rrc taps at the tuner rate, unit dc gain, q1.15 */
static void rrc_taps(const carrier_t *c, int16_t coef[MF_HALF + 1])
{
    double h[2 * MF_HALF + 1];
    double sum = 0.0;
    double beta = c->rolloff;
    for (int j = -MF_HALF; j <= MF_HALF; j++) {
        double t = j / c->sps;
        double value;
        if (j == 0) {
            value = 1.0 - beta + 4.0 * beta / M_PI;
        } else if (fabs(fabs(4.0 * beta * t) - 1.0) < 1e-9) {
            value = beta / sqrt(2.0) *
                    ((1 + 2 / M_PI) * sin(M_PI / (4 * beta)) + (1 - 2 / M_PI) * cos(M_PI / (4 * beta)));
        } else {
            value = (sin(M_PI * t * (1 - beta)) + 4 * beta * t * cos(M_PI * t * (1 + beta))) /
                    (M_PI * t * (1 - (4 * beta * t) * (4 * beta * t)));
        }
        h[j + MF_HALF] = value;
        sum += value;
    }
    for (int j = 0; j <= MF_HALF; j++) coef[j] = (int16_t)lround(32767.0 * 0.9 * h[j] / sum);
}

/* bit j of a known word is the symbol j places before its last symbol */
static void known_word(const char *bits, int length, uint64_t word[2])
{
    word[0] = word[1] = 0;
    for (int j = 0; j < length; j++) {
        if (bits[length - 1 - j] == '1') word[j / 64] |= UINT64_C(1) << (j % 64);
    }
}

/* tuner latency and filter delay, 2 L(k) - 1 + D(k) input periods, in filtered samples */
static double tuner_delay(int k)
{
    static const int latency[8] = {25, 35, 47, 55, 71, 103, 167, 295};
    if (k < 1) k = 1;
    if (k > 8) k = 8;
    double periods = 2.0 * latency[k - 1] - 1.0 + 11.5 + 44.0 * ((1 << k) - 1);
    return periods / (double)(1 << (k + 2));
}

/* the loop settings that differ by modulation (Symbol engine, Loop settings), in the order bpsk, qpsk, oqpsk,
   8psk: the block estimate or the fll, and LOCK_SNR */
typedef struct {
    int block;
    int lock_snr;
} loop_setting_t;

static const loop_setting_t loop_settings[4] = {
    {1, 0},
    {1, 4 * 256},
    {0, 12 * 256},
    {1, 9 * 256},
};

static void build_context(carrier_t *c)
{
    int16_t coef[MF_HALF + 1];
    uint64_t *mf = c->ctx.cfg[NZC_BANK_MF];
    uint64_t *timing = c->ctx.cfg[NZC_BANK_TIMING];
    uint64_t *carrier = c->ctx.cfg[NZC_BANK_CARRIER];
    uint64_t *frame = c->ctx.cfg[NZC_BANK_FRAME];
    uint32_t step = (uint32_t)llround(c->sps / 2.0 * (double)(1u << 30));
    uint64_t uw[2];
    uint64_t pw[2];
    const loop_setting_t *loop = &loop_settings[c->modulation == NZC_MOD_BPSK    ? 0
                                                : c->modulation == NZC_MOD_OQPSK ? 2
                                                : c->modulation == NZC_MOD_8PSK  ? 3
                                                                                 : 1];

    memset(&c->ctx, 0, sizeof(c->ctx));
    rrc_taps(c, coef);

    /* mf: modulation, agc, taps */
    mf[0] = (uint64_t)c->modulation;
    mf[1] = (uint64_t)0x04000000u | ((uint64_t)1024 << 32) | ((uint64_t)4 << 48) | ((uint64_t)3 << 52) |
            ((uint64_t)1 << 56);
    for (int k = 0; k < 20; k++) mf[2 + k / 4] |= (uint64_t)(uint16_t)coef[k] << (16 * (k % 4));
    mf[7] = (uint16_t)coef[20];

    /* timing: step, kp, ki, shifts, lock, tracking shifts */
    timing[0] = (uint64_t)step | ((uint64_t)16000 << 32) | ((uint64_t)4 << 48);
    timing[1] = (uint64_t)0 | ((uint64_t)0 << 8) | ((uint64_t)5 << 16) | ((uint64_t)6 << 20) | ((uint64_t)1 << 24) |
                ((uint64_t)2 << 25) | ((uint64_t)1 << 28);

    /* equalizer: cma from the centre tap, divergence on a tap energy of four, dd updates with
       |e.re| + |e.im| >= 4096 held */
    c->ctx.cfg[NZC_BANK_EQ][0] = (uint64_t)0x05000000u | ((uint64_t)15 << 32) | ((uint64_t)1 << 37) |
                                 ((uint64_t)2 << 38) | ((uint64_t)16 << 40) | ((uint64_t)1 << 45) | ((uint64_t)1 << 46) |
                                 ((uint64_t)32 << 48) | ((uint64_t)16 << 56);
    c->ctx.cfg[NZC_BANK_EQ][1] = (uint64_t)0x01000000u | ((uint64_t)0xffffffffu << 32);
    /* LEAK 10 pulls the centre tap's phase to the real axis */
    c->ctx.cfg[NZC_BANK_EQ][2] = 10;

    /* without CMA_EN, DD_EN and DIV_EN the taps stay at the centre tap, a delay of four samples */
    if (!eq_adapt) c->ctx.cfg[NZC_BANK_EQ][0] &= ~(((uint64_t)1 << 37) | ((uint64_t)1 << 45) | ((uint64_t)1 << 46));

    /* carrier: kp 6, ki 13, kf 9, pll on, lock 64 / 16, and the fll or the block estimate with BLK_MIN 48 */
    carrier[0] = 6 | (13 << 8) | (9 << 16) | (1 << 24) | ((uint64_t)64 << 32) | ((uint64_t)16 << 40);
    carrier[1] = 0;
    if (loop->block) {
        carrier[0] |= (1 << 26) | ((uint64_t)1 << 48);
        carrier[1] |= (uint64_t)48 << 55;
    } else {
        carrier[0] |= 1 << 25;
    }

    /* the variant turns the agc off, uses the loop shifts and NU_INIT instead of the fll, and other frame settings */
    if (c->variant & 1) {
        mf[1] = (uint64_t)0x04000000u | ((uint64_t)1536 << 32) | ((uint64_t)2 << 48) | ((uint64_t)1 << 52);
        timing[0] = (uint64_t)step | ((uint64_t)8000 << 32) | ((uint64_t)1000 << 48);
        timing[1] = (uint64_t)3 | ((uint64_t)5 << 8) | ((uint64_t)4 << 16) | ((uint64_t)7 << 20) | ((uint64_t)1 << 24);
        carrier[0] = 5 | (12 << 8) | (9 << 16) | (1 << 24) | ((uint64_t)40 << 32) | ((uint64_t)30 << 40);
        carrier[1] = (uint32_t)(int32_t)llround(c->offset_per_sample * 4294967296.0);
    }

    /* limits: agc steps of a whole gain toward a tiny target, timing loop pinned at +-lim, nu at its clamp */
    if (c->variant & 2) {
        mf[1] = (uint64_t)16 | ((uint64_t)40000 << 32) | ((uint64_t)0 << 48) | ((uint64_t)0 << 52) |
                ((uint64_t)1 << 56);
        timing[0] = (uint64_t)step | ((uint64_t)65535 << 32) | ((uint64_t)65535 << 48);
        timing[1] = (uint64_t)0 | ((uint64_t)1 << 8) | ((uint64_t)1 << 16) | ((uint64_t)15 << 20) | ((uint64_t)1 << 24);
    }
    if (c->variant & 4) {
        mf[1] = (uint64_t)0xfff00000u | ((uint64_t)60000 << 32) | ((uint64_t)1 << 48) | ((uint64_t)15 << 52) |
                ((uint64_t)1 << 56);
        carrier[0] = 0 | (0 << 8) | (0 << 16) | (1 << 24) | (1 << 25) | ((uint64_t)255 << 32) | ((uint64_t)0 << 40);
        carrier[1] = 0x7fff0000u;
    }

    /* block frequency estimate in place of the fll, with BLK_MIN 48 */
    if (c->variant & 8) {
        carrier[0] = 6 | (13 << 8) | (1 << 24) | (1 << 26) | ((uint64_t)64 << 32) | ((uint64_t)16 << 40) |
                     ((uint64_t)1 << 48);
        carrier[1] |= (uint64_t)48 << 55;
    }

    /* reference radius of the decision-directed error, read only in builds with the equalizer */
    carrier[1] |= (uint64_t)8000 << 32;

    /* DROP_THR 40: a window of 64 symbol centres with more than 24 bad payload symbols is low */
    carrier[1] |= (uint64_t)40 << 48;

    /* frame */
    known_word(c->uw, c->uw_length, uw);
    known_word(c->pilot_length ? c->pilot : "", c->pilot_length, pw);
    frame[0] = uw[0];
    frame[1] = uw[1];
    frame[2] = pw[0];
    frame[3] = (uint64_t)c->uw_length | ((uint64_t)c->payload_length << 8) | ((uint64_t)c->pilot_length << 25) |
               ((uint64_t)c->pilot_spacing << 32) | ((uint64_t)c->pilot_after_last << 45);
    frame[4] = (uint64_t)(c->uw_length - 8) | ((uint64_t)(c->uw_length / 2) << 8) |
               ((uint64_t)(c->pilot_length * 3 / 4) << 16) | ((uint64_t)3 << 24) | ((uint64_t)2 << 28) |
               ((uint64_t)2 << 32) | ((uint64_t)(uint16_t)loop->lock_snr << 48);
    /* the tuner, the matched filter, the equalizer's centre tap and the oqpsk realignment delay the stream
       (Timestamp, TS_OFFSET) */
    long ts_offset = -lround(tuner_delay(c->hb_count) + 20.0 + (has_eq ? 2.0 * c->sps : 0.0) +
                             (c->modulation == NZC_MOD_OQPSK ? c->sps : 0.0));
    frame[5] = (uint64_t)step | ((uint64_t)(uint16_t)(int16_t)ts_offset << 32);
    if (c->variant & 1) {
        frame[4] = (uint64_t)(c->uw_length * 3 / 4) | ((uint64_t)(c->uw_length / 4) << 8) |
                   ((uint64_t)(c->pilot_length / 2) << 16) | ((uint64_t)1 << 24) | ((uint64_t)0 << 28) |
                   ((uint64_t)5 << 32) | ((uint64_t)(uint16_t)(int16_t)(-3 * 256) << 48);
        frame[5] = (uint64_t)step | ((uint64_t)(uint16_t)(int16_t)7 << 32);
    }
    if (c->variant & 8) {
        frame[4] = (uint64_t)52 | ((uint64_t)40 << 8) | ((uint64_t)3 << 24) | ((uint64_t)2 << 28) | ((uint64_t)2 << 32) |
                   ((uint64_t)(uint16_t)(4 * 256) << 48);
    }
    if (c->variant & 4) {
        frame[4] = (uint64_t)1 | ((uint64_t)1 << 8) | ((uint64_t)1 << 16) | ((uint64_t)15 << 24) | ((uint64_t)7 << 28) |
                   ((uint64_t)15 << 32) | ((uint64_t)0x8000 << 48);
        frame[5] = (uint64_t)step | ((uint64_t)0x8000 << 32);
    }
}

static uint64_t read_hex(const char *text)
{
    return strtoull(text, NULL, 16);
}

/* run the tuner model over the adc beats to get each carrier's segment */
static int run_tuners(const char *beats_path)
{
    FILE *file = fopen(beats_path, "r");
    char line[64];
    nzc_tuner_t *tuner[CARRIERS];
    nzc_tuner_cfg_t cfg[CARRIERS];
    uint32_t room[CARRIERS];
    uint64_t cycle = 0;
    if (!file) return 0;
    for (int i = 0; i < carrier_count; i++) {
        tuner[i] = (nzc_tuner_t *)calloc(1, sizeof(nzc_tuner_t));
        nzc_model_tuner_reset(tuner[i]);
        memset(&cfg[i], 0, sizeof(cfg[i]));
        cfg[i].enable = 1;
        cfg[i].freq = carriers[i].nco_word;
        cfg[i].hb_count = carriers[i].hb_count;
        cfg[i].gain_shift = carriers[i].gain_shift;
        cfg[i].los_window_log2 = 4;
        room[i] = 1 << 16;
        carriers[i].sample = (nzc_cplx_t *)calloc(room[i], sizeof(nzc_cplx_t));
        carriers[i].count = 0;
    }
    while (fgets(line, sizeof(line), file)) {
        uint64_t word = read_hex(line);
        nzc_beat_t beat;
        memset(&beat, 0, sizeof(beat));
        beat.smp[0].re = (int16_t)(word & 0xffff);
        beat.smp[0].im = (int16_t)((word >> 16) & 0xffff);
        beat.smp[1].re = (int16_t)((word >> 32) & 0xffff);
        beat.smp[1].im = (int16_t)((word >> 48) & 0xffff);
        for (int i = 0; i < carrier_count; i++) {
            nzc_tsmp_t out;
            if (nzc_model_tuner(tuner[i], &cfg[i], cycle == 0, &beat, &out)) {
                carrier_t *c = &carriers[i];
                if (c->count == 0) c->base_ts = 2 * cycle;
                if (c->count == room[i]) {
                    room[i] *= 2;
                    c->sample = (nzc_cplx_t *)realloc(c->sample, room[i] * sizeof(nzc_cplx_t));
                }
                c->sample[c->count++] = out.smp;
            }
        }
        cycle++;
    }
    fclose(file);
    for (int i = 0; i < carrier_count; i++) free(tuner[i]);
    return 1;
}

int em_setup(const char *dir, const char *run, int gain0, int gain1, int max_jobs0, int max_jobs1, int variant,
             int trace_level)
{
    char path[1024];
    trace = trace_level;
    for (int i = 0; i < CARRIERS; i++) {
        free(carriers[i].shadow);
        for (int f = 0; f < carriers[i].frame_count; f++) free(carriers[i].frame_bits[f]);
    }
    memset(carriers, 0, sizeof(carriers));
    carrier_count = 0;
    snprintf(path, sizeof(path), "%s/%s.cfg", dir, run);
    if (!load_config(path)) {
        printf("engine_model: cannot read %s\n", path);
        return 0;
    }
    snprintf(path, sizeof(path), "%s/%s.taps", dir, run);
    if (!nzc_model_tuner_load_taps(path)) {
        printf("engine_model: cannot read %s\n", path);
        return 0;
    }
    carriers[0].gain_shift = gain0;
    carriers[1].gain_shift = gain1;
    for (int i = 0; i < carrier_count; i++) {
        carrier_t *c = &carriers[i];
        c->variant = (variant >> (4 * i)) & 15;
        if (!load_payload(c, dir, run)) {
            printf("engine_model: no payload length for carrier %d\n", i);
            return 0;
        }
        build_context(c);
        load_frames(c, dir, run);
        c->shadow_ctx = c->ctx;
        if (!c->shadow) c->shadow = (nzc_eng_job_out_t *)calloc(1, sizeof(nzc_eng_job_out_t));
        c->max_jobs = (uint32_t)(i == 0 ? max_jobs0 : max_jobs1);
        c->threshold =
            (uint32_t)ceil(520.0 * (double)nzc_ctx_timing_cfg_loop_unpack(c->ctx.cfg[NZC_BANK_TIMING][0]).step /
                           (double)(1u << 30)) +
            NZC_HISTORY + 3;
        c->next_number = NZC_HISTORY;
        c->next_resume = NZC_HISTORY;
        for (int j = 0; j < JOB_RING; j++) c->expected[j] = (nzc_eng_job_out_t *)calloc(1, sizeof(nzc_eng_job_out_t));
    }
    snprintf(path, sizeof(path), "%s/%s.beats.hex", dir, run);
    if (!run_tuners(path)) {
        printf("engine_model: cannot read %s\n", path);
        return 0;
    }
    for (int i = 0; i < carrier_count; i++)
        printf("engine_model: carrier %d k %d sps %.6f step %08x payload %d samples %u base_ts %llu\n", i,
               carriers[i].hb_count, carriers[i].sps,
               (uint32_t)nzc_ctx_timing_cfg_loop_unpack(carriers[i].ctx.cfg[NZC_BANK_TIMING][0]).step,
               carriers[i].payload_length, carriers[i].count, (unsigned long long)carriers[i].base_ts);
    return carrier_count;
}

void em_build(int build_has_eq, int adapt)
{
    has_eq = build_has_eq;
    eq_adapt = adapt;
    nzc_eng_build.has_eq = has_eq;
    nzc_eng_build.has_oqpsk = 1;
}

const char *em_getenv(const char *name)
{
    const char *value = getenv(name);
    return value ? value : "";
}

/* configuration word as the context store must hold it */
long long em_cfg_word(int carrier, int bank, int word)
{
    return (long long)carriers[carrier].ctx.cfg[bank][word];
}

void em_events(int disc_job, int reset_job, int los_job, int ovr_job, int close)
{
    events.disc_job = disc_job;
    events.reset_job = reset_job;
    events.los_job = los_job;
    events.ovr_job = ovr_job;
    events.close = close;
}

/* next job of a carrier: descriptor fields, and the model runs it */
int em_job(int carrier, int *seq, int *flags, int *resume, int *sample_number, long long *base_ts, int *hb_count)
{
    carrier_t *c = &carriers[carrier];
    nzc_job_t job;
    int data_job = 1;
    int disc = 0;
    if (carrier >= carrier_count) return 0;

    /* a discontinuity skips part of the stream and starts a new segment with b = 0 */
    if (carrier == 0 && (int)c->jobs == events.disc_job && c->jobs > 0) {
        c->seg_offset += c->next_number - NZC_HISTORY + 1500;
        c->seg_start = (uint16_t)((c->next_resume + 1600) & (NZC_BUF_SAMPLES - 1));
        c->next_number = NZC_HISTORY;
        c->next_resume = (uint16_t)((c->seg_start + NZC_HISTORY) & (NZC_BUF_SAMPLES - 1));
        disc = 1;
    }
    if (c->jobs >= c->max_jobs || c->seg_offset + c->next_number - NZC_HISTORY + c->threshold > c->count) {
        if (!events.close || c->close_sent) return 0;
        data_job = 0;
        c->close_sent = 1;
    }

    memset(&job, 0, sizeof(job));
    job.carrier = carrier;
    job.seq = (uint8_t)c->jobs;
    if (data_job) {
        job.flags.disc = c->jobs == 0 || disc;
        job.flags.epoch = c->jobs == 0;
        job.flags.ctx_reset = carrier == 0 && (int)c->jobs == events.reset_job;
        job.flags.los = carrier == 0 && (int)c->jobs == events.los_job;
        job.flags.ovr = carrier == 0 && (int)c->jobs == events.ovr_job;
        job.resume = c->next_resume;
        job.sample_number = c->next_number;
        job.base_ts = c->base_ts + ((uint64_t)c->seg_offset << (c->hb_count + 2));
        job.hb_count = c->hb_count;
    } else {
        job.flags.close = 1;
    }

    /* buffer image: the segment around the job's window, zero where nothing was written */
    for (int index = 0; index < NZC_BUF_SAMPLES; index++) {
        uint32_t offset = (uint32_t)((index - (job.resume - NZC_HISTORY)) & (NZC_BUF_SAMPLES - 1));
        uint32_t number = c->seg_offset + job.sample_number - NZC_HISTORY + offset;
        nzc_cplx_t zero = {0, 0};
        c->image[index] = (data_job && number < c->count) ? c->sample[number] : zero;
    }

    int slot = job.seq % JOB_RING;
    if (c->expected_valid[slot]) {
        char text[256];
        snprintf(text, sizeof(text), "carrier %d job %d: previous job %d in its slot never ended", carrier, job.seq,
                 c->expected_seq[slot]);
        fail_case(text);
    }
    nzc_model_engine_job(&c->ctx, &job, c->image, c->expected[slot]);
    for (int b = 0; b < NZC_CTX_BANKS; b++) model_sat[b] += c->expected[slot]->sat[b];
    ser_feed(c, &c->ser[0], c->expected[slot]->entry, c->expected[slot]->count);
    if (has_eq && eq_adapt) {
        nzc_eng_build.has_eq = 0;
        nzc_model_engine_job(&c->shadow_ctx, &job, c->image, c->shadow);
        nzc_eng_build.has_eq = 1;
        ser_feed(c, &c->ser[1], c->shadow->entry, c->shadow->count);
    }
    c->expected_valid[slot] = 1;
    c->expected_seq[slot] = job.seq;
    c->seen[slot] = 0;
    c->bad_entry[slot] = 0;
    c->bad_stage[slot][0] = 0;
    c->bad_stage[slot][1] = 0;
    c->jobs++;

    *seq = job.seq;
    *flags = (job.flags.close << 6) | (job.flags.disc << 5) | (job.flags.epoch << 4) | (job.flags.ctx_reset << 3) |
             (job.flags.overflow << 2) | (job.flags.ovr << 1) | job.flags.los;
    *resume = job.resume;
    *sample_number = (int)job.sample_number;
    *base_ts = (long long)job.base_ts;
    *hb_count = job.hb_count;
    if (trace)
        printf("engine_model: grant carrier %d seq %d resume %d sample %u model entries %d resume %d\n", carrier,
               job.seq, job.resume, job.sample_number, c->expected[slot]->count, c->expected[slot]->resume);
    return 1;
}

/* one 256-bit buffer word of the carrier's current image */
void em_buf_word(int carrier, int addr, svBitVecVal *data)
{
    carrier_t *c = &carriers[carrier];
    for (int j = 0; j < 8; j++) {
        nzc_cplx_t s = c->image[(addr * 8 + j) & (NZC_BUF_SAMPLES - 1)];
        data[j] = ((uint32_t)(uint16_t)s.re << 16) | (uint16_t)s.im;
    }
}

static const char *kind_name(int kind)
{
    static const char *names[4] = {"LLR", "REC_LO", "REC_HI", "JOB_END"};
    return names[kind & 3];
}

static void entry_text(char *text, size_t size, int kind, const uint32_t data[4])
{
    snprintf(text, size, "%s %07x%08x%08x%08x", kind_name(kind), data[3] & 0xffff, data[2], data[1], data[0]);
}

/* engine_buf_done: compare, and the next job resumes where the engine says */
int em_done(int carrier, int resume, int seq_hint)
{
    carrier_t *c = &carriers[carrier];
    int slot = (int)((c->jobs - 1) % JOB_RING);
    uint16_t expected = c->expected[slot]->resume;
    (void)seq_hint;
    c->next_number += (uint32_t)((resume - c->next_resume) & (NZC_BUF_SAMPLES - 1));
    c->next_resume = (uint16_t)resume;
    if (resume != expected) {
        char text[256];
        snprintf(text, sizeof(text), "unit nzc_timing carrier %d job %d: engine_buf_done resume expected %d seen %d",
                 carrier, c->expected_seq[slot], expected, resume);
        fail_case(text);
        return 1;
    }
    return 0;
}

int em_entry(int engine, int kind, int carrier, int seq, const svBitVecVal *data)
{
    char text[512], want[128], got[128];
    uint32_t seen_data[4];
    carrier_t *c;
    int slot;
    if (carrier >= carrier_count) {
        snprintf(text, sizeof(text), "engine %d: entry for carrier %d that has no jobs", engine, carrier);
        fail_case(text);
        return 1;
    }
    c = &carriers[carrier];
    slot = seq % JOB_RING;
    for (int w = 0; w < 4; w++) seen_data[w] = data[w];
    seen_data[3] &= 0xffff;
    if (!c->expected_valid[slot] || c->expected_seq[slot] != (uint8_t)seq) {
        snprintf(text, sizeof(text), "engine %d carrier %d: entry of job seq %d, which is not running", engine, carrier,
                 seq);
        fail_case(text);
        return 1;
    }
    nzc_eng_job_out_t *job = c->expected[slot];
    int at = c->seen[slot]++;
    entry_text(got, sizeof(got), kind, seen_data);
    if (at >= job->count) {
        snprintf(text, sizeof(text), "unit nzc_frame carrier %d job %d entry %d: expected none, seen %s", carrier, seq,
                 at, got);
        fail_case(text);
        return 1;
    }
    nzc_entry_t *e = &job->entry[at];
    entry_text(want, sizeof(want), e->kind, e->data);
    int bad = e->kind != kind || e->carrier != carrier || e->seq != (uint8_t)seq;
    for (int w = 0; w < 4; w++) bad |= (w == 3 ? (e->data[w] & 0xffff) : e->data[w]) != seen_data[w];
    if (bad && !c->bad_entry[slot]) {
        snprintf(text, sizeof(text),
                 "engine output carrier %d job %d (resume %d, sample %u) first differing entry %d of %d: expected %s "
                 "seen %s",
                 carrier, seq, job->token.job.resume, job->token.job.sample_number, at, job->count, want, got);
        fail_case(text);
    }
    if (bad) c->bad_entry[slot]++;
    if (kind == NZC_OUT_REC_LO) {
        uint16_t flags = (uint16_t)(seen_data[0] & 0xffff);
        int k = 0;
        while (k < c->flag_kinds && c->flag_value[k] != flags) k++;
        if (k == c->flag_kinds && k < 16) {
            c->flag_value[k] = flags;
            c->flag_kinds++;
        }
        if (k < 16) c->flag_count[k]++;
        c->records++;
    }
    if (kind == NZC_OUT_LLR) c->llr_entries++;
    if (kind == NZC_OUT_JOB_END) {
        if (at + 1 != job->count) {
            snprintf(text, sizeof(text), "unit nzc_frame carrier %d job %d: JOB_END after %d entries, expected %d",
                     carrier, seq, at + 1, job->count);
            fail_case(text);
            bad = 1;
        }
        if (c->bad_entry[slot] > 1) {
            snprintf(text, sizeof(text), "engine output carrier %d job %d: %d entries differ", carrier, seq,
                     c->bad_entry[slot]);
            fail_case(text);
        }
        c->expected_valid[slot] = 0;
        c->jobs_checked++;
        c->engine_jobs[engine & 1]++;
    }
    return bad;
}

/* stage stream sample k of a job: stage 0 is the output of nzc_timing, stage 1 the output of nzc_carrier */
int em_stage(int engine, int stage, int carrier, int seq, int k, int re, int im)
{
    static const char *unit[2] = {"nzc_eq or nzc_timing (carrier input)", "nzc_carrier (derotated output)"};
    char text[512];
    carrier_t *c;
    int slot;
    if (carrier >= carrier_count || k < 0 || k >= NZC_JOB_OUTPUTS) return 1;
    c = &carriers[carrier];
    slot = seq % JOB_RING;
    if (!c->expected_valid[slot] || c->expected_seq[slot] != (uint8_t)seq) return 0;
    nzc_eng_job_out_t *job = c->expected[slot];
    nzc_cplx_t want = stage == 0 ? job->eq[k] : job->symbols[k];
    c->stage_samples[stage & 1]++;
    if (want.re == (int16_t)re && want.im == (int16_t)im) return 0;
    if (!c->bad_stage[slot][stage & 1]++) {
        snprintf(text, sizeof(text),
                 "unit %s engine %d carrier %d job %d (resume %d, sample %u) first differing sample %d: expected "
                 "(%d, %d) seen (%d, %d)",
                 unit[stage & 1], engine, carrier, seq, job->token.job.resume, job->token.job.sample_number, k,
                 want.re, want.im, (int16_t)re, (int16_t)im);
        fail_case(text);
    }
    return 1;
}

/* a release must follow every entry of the carrier's job */
int em_release(int engine, int carrier)
{
    char text[256];
    if (carrier >= carrier_count) return 0;
    carrier_t *c = &carriers[carrier];
    for (int j = 0; j < JOB_RING; j++) {
        if (c->expected_valid[j]) {
            snprintf(text, sizeof(text),
                     "engine %d released carrier %d before the JOB_END of its job %d (%d of %d entries sent)", engine,
                     carrier, c->expected_seq[j], c->seen[j], c->expected[j]->count);
            fail_case(text);
            return 1;
        }
    }
    return 0;
}

int em_status(int carrier, int lock, int evt, int snr)
{
    carrier_t *c = &carriers[carrier];
    char text[256];
    int slot = c->status_next % JOB_RING;
    nzc_eng_status_t *s = &c->expected[slot]->status;
    int want_lock = (s->timing_lock << 2) | (s->carrier_lock << 1) | s->frame_lock;
    int want_evt = (s->slip << 5) | (s->timing_unlock << 4) | (s->frame_loss << 3) | (s->eq_reset << 2) |
                   (s->ctx_error << 1) | s->los;
    if (c->frame_locked && s->frame_loss) c->frame_losses++;
    c->frame_locked |= s->frame_lock;
    c->status_next++;
    c->status_count++;
    if (trace)
        printf("engine_model: status carrier %d job %d snr expected %04x seen %04x\n", carrier,
               c->expected[slot]->token.job.seq, s->snr, snr & 0xffff);
    if (want_lock != lock || want_evt != evt || s->snr != (uint16_t)snr) {
        snprintf(text, sizeof(text),
                 "unit nzc_frame carrier %d job %d status: expected lock %x evt %02x snr %04x seen lock %x evt %02x "
                 "snr %04x",
                 carrier, c->expected[slot]->token.job.seq, want_lock, want_evt, s->snr, lock, evt, snr & 0xffff);
        fail_case(text);
        return 1;
    }
    return 0;
}

/* top-level mode: the descriptor, buffer words, stage samples and entries are taken at the engine ports of
   nzc_top, and the model runs the job when its JOB_END arrives */
void em_top_job(int carrier, int seq, int flags, int resume, int sample_number, long long base_ts, int hb_count)
{
    carrier_t *c;
    if (carrier >= carrier_count) return;
    c = &carriers[carrier];
    memset(&c->top_job, 0, sizeof(c->top_job));
    c->top_job.carrier = carrier;
    c->top_job.seq = (uint8_t)seq;
    c->top_job.flags.close = (flags >> 6) & 1;
    c->top_job.flags.disc = (flags >> 5) & 1;
    c->top_job.flags.epoch = (flags >> 4) & 1;
    c->top_job.flags.ctx_reset = (flags >> 3) & 1;
    c->top_job.flags.overflow = (flags >> 2) & 1;
    c->top_job.flags.ovr = (flags >> 1) & 1;
    c->top_job.flags.los = flags & 1;
    c->top_job.resume = (uint16_t)resume;
    c->top_job.sample_number = (uint32_t)sample_number;
    c->top_job.base_ts = (uint64_t)base_ts;
    c->top_job.hb_count = hb_count;
    c->top_job_valid = 1;
    c->top_entries = 0;
    c->top_resume = -1;
    c->top_stage_count[0] = c->top_stage_count[1] = 0;
}

void em_top_word(int carrier, int addr, const svBitVecVal *data)
{
    if (carrier >= carrier_count) return;
    for (int j = 0; j < 8; j++) {
        nzc_cplx_t s;
        s.re = (int16_t)(data[j] >> 16);
        s.im = (int16_t)(data[j] & 0xffff);
        carriers[carrier].image[(addr * 8 + j) & (NZC_BUF_SAMPLES - 1)] = s;
    }
}

void em_top_done(int carrier, int resume)
{
    if (carrier < carrier_count) carriers[carrier].top_resume = resume;
}

void em_top_stage(int stage, int carrier, int k, int re, int im)
{
    carrier_t *c;
    if (carrier >= carrier_count || k < 0 || k >= NZC_JOB_OUTPUTS) return;
    c = &carriers[carrier];
    c->top_stage[stage & 1][k].re = (int16_t)re;
    c->top_stage[stage & 1][k].im = (int16_t)im;
    if (k + 1 > c->top_stage_count[stage & 1]) c->top_stage_count[stage & 1] = k + 1;
}

int em_top_entry(int engine, int kind, int carrier, int seq, const svBitVecVal *data)
{
    carrier_t *c;
    char text[256];
    int bad = 0;
    if (carrier >= carrier_count) {
        snprintf(text, sizeof(text), "engine %d: entry for carrier %d, which is not configured", engine, carrier);
        fail_case(text);
        return 1;
    }
    c = &carriers[carrier];
    if (c->top_entries < NZC_JOB_OUT_MAX + 8) {
        nzc_entry_t *e = &c->top_entry[c->top_entries++];
        e->kind = kind;
        e->carrier = carrier;
        e->seq = (uint8_t)seq;
        for (int w = 0; w < 4; w++) e->data[w] = data[w];
    }
    c->top_engine = engine;
    if (kind != NZC_OUT_JOB_END) return 0;

    if (!c->top_job_valid || c->top_job.seq != (uint8_t)seq) {
        snprintf(text, sizeof(text), "engine %d carrier %d: JOB_END of job %d without its descriptor", engine, carrier,
                 seq);
        fail_case(text);
        return 1;
    }
    int slot = seq % JOB_RING;
    nzc_model_engine_job(&c->ctx, &c->top_job, c->image, c->expected[slot]);
    for (int b = 0; b < NZC_CTX_BANKS; b++) model_sat[b] += c->expected[slot]->sat[b];
    c->expected_valid[slot] = 1;
    c->expected_seq[slot] = (uint8_t)seq;
    c->seen[slot] = 0;
    c->bad_entry[slot] = 0;
    c->bad_stage[slot][0] = c->bad_stage[slot][1] = 0;
    c->jobs++;
    c->top_job_valid = 0;

    if (c->top_resume < 0 || c->top_resume != c->expected[slot]->resume) {
        snprintf(text, sizeof(text), "unit nzc_timing carrier %d job %d: engine_buf_done resume expected %d seen %d",
                 carrier, seq, c->expected[slot]->resume, c->top_resume);
        fail_case(text);
        bad = 1;
    }
    for (int stage = 0; stage < 2; stage++) {
        if (!c->top_job.flags.close && c->top_stage_count[stage] != NZC_JOB_OUTPUTS) {
            snprintf(text, sizeof(text), "carrier %d job %d: %d samples seen at stage %d, expected %d", carrier, seq,
                     c->top_stage_count[stage], stage, NZC_JOB_OUTPUTS);
            fail_case(text);
            bad = 1;
        }
        for (int k = 0; k < c->top_stage_count[stage]; k++)
            bad |= em_stage(engine, stage, carrier, seq, k, c->top_stage[stage][k].re, c->top_stage[stage][k].im);
    }
    for (int i = 0; i < c->top_entries; i++) {
        nzc_entry_t *e = &c->top_entry[i];
        svBitVecVal words[4];
        for (int w = 0; w < 4; w++) words[w] = e->data[w];
        bad |= em_entry(engine, e->kind, carrier, e->seq, words);
    }
    c->top_entries = 0;
    return bad;
}

/* saturation totals of the run; the mf count depends on how far the filter ran ahead, so it is only printed */
int em_sat(int bank, long long seen)
{
    static const char *unit[NZC_CTX_BANKS] = {"nzc_mf", "nzc_timing", "nzc_eq", "nzc_carrier", "nzc_frame"};
    char text[256];
    printf("engine_model: saturations %s model %llu seen %lld\n", unit[bank], (unsigned long long)model_sat[bank], seen);
    if (bank == NZC_BANK_MF || (long long)model_sat[bank] == seen) return 0;
    snprintf(text, sizeof(text), "unit %s: %llu saturations in the run expected, %lld counted on engine_regs_sat",
             unit[bank], (unsigned long long)model_sat[bank], seen);
    fail_case(text);
    return 1;
}

int em_finish(void)
{
    for (int i = 0; i < carrier_count; i++) {
        carrier_t *c = &carriers[i];
        printf("engine_model: carrier %d jobs %u checked %u (engine 0 %u, engine 1 %u) status %u records %u llr "
               "entries %u timing samples %u carrier samples %u\n",
               i, c->jobs, c->jobs_checked, c->engine_jobs[0], c->engine_jobs[1], c->status_count, c->records,
               c->llr_entries, c->stage_samples[0], c->stage_samples[1]);
        for (int path = 0; path < (has_eq && eq_adapt ? 2 : 1); path++) {
            const ser_t *ser = &c->ser[path];
            printf("engine_model: carrier %d %s: symbol error rate %.6f (%llu of %llu symbols in %u frames, %u "
                   "frames unmatched)\n",
                   i, path == 0 ? (has_eq && eq_adapt ? "with the equalizer" : "this build") : "without the equalizer (model)",
                   ser->symbols ? (double)ser->symbol_errors / (double)ser->symbols : 1.0,
                   (unsigned long long)ser->symbol_errors, (unsigned long long)ser->symbols, ser->frames,
                   ser->unmatched);
        }
        for (int k = 0; k < c->flag_kinds; k++)
            printf("engine_model: carrier %d records with flags %03x: %u\n", i, c->flag_value[k], c->flag_count[k]);
        if (c->top_job_valid) {
            char text[128];
            snprintf(text, sizeof(text), "carrier %d job %d reached an engine and never sent JOB_END", i,
                     c->top_job.seq);
            fail_case(text);
        }
        for (int j = 0; j < JOB_RING; j++) {
            if (c->expected_valid[j]) {
                char text[128];
                snprintf(text, sizeof(text), "carrier %d job %d never sent JOB_END", i, c->expected_seq[j]);
                fail_case(text);
            }
        }
    }
    printf("engine_model: %u mismatches\n", errors);
    return (int)errors;
}

/* a clean channel: from the first error-free unflagged frame on, no record flagged SLIP, no wrong symbol in
   an unflagged frame, and at least min_frames unflagged frames */
int em_clean(int min_frames)
{
    int failures = 0;
    for (int i = 0; i < carrier_count; i++) {
        const ser_t *ser = &carriers[i].ser[0];
        printf("engine_model: carrier %d clean check: %u unflagged frames from the first error-free one, %llu wrong "
               "symbols in them, %u records flagged SLIP, stamps within %.2f symbol periods\n",
               i, ser->clean_frames, (unsigned long long)ser->clean_errors, ser->late_slips, ser->stamp_error);
        if (ser->late_slips != 0 || ser->clean_errors != 0 || ser->clean_frames < (uint32_t)min_frames) failures++;
    }
    return failures;
}

/* channel events: no unflagged frame with wrong symbols, at most one frame lost per phase step between the first
   and the last frame with a record, and no return to the search once the frame was locked */
int em_steps(void)
{
    int failures = 0;
    for (int i = 0; i < carrier_count; i++) {
        const carrier_t *c = &carriers[i];
        const ser_t *ser = &c->ser[0];
        int first = -1, last = -1, lost = 0;
        for (int f = 0; f < c->frame_count; f++) {
            if (!ser->matched[f]) continue;
            if (first < 0) first = f;
            last = f;
        }
        for (int f = first; f >= 0 && f <= last; f++) lost += !ser->matched[f];
        printf("engine_model: carrier %d steps check: %d phase steps, frames %d to %d matched, %d lost, %u unflagged "
               "with wrong symbols, %u frame losses after the first frame lock\n",
               i, c->phase_steps, first, last, lost, ser->unflagged_wrong, c->frame_losses);
        if (ser->unflagged_wrong != 0 || lost > c->phase_steps || c->frame_losses != 0) failures++;
    }
    return failures;
}

/* the equalizer must lower the symbol error rate of carrier c against the same run without it */
int em_ser_better(int c)
{
    const ser_t *with = &carriers[c].ser[0];
    const ser_t *without = &carriers[c].ser[1];
    double rate_with, rate_without;
    if (!has_eq || c >= carrier_count || with->symbols == 0) return 0;
    rate_with = (double)with->symbol_errors / (double)with->symbols;
    rate_without = without->symbols ? (double)without->symbol_errors / (double)without->symbols : 1.0;
    return rate_with < rate_without;
}

#ifdef __cplusplus
}
#endif

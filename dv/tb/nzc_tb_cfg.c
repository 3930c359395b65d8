#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../../include/nzc_regs.h"
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

#ifndef M_PI
#define M_PI 3.14159265358979323846
#endif

#define CFG_CARRIERS 16
#define CFG_BANKS 5
#define CFG_WORDS 16
#define MF_HALF 20
#define LOS_TAPS 23
#define LOS_COEFS 12
#define LOS_REGS 6

/* equalizer and reference radius fields, which the register header does not list */
#define EQ_CMA_R2_SHIFT 0
#define EQ_MU_CMA_SHIFT 32
#define EQ_CMA_EN_SHIFT 37
#define EQ_MU_DD_SHIFT 40
#define EQ_DD_EN_SHIFT 45
#define EQ_DIV_EN_SHIFT 46
#define EQ_DD_GATE_SHIFT 38
#define EQ_DD_ON_SHIFT 48
#define EQ_DD_OFF_SHIFT 56
#define EQ_TAP_LIMIT_SHIFT 0
#define EQ_ERR_LIMIT_SHIFT 32
#define EQ_LEAK_SHIFT 0
#define CARRIER_REF_WORD 1
#define CARRIER_REF_SHIFT 32
#define CARRIER_REF_WIDTH 15

/* loop and agc settings a scenario may choose, with the values used otherwise; settings_modulation replaces
   the loop values that differ by modulation */
enum {
    AGC_ENABLE,
    AGC_STEP_SHIFT,
    TIMING_KP,
    TIMING_KI,
    TIMING_KP_SHIFT,
    TIMING_KI_SHIFT,
    CARRIER_KP,
    CARRIER_KI,
    CARRIER_KF,
    CARRIER_LOCK_ON,
    CARRIER_LOCK_OFF,
    LLR_FRAC,
    CARRIER_FLL_EN,
    CARRIER_BLK_EN,
    CARRIER_KB,
    FRAME_SEARCH_THR,
    FRAME_CHECK_THR,
    TIMING_LOCK_SHIFT,
    CARRIER_REF,
    EQ_CMA_EN,
    EQ_DD_EN,
    EQ_MU_CMA,
    EQ_MU_DD,
    TIMING_KP_TRACK,
    TIMING_KI_TRACK,
    CARRIER_BLK_MIN,
    EQ_DD_GATE,
    CARRIER_DROP_THR,
    EQ_LEAK,
    FRAME_LOCK_SNR,
    EQ_TAP_LIMIT,
    EQ_ERR_LIMIT,
    TIMING_UNLOCK_SHIFT,
    AGC_INIT_GAIN,
    SETTINGS
};

static const struct {
    const char *name;
    int value;
} settings[SETTINGS] = {
    {"cfg_agc_enable", 1},   {"cfg_agc_step_shift", 4}, {"cfg_timing_kp", 16000}, {"cfg_timing_ki", 4},
    {"cfg_timing_kp_shift", 0}, {"cfg_timing_ki_shift", 0}, {"cfg_carrier_kp", 6},  {"cfg_carrier_ki", 13},
    {"cfg_carrier_kf", 9},   {"cfg_carrier_lock_on", 64}, {"cfg_carrier_lock_off", 16}, {"cfg_llr_frac", 2},
    {"cfg_carrier_fll_en", 0}, {"cfg_carrier_blk_en", 1}, {"cfg_carrier_kb", 1},
    /* negative: from the unique word length */
    {"cfg_search_thr", -1},  {"cfg_check_thr", -1}, {"cfg_timing_lock_shift", 5},
    /* the amplitude of the agc target of 2^26 */
    {"cfg_carrier_ref", 8000},
    {"cfg_eq_cma_en", 1},    {"cfg_eq_dd_en", 1},    {"cfg_eq_mu_cma", 15},  {"cfg_eq_mu_dd", 16},
    /* extra shifts of the timing gains once timing lock is held */
    {"cfg_timing_kp_track", 2}, {"cfg_timing_ki_track", 1},
    {"cfg_carrier_blk_min", 48},
    /* decision-directed updates of |e.re| + |e.im| >= 4096, half the reference, leave the taps */
    {"cfg_eq_dd_gate", 2},
    /* a window of 64 symbol centres with more than 24 bad payload symbols is low */
    {"cfg_carrier_drop_thr", 40},
    /* pulls the centre tap's phase to the real axis, 2^-10 an update */
    {"cfg_eq_leak", 10},
    /* carrier lock of the status from an snr of 4 db, in 2^-8 db */
    {"cfg_lock_snr", 4 * 256},
    /* divergence bounds; -1 is read as 0xffffffff, so the error power alone never fires */
    {"cfg_eq_tap_limit", 0x01000000}, {"cfg_eq_err_limit", -1},
    {"cfg_timing_unlock_shift", 6},
    /* uq6.10, 1.0 */
    {"cfg_agc_init_gain", 1024},
};

/* the recommended settings that differ by modulation, in the order bpsk, qpsk, oqpsk, 8psk (Symbol engine, Loop
   settings) */
static const struct {
    int setting;
    int value[4];
} settings_modulation[] = {
    {CARRIER_FLL_EN, {0, 0, 0, 0}},
    {CARRIER_BLK_EN, {1, 1, 1, 1}},
    {CARRIER_KB, {1, 1, 1, 1}},
    {CARRIER_BLK_MIN, {48, 48, 48, 48}},
    /* about 4 db below the es/n0 of a 1e-2 symbol error rate, because the snr estimate lags the pull-in. oqpsk
       is not served that low and takes 12 db, which flags the frames after a quarter step */
    {FRAME_LOCK_SNR, {0, 4 * 256, 12 * 256, 9 * 256}},
};

typedef struct {
    int present;
    int modulation;
    int hb_count;
    double sps;
    double rolloff;
    int uw_length;
    char uw[256];
    int pilot_length;
    int pilot_spacing;
    char pilot[256];
    int payload_length;
    int pilot_after_last;
    int setting[SETTINGS];
    int given[SETTINGS];
    uint64_t word[CFG_BANKS][CFG_WORDS];
    int16_t los_coef[LOS_COEFS];
} cfg_carrier_t;

static cfg_carrier_t cfg[CFG_CARRIERS];
static int build_has_eq;

static int modulation_code(const char *name)
{
    if (!strcmp(name, "bpsk"))
        return 0;
    if (!strcmp(name, "qpsk"))
        return 1;
    if (!strcmp(name, "oqpsk"))
        return 2;
    return 3;
}

static uint64_t field(uint64_t value, unsigned shift, unsigned width)
{
    uint64_t mask = width >= 64 ? ~UINT64_C(0) : (UINT64_C(1) << width) - 1;
    return (value & mask) << shift;
}

/* root raised cosine at the tuner rate, 41 taps, unit dc gain, Q1.15 */
static void rrc_coefficients(double sps, double beta, int16_t coef[MF_HALF + 1])
{
    double h[2 * MF_HALF + 1];
    double sum = 0.0;
    for (int j = -MF_HALF; j <= MF_HALF; j++) {
        double t = j / sps;
        double value;
        if (j == 0)
            value = 1.0 - beta + 4.0 * beta / M_PI;
        else if (fabs(fabs(4.0 * beta * t) - 1.0) < 1e-9)
            value = beta / sqrt(2.0) *
                    ((1.0 + 2.0 / M_PI) * sin(M_PI / (4.0 * beta)) + (1.0 - 2.0 / M_PI) * cos(M_PI / (4.0 * beta)));
        else
            value = (sin(M_PI * t * (1.0 - beta)) + 4.0 * beta * t * cos(M_PI * t * (1.0 + beta))) /
                    (M_PI * t * (1.0 - 16.0 * beta * beta * t * t));
        h[j + MF_HALF] = value;
        sum += value;
    }
    for (int j = 0; j <= MF_HALF; j++) {
        long value = lround(32768.0 * h[j] / sum);
        if (value > 32767)
            value = 32767;
        if (value < -32768)
            value = -32768;
        coef[j] = (int16_t)value;
    }
}

/* zeroth-order modified bessel function of the first kind, by its power series */
static double bessel_i0(double x)
{
    double term = 1.0;
    double sum = 1.0;
    for (int k = 1; k < 50; k++) {
        term *= (x / (2.0 * k)) * (x / (2.0 * k));
        sum += term;
    }
    return sum;
}

/* loss-of-signal filter, kaiser-windowed sinc cut at (1 - a) / (2 s), unit dc gain, Q2.14 */
static void los_coefficients(double sps, double rolloff, int16_t coef[LOS_COEFS])
{
    double h[LOS_TAPS];
    double cutoff = (1.0 - rolloff) / (2.0 * sps);
    double centre = (LOS_TAPS - 1) / 2.0;
    double sum = 0.0;
    for (int t = 0; t < LOS_TAPS; t++) {
        double x = 2.0 * cutoff * (t - centre);
        double sinc = x == 0.0 ? 1.0 : sin(M_PI * x) / (M_PI * x);
        double ratio = (t - centre) / centre;
        double window = bessel_i0(6.0 * sqrt(1.0 - ratio * ratio)) / bessel_i0(6.0);
        h[t] = 2.0 * cutoff * sinc * window;
        sum += h[t];
    }
    for (int t = 0; t < LOS_COEFS; t++)
        coef[t] = (int16_t)lround(16384.0 * h[t] / sum);
}

/* bit j of a known word is the symbol j places before the word's last symbol */
static void known_word(const char *bits, int length, uint64_t word[2])
{
    word[0] = 0;
    word[1] = 0;
    for (int j = 0; j < length && j < 128; j++) {
        if (bits[length - 1 - j] == '1')
            word[j / 64] |= UINT64_C(1) << (j % 64);
    }
}

/* constant delays from the input to the frame stage, in filtered samples (Frame stage, Timestamp) */
static double stamp_delay(const cfg_carrier_t *c)
{
    static const int latency[8] = {25, 35, 47, 55, 71, 103, 167, 295};
    int k = c->hb_count < 1 ? 1 : c->hb_count > 8 ? 8 : c->hb_count;
    double tuner = (2.0 * latency[k - 1] - 1.0 + 11.5 + 44.0 * ((1 << k) - 1)) / (double)(1 << (k + 2));
    double delay = tuner + 20.0;

    if (build_has_eq)
        delay += 2.0 * c->sps;

    /* the realigned oqpsk symbol takes its i rail two positions back */
    if (c->modulation == modulation_code("oqpsk"))
        delay += c->sps;
    return delay;
}

static void build(cfg_carrier_t *c)
{
    int16_t coef[MF_HALF + 1];
    uint64_t *mf = c->word[NZC_CTX_BANK_MF];
    uint64_t *timing = c->word[NZC_CTX_BANK_TIMING];
    uint64_t *carrier = c->word[NZC_CTX_BANK_CARRIER];
    uint64_t *frame = c->word[NZC_CTX_BANK_FRAME];
    uint64_t step = (uint64_t)llround(c->sps / 2.0 * 1073741824.0);
    uint64_t uw[2];
    uint64_t pw[2];
    long ts_offset = -lround(stamp_delay(c));

    memset(c->word, 0, sizeof(c->word));

    /* matched filter and agc */
    rrc_coefficients(c->sps, c->rolloff, coef);
    mf[NZC_CTX_MF_MODULATION_WORD] |= field((uint64_t)c->modulation, NZC_CTX_MF_MODULATION_SHIFT, NZC_CTX_MF_MODULATION_WIDTH);
    mf[NZC_CTX_MF_AGC_TARGET_WORD] |= field(UINT64_C(1) << 26, NZC_CTX_MF_AGC_TARGET_SHIFT, NZC_CTX_MF_AGC_TARGET_WIDTH);
    mf[NZC_CTX_MF_AGC_INIT_GAIN_WORD] |= field((uint64_t)c->setting[AGC_INIT_GAIN], NZC_CTX_MF_AGC_INIT_GAIN_SHIFT, NZC_CTX_MF_AGC_INIT_GAIN_WIDTH);
    mf[NZC_CTX_MF_AGC_STEP_SHIFT_WORD] |= field((uint64_t)c->setting[AGC_STEP_SHIFT], NZC_CTX_MF_AGC_STEP_SHIFT_SHIFT, NZC_CTX_MF_AGC_STEP_SHIFT_WIDTH);
    mf[NZC_CTX_MF_AGC_TOL_SHIFT_WORD] |= field(3, NZC_CTX_MF_AGC_TOL_SHIFT_SHIFT, NZC_CTX_MF_AGC_TOL_SHIFT_WIDTH);
    mf[NZC_CTX_MF_AGC_ENABLE_WORD] |= field((uint64_t)c->setting[AGC_ENABLE], NZC_CTX_MF_AGC_ENABLE_SHIFT, NZC_CTX_MF_AGC_ENABLE_WIDTH);
    for (int k = 0; k < MF_HALF; k++)
        mf[NZC_CTX_MF_COEF_WORD + k / 4] |= field((uint16_t)coef[k], 16 * (k % 4), 16);
    mf[NZC_CTX_MF_COEF_CENTRE_WORD] |= field((uint16_t)coef[MF_HALF], NZC_CTX_MF_COEF_CENTRE_SHIFT, NZC_CTX_MF_COEF_CENTRE_WIDTH);

    /* timing loop */
    timing[NZC_CTX_TIMING_STEP_WORD] |= field(step, NZC_CTX_TIMING_STEP_SHIFT, NZC_CTX_TIMING_STEP_WIDTH);
    timing[NZC_CTX_TIMING_KP_WORD] |= field((uint64_t)c->setting[TIMING_KP], NZC_CTX_TIMING_KP_SHIFT, NZC_CTX_TIMING_KP_WIDTH);
    timing[NZC_CTX_TIMING_KI_WORD] |= field((uint64_t)c->setting[TIMING_KI], NZC_CTX_TIMING_KI_SHIFT, NZC_CTX_TIMING_KI_WIDTH);
    timing[NZC_CTX_TIMING_KP_SHIFT_WORD] |=
        field((uint64_t)c->setting[TIMING_KP_SHIFT], NZC_CTX_TIMING_KP_SHIFT_SHIFT, NZC_CTX_TIMING_KP_SHIFT_WIDTH);
    timing[NZC_CTX_TIMING_KI_SHIFT_WORD] |=
        field((uint64_t)c->setting[TIMING_KI_SHIFT], NZC_CTX_TIMING_KI_SHIFT_SHIFT, NZC_CTX_TIMING_KI_SHIFT_WIDTH);
    timing[NZC_CTX_TIMING_LOCK_SHIFT_WORD] |=
        field((uint64_t)c->setting[TIMING_LOCK_SHIFT], NZC_CTX_TIMING_LOCK_SHIFT_SHIFT, NZC_CTX_TIMING_LOCK_SHIFT_WIDTH);
    timing[NZC_CTX_TIMING_UNLOCK_SHIFT_WORD] |=
        field((uint64_t)c->setting[TIMING_UNLOCK_SHIFT], NZC_CTX_TIMING_UNLOCK_SHIFT_SHIFT, NZC_CTX_TIMING_UNLOCK_SHIFT_WIDTH);
    timing[NZC_CTX_TIMING_LOOP_ENABLE_WORD] |= field(1, NZC_CTX_TIMING_LOOP_ENABLE_SHIFT, NZC_CTX_TIMING_LOOP_ENABLE_WIDTH);
    timing[NZC_CTX_TIMING_KP_TRACK_WORD] |=
        field((uint64_t)c->setting[TIMING_KP_TRACK], NZC_CTX_TIMING_KP_TRACK_SHIFT, NZC_CTX_TIMING_KP_TRACK_WIDTH);
    timing[NZC_CTX_TIMING_KI_TRACK_WORD] |=
        field((uint64_t)c->setting[TIMING_KI_TRACK], NZC_CTX_TIMING_KI_TRACK_SHIFT, NZC_CTX_TIMING_KI_TRACK_WIDTH);

    /* carrier loops */
    carrier[NZC_CTX_CARRIER_KP_WORD] |= field((uint64_t)c->setting[CARRIER_KP], NZC_CTX_CARRIER_KP_SHIFT, NZC_CTX_CARRIER_KP_WIDTH);
    carrier[NZC_CTX_CARRIER_KI_WORD] |= field((uint64_t)c->setting[CARRIER_KI], NZC_CTX_CARRIER_KI_SHIFT, NZC_CTX_CARRIER_KI_WIDTH);
    carrier[NZC_CTX_CARRIER_KF_WORD] |= field((uint64_t)c->setting[CARRIER_KF], NZC_CTX_CARRIER_KF_SHIFT, NZC_CTX_CARRIER_KF_WIDTH);
    carrier[NZC_CTX_CARRIER_PLL_EN_WORD] |= field(1, NZC_CTX_CARRIER_PLL_EN_SHIFT, NZC_CTX_CARRIER_PLL_EN_WIDTH);
    carrier[NZC_CTX_CARRIER_FLL_EN_WORD] |=
        field((uint64_t)c->setting[CARRIER_FLL_EN], NZC_CTX_CARRIER_FLL_EN_SHIFT, NZC_CTX_CARRIER_FLL_EN_WIDTH);
    carrier[NZC_CTX_CARRIER_BLK_EN_WORD] |=
        field((uint64_t)c->setting[CARRIER_BLK_EN], NZC_CTX_CARRIER_BLK_EN_SHIFT, NZC_CTX_CARRIER_BLK_EN_WIDTH);
    carrier[NZC_CTX_CARRIER_KB_WORD] |= field((uint64_t)c->setting[CARRIER_KB], NZC_CTX_CARRIER_KB_SHIFT, NZC_CTX_CARRIER_KB_WIDTH);
    carrier[NZC_CTX_CARRIER_BLK_MIN_WORD] |=
        field((uint64_t)c->setting[CARRIER_BLK_MIN], NZC_CTX_CARRIER_BLK_MIN_SHIFT, NZC_CTX_CARRIER_BLK_MIN_WIDTH);
    carrier[NZC_CTX_CARRIER_LOCK_ON_WORD] |= field((uint64_t)c->setting[CARRIER_LOCK_ON], NZC_CTX_CARRIER_LOCK_ON_SHIFT, NZC_CTX_CARRIER_LOCK_ON_WIDTH);
    carrier[NZC_CTX_CARRIER_LOCK_OFF_WORD] |= field((uint64_t)c->setting[CARRIER_LOCK_OFF], NZC_CTX_CARRIER_LOCK_OFF_SHIFT, NZC_CTX_CARRIER_LOCK_OFF_WIDTH);
    carrier[NZC_CTX_CARRIER_DROP_THR_WORD] |=
        field((uint64_t)c->setting[CARRIER_DROP_THR], NZC_CTX_CARRIER_DROP_THR_SHIFT, NZC_CTX_CARRIER_DROP_THR_WIDTH);

    /* equalizer, cma from the centre tap with divergence checks */
    c->word[NZC_CTX_BANK_EQ][0] = field(0x05000000u, EQ_CMA_R2_SHIFT, 32) |
                                  field((uint64_t)c->setting[EQ_MU_CMA], EQ_MU_CMA_SHIFT, 5) |
                                  field((uint64_t)c->setting[EQ_CMA_EN], EQ_CMA_EN_SHIFT, 1) |
                                  field((uint64_t)c->setting[EQ_MU_DD], EQ_MU_DD_SHIFT, 5) |
                                  field((uint64_t)c->setting[EQ_DD_EN], EQ_DD_EN_SHIFT, 1) | field(1, EQ_DIV_EN_SHIFT, 1) |
                                  field((uint64_t)c->setting[EQ_DD_GATE], EQ_DD_GATE_SHIFT, 2) |
                                  field(32, EQ_DD_ON_SHIFT, 8) | field(16, EQ_DD_OFF_SHIFT, 8);
    c->word[NZC_CTX_BANK_EQ][1] = field((uint32_t)c->setting[EQ_TAP_LIMIT], EQ_TAP_LIMIT_SHIFT, 32) |
                                  field((uint32_t)c->setting[EQ_ERR_LIMIT], EQ_ERR_LIMIT_SHIFT, 32);
    c->word[NZC_CTX_BANK_EQ][2] = field((uint64_t)c->setting[EQ_LEAK], EQ_LEAK_SHIFT, 4);
    carrier[CARRIER_REF_WORD] |= field((uint64_t)c->setting[CARRIER_REF], CARRIER_REF_SHIFT, CARRIER_REF_WIDTH);

    los_coefficients(c->sps, c->rolloff, c->los_coef);

    /* frame format, thresholds and llr scale */
    known_word(c->uw, c->uw_length, uw);
    known_word(c->pilot, c->pilot_length, pw);
    frame[NZC_CTX_FRAME_UW_WORD] = uw[0];
    frame[NZC_CTX_FRAME_UW_WORD + 1] = uw[1];
    frame[NZC_CTX_FRAME_PW_WORD] = pw[0];
    frame[NZC_CTX_FRAME_UW_LEN_WORD] |= field((uint64_t)c->uw_length, NZC_CTX_FRAME_UW_LEN_SHIFT, NZC_CTX_FRAME_UW_LEN_WIDTH);
    frame[NZC_CTX_FRAME_PAYLOAD_LEN_WORD] |=
        field((uint64_t)c->payload_length, NZC_CTX_FRAME_PAYLOAD_LEN_SHIFT, NZC_CTX_FRAME_PAYLOAD_LEN_WIDTH);
    frame[NZC_CTX_FRAME_PILOT_LEN_WORD] |=
        field((uint64_t)c->pilot_length, NZC_CTX_FRAME_PILOT_LEN_SHIFT, NZC_CTX_FRAME_PILOT_LEN_WIDTH);
    frame[NZC_CTX_FRAME_PILOT_SPACING_WORD] |=
        field((uint64_t)c->pilot_spacing, NZC_CTX_FRAME_PILOT_SPACING_SHIFT, NZC_CTX_FRAME_PILOT_SPACING_WIDTH);
    frame[NZC_CTX_FRAME_PILOT_AFTER_LAST_WORD] |=
        field((uint64_t)c->pilot_after_last, NZC_CTX_FRAME_PILOT_AFTER_LAST_SHIFT, NZC_CTX_FRAME_PILOT_AFTER_LAST_WIDTH);
    frame[NZC_CTX_FRAME_SEARCH_THR_WORD] |=
        field((uint64_t)(c->setting[FRAME_SEARCH_THR] < 0 ? c->uw_length - 8 : c->setting[FRAME_SEARCH_THR]),
              NZC_CTX_FRAME_SEARCH_THR_SHIFT, NZC_CTX_FRAME_SEARCH_THR_WIDTH);
    frame[NZC_CTX_FRAME_CHECK_THR_WORD] |=
        field((uint64_t)(c->setting[FRAME_CHECK_THR] < 0 ? c->uw_length / 2 : c->setting[FRAME_CHECK_THR]),
              NZC_CTX_FRAME_CHECK_THR_SHIFT, NZC_CTX_FRAME_CHECK_THR_WIDTH);
    frame[NZC_CTX_FRAME_PILOT_THR_WORD] |=
        field((uint64_t)(c->pilot_length * 3 / 4), NZC_CTX_FRAME_PILOT_THR_SHIFT, NZC_CTX_FRAME_PILOT_THR_WIDTH);
    frame[NZC_CTX_FRAME_MAX_MISS_WORD] |= field(3, NZC_CTX_FRAME_MAX_MISS_SHIFT, NZC_CTX_FRAME_MAX_MISS_WIDTH);
    frame[NZC_CTX_FRAME_EST_SHIFT_WORD] |= field(2, NZC_CTX_FRAME_EST_SHIFT_SHIFT, NZC_CTX_FRAME_EST_SHIFT_WIDTH);
    frame[NZC_CTX_FRAME_LLR_FRAC_WORD] |= field((uint64_t)c->setting[LLR_FRAC], NZC_CTX_FRAME_LLR_FRAC_SHIFT, NZC_CTX_FRAME_LLR_FRAC_WIDTH);
    frame[NZC_CTX_FRAME_LOCK_SNR_WORD] |=
        field((uint16_t)(int16_t)c->setting[FRAME_LOCK_SNR], NZC_CTX_FRAME_LOCK_SNR_SHIFT, NZC_CTX_FRAME_LOCK_SNR_WIDTH);
    frame[NZC_CTX_FRAME_STEP_WORD] |= field(step, NZC_CTX_FRAME_STEP_SHIFT, NZC_CTX_FRAME_STEP_WIDTH);
    frame[NZC_CTX_FRAME_TS_OFFSET_WORD] |=
        field((uint16_t)(int16_t)ts_offset, NZC_CTX_FRAME_TS_OFFSET_SHIFT, NZC_CTX_FRAME_TS_OFFSET_WIDTH);
}

void nzc_tb_cfg_build(int has_eq)
{
    build_has_eq = has_eq != 0;
}

/* symbol-domain configuration of every carrier in the generator's carrier list */
int nzc_tb_cfg_load(const char *path)
{
    FILE *file = fopen(path, "r");
    char line[512];
    int count = 0;
    if (!file)
        return 0;
    memset(cfg, 0, sizeof(cfg));
    while (fgets(line, sizeof(line), file)) {
        int index;
        char key[64];
        char value[256];
        cfg_carrier_t *c;
        if (sscanf(line, "carrier %d %63s %255s", &index, key, value) != 3 || index < 0 || index >= CFG_CARRIERS)
            continue;
        c = &cfg[index];
        if (!c->present)
            for (int i = 0; i < SETTINGS; i++)
                c->setting[i] = settings[i].value;
        c->present = 1;
        for (int i = 0; i < SETTINGS; i++)
            if (!strcmp(key, settings[i].name)) {
                c->setting[i] = atoi(value);
                c->given[i] = 1;
            }
        if (!strcmp(key, "modulation"))
            c->modulation = modulation_code(value);
        else if (!strcmp(key, "hb_count"))
            c->hb_count = atoi(value);
        else if (!strcmp(key, "samples_per_symbol"))
            c->sps = atof(value);
        else if (!strcmp(key, "rolloff"))
            c->rolloff = atof(value);
        else if (!strcmp(key, "uw_length"))
            c->uw_length = atoi(value);
        else if (!strcmp(key, "uw"))
            snprintf(c->uw, sizeof(c->uw), "%s", value);
        else if (!strcmp(key, "pilot_length"))
            c->pilot_length = atoi(value);
        else if (!strcmp(key, "pilot_spacing"))
            c->pilot_spacing = atoi(value);
        else if (!strcmp(key, "pilot"))
            snprintf(c->pilot, sizeof(c->pilot), "%s", value);
        else if (!strcmp(key, "payload_max"))
            c->payload_length = atoi(value);
        else if (!strcmp(key, "pilot_after_last"))
            c->pilot_after_last = atoi(value);
    }
    fclose(file);
    for (int i = 0; i < CFG_CARRIERS; i++) {
        if (!cfg[i].present)
            continue;
        for (size_t j = 0; j < sizeof(settings_modulation) / sizeof(settings_modulation[0]); j++)
            if (!cfg[i].given[settings_modulation[j].setting])
                cfg[i].setting[settings_modulation[j].setting] = settings_modulation[j].value[cfg[i].modulation];
        build(&cfg[i]);
        count++;
    }
    return count;
}

long long nzc_tb_cfg_word(int carrier, int bank, int word)
{
    if (carrier < 0 || carrier >= CFG_CARRIERS || bank < 0 || bank >= CFG_BANKS || word < 0 || word >= CFG_WORDS)
        return 0;
    return (long long)cfg[carrier].word[bank][word];
}

/* the frame stage's TS_OFFSET, in filtered samples */
int nzc_tb_cfg_ts_offset(int carrier)
{
    uint64_t word = (uint64_t)nzc_tb_cfg_word(carrier, NZC_CTX_BANK_FRAME, NZC_CTX_FRAME_TS_OFFSET_WORD);
    return (int)(int16_t)(uint16_t)(word >> NZC_CTX_FRAME_TS_OFFSET_SHIFT);
}

/* TUNER_LOS_COEF0..5, even coefficient low; the reset values pass the samples unchanged */
int nzc_tb_cfg_los_coef(int carrier, int index)
{
    const cfg_carrier_t *c;
    if (index < 0 || index >= LOS_REGS)
        return 0;
    if (carrier < 0 || carrier >= CFG_CARRIERS || !cfg[carrier].present || cfg[carrier].sps <= 0.0)
        return index == LOS_REGS - 1 ? 0x40000000 : 0;
    c = &cfg[carrier];
    return (int)((uint32_t)(uint16_t)c->los_coef[2 * index] | ((uint32_t)(uint16_t)c->los_coef[2 * index + 1] << 16));
}

#ifdef __cplusplus
}
#endif

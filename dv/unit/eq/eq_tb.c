#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "svdpi.h"
#include "../../model/nzc_model_engine.h"

#ifdef __cplusplus
extern "C" {
#endif

#ifndef M_PI
#define M_PI 3.14159265358979323846
#endif

#define CARRIERS 2
#define JOB_SLOTS 4
#define RAILS (2 * NZC_EQ_TAPS)
#define TAP_W 21

/* stimulus of one carrier: T/2 samples of a PSK stream through a multipath channel */
typedef struct {
    uint64_t rng;
    int modulation;
    double amplitude;
    double sigma;
    double echo[3][2];
    double sym_re[2], sym_im[2];
    double clean_re[3], clean_im[3];
    long position;
    long change_at;
    double change_echo[3][2];
    long step_at;
    double step_re, step_im;
    /* amplitude factor after each job, down to the floor, as an agc settling from a strong start */
    double settle, floor;
    /* a sample left out, as a stream gap moves the stream by about half a symbol */
    long skip_at;
} stim_t;

typedef struct {
    int carrier;
    int close;
    nzc_cplx_t x[NZC_JOB_OUTPUTS];
    nzc_cplx_t y[NZC_JOB_OUTPUTS];
    nzc_eq_evt_t evt[NZC_JOB_OUTPUTS];
    nzc_cplx_t err[NZC_JOB_OUTPUTS];
    uint8_t err_valid[NZC_JOB_OUTPUTS];
    uint8_t err_dd[NZC_JOB_OUTPUTS];
    uint8_t err_known[NZC_JOB_OUTPUTS];
    int32_t taps[NZC_JOB_OUTPUTS][NZC_EQ_TAPS][2];
    uint32_t saturations;
} job_t;

static stim_t stim[CARRIERS];
static nzc_eng_ctx_t ctx[CARRIERS];
static uint64_t expected_save[CARRIERS][NZC_EQ_STATE_WORDS];
static int save_seen[CARRIERS][NZC_EQ_STATE_WORDS];
static job_t jobs[JOB_SLOTS];
static nzc_eq_t model;
static int has_oqpsk = 1;
static double dd_radius;
static long dd_start;
static long dd_gap_start, dd_gap_end;
static long symbols[CARRIERS];
static long mismatches;
static long outputs_checked, taps_checked, words_checked, updates_seen, divergences, acq_samples, dd_updates,
    held_updates, level_holds, cma_updates;
static uint32_t sat_expected;
static int resets;

/* carrier loop of the drift runs: PI loop on the decided phase, its error rotated back to the stage's output */
static int loop_on;
static double loop_kp, loop_ki;
static double loop_phase[CARRIERS], loop_integral[CARRIERS];
static int jobs_done[CARRIERS];
static double centre_angle[CARRIERS], centre_angle_max[CARRIERS];
static double job_error_power;
static long job_errors;
static int angle_from_job;

static uint64_t next_random(uint64_t *state)
{
    *state ^= *state << 13;
    *state ^= *state >> 7;
    *state ^= *state << 17;
    return *state;
}

static double uniform(uint64_t *state)
{
    return ((next_random(state) >> 11) + 0.5) / 9007199254740992.0;
}

static double gauss(uint64_t *state)
{
    return sqrt(-2.0 * log(uniform(state))) * cos(2.0 * M_PI * uniform(state));
}

static void draw_symbol(stim_t *s)
{
    int m = s->modulation == NZC_MOD_BPSK ? 2 : (s->modulation == NZC_MOD_8PSK ? 8 : 4);
    int k = (int)(next_random(&s->rng) % (uint64_t)m);
    double angle = 2.0 * M_PI * k / m + (m == 4 ? M_PI / 4 : 0.0);
    s->sym_re[0] = s->sym_re[1];
    s->sym_im[0] = s->sym_im[1];
    s->sym_re[1] = cos(angle);
    s->sym_im[1] = sin(angle);
}

/* the clean T/2 stream: centres at odd positions, mid samples halfway; OQPSK delays Q by half a symbol */
static nzc_cplx_t stim_sample(stim_t *s)
{
    double re, im, out_re = 0, out_im = 0;
    int centre = (int)(s->position & 1);
    nzc_cplx_t x;

    if (centre) draw_symbol(s);
    if (s->modulation == NZC_MOD_OQPSK) {
        re = centre ? s->sym_re[1] : 0.5 * (s->sym_re[0] + s->sym_re[1]);
        im = centre ? 0.5 * (s->sym_im[0] + s->sym_im[1]) : s->sym_im[1];
    } else {
        re = centre ? s->sym_re[1] : 0.5 * (s->sym_re[0] + s->sym_re[1]);
        im = centre ? s->sym_im[1] : 0.5 * (s->sym_im[0] + s->sym_im[1]);
    }
    s->clean_re[2] = s->clean_re[1];
    s->clean_im[2] = s->clean_im[1];
    s->clean_re[1] = s->clean_re[0];
    s->clean_im[1] = s->clean_im[0];
    s->clean_re[0] = re;
    s->clean_im[0] = im;
    if (s->change_at >= 0 && s->position == s->change_at) memcpy(s->echo, s->change_echo, sizeof(s->echo));
    for (int d = 0; d < 3; d++) {
        out_re += s->echo[d][0] * s->clean_re[d] - s->echo[d][1] * s->clean_im[d];
        out_im += s->echo[d][0] * s->clean_im[d] + s->echo[d][1] * s->clean_re[d];
    }
    if (s->step_at >= 0 && s->position >= s->step_at) {
        double turned_re = out_re * s->step_re - out_im * s->step_im;
        out_im = out_re * s->step_im + out_im * s->step_re;
        out_re = turned_re;
    }
    out_re = s->amplitude * out_re + s->sigma * gauss(&s->rng);
    out_im = s->amplitude * out_im + s->sigma * gauss(&s->rng);
    x.re = (int16_t)fmax(-32768.0, fmin(32767.0, lround(out_re)));
    x.im = (int16_t)fmax(-32768.0, fmin(32767.0, lround(out_im)));
    s->position++;
    return x;
}

static nzc_cplx_t stim_next(stim_t *s)
{
    nzc_cplx_t x = stim_sample(s);
    if (s->position - 1 == s->skip_at) x = stim_sample(s);
    return x;
}

static int16_t clip16(double v)
{
    return (int16_t)fmax(-32768.0, fmin(32767.0, lround(v)));
}

/* decision-directed error with ideal carrier phase, as nzc_carrier would return it */
static void dd_error(int carrier, int modulation, int q, nzc_cplx_t y, nzc_cplx_t *err, int *valid, int *dd)
{
    long symbol = symbols[carrier];
    *valid = 0;
    if (modulation == NZC_MOD_OQPSK) {
        double r = dd_radius / sqrt(2.0);
        *valid = 1;
        if (q & 1) {
            err->re = clip16((y.re >= 0 ? r : -r) - y.re);
            err->im = 0;
        } else {
            err->re = 0;
            err->im = clip16((y.im >= 0 ? r : -r) - y.im);
        }
    } else if (q & 1) {
        int m = modulation == NZC_MOD_BPSK ? 2 : (modulation == NZC_MOD_8PSK ? 8 : 4);
        double offset = m == 4 ? M_PI / 4 : 0.0;
        double turn = loop_on ? loop_phase[carrier] : 0.0;
        double angle = atan2(y.im, y.re) - turn - offset;
        double k = floor(angle * m / (2.0 * M_PI) + 0.5);
        double a = 2.0 * M_PI * k / m + offset;
        err->re = clip16(dd_radius * cos(a + turn) - y.re);
        err->im = clip16(dd_radius * sin(a + turn) - y.im);
        *valid = 1;
        job_error_power += (double)err->re * err->re + (double)err->im * err->im;
        job_errors++;
        if (loop_on) {
            double phase_error = angle + offset - a;
            loop_integral[carrier] += loop_ki * phase_error;
            loop_phase[carrier] += loop_kp * phase_error + loop_integral[carrier];
        }
    }
    *dd = symbol >= dd_start && !(symbol >= dd_gap_start && symbol < dd_gap_end);
}

static uint64_t cfg_word0(uint32_t r2, int mu_cma, int cma_en, int mu_dd, int dd_en, int div_en, int dd_on, int dd_off)
{
    nzc_ctx_eq_cfg_cma_t word = {.cma_r2 = r2,
                                 .mu_cma = (uint64_t)mu_cma,
                                 .cma_en = (uint64_t)cma_en,
                                 .mu_dd = (uint64_t)mu_dd,
                                 .dd_en = (uint64_t)dd_en,
                                 .div_en = (uint64_t)div_en,
                                 .dd_on = (uint64_t)dd_on,
                                 .dd_off = (uint64_t)dd_off};
    return nzc_ctx_eq_cfg_cma_pack(&word);
}

static uint64_t cfg_word1(uint32_t tap_limit, uint32_t err_limit)
{
    nzc_ctx_eq_cfg_limit_t word = {.tap_limit = tap_limit, .err_limit = err_limit};
    return nzc_ctx_eq_cfg_limit_pack(&word);
}

static uint64_t cfg_word2(int leak)
{
    nzc_ctx_eq_cfg_leak_t word = {.leak = (uint64_t)leak};
    return nzc_ctx_eq_cfg_leak_pack(&word);
}

/* DD_GATE: decision-directed updates with |e.re| + |e.im| >= 2^(10 + gate) leave the taps */
static uint64_t cfg_gate(int gate)
{
    nzc_ctx_eq_cfg_cma_t word = {.dd_gate = (uint64_t)gate};
    return nzc_ctx_eq_cfg_cma_pack(&word);
}

/* variants: 0 cma, 1 cma then dd with a lock gap, 2 oqpsk dd, 3 divergence by step size,
   4 divergence by a channel change, 5 bpsk and 8psk with clamped taps, 6 a phase step in DD mode with a
   carrier loop, both carriers on the same channel, 7 oqpsk dd and divergence by a channel change, 8 cma with
   the first carrier starting 8 dB strong, 9 a sample left out of the first carrier's clean stream in DD mode */
int eqt_setup(int variant, int seed)
{
    static const double two_ray[3][2] = {{1.0, 0.0}, {0.0, 0.5}, {0.5, 0.0}};
    memset(stim, 0, sizeof(stim));
    memset(ctx, 0, sizeof(ctx));
    memset(save_seen, 0, sizeof(save_seen));
    mismatches = 0;
    dd_radius = 5000.0;
    dd_start = 1L << 40;
    dd_gap_start = dd_gap_end = -1;
    loop_on = 0;
    angle_from_job = 0;
    for (int c = 0; c < CARRIERS; c++) {
        stim_t *s = &stim[c];
        s->rng = 0x9e3779b97f4a7c15ull ^ ((uint64_t)(unsigned)(seed * 7 + c + 1) * 0x2545f4914f6cdd1dull);
        s->modulation = NZC_MOD_QPSK;
        s->amplitude = 3500.0;
        s->sigma = 3500.0 * sqrt(0.5 * pow(10.0, -20.0 / 10.0));
        memcpy(s->echo, two_ray, sizeof(two_ray));
        s->change_at = -1;
        s->step_at = -1;
        s->skip_at = -1;
        symbols[c] = 0;
        loop_phase[c] = loop_integral[c] = 0.0;
        jobs_done[c] = 0;
        centre_angle[c] = centre_angle_max[c] = 0.0;
        ctx[c].cfg[NZC_BANK_EQ][0] = cfg_word0(25000000u, 14, 1, 14, 0, 0, 32, 16);
        ctx[c].cfg[NZC_BANK_EQ][1] = cfg_word1(0xffffffffu, 0xffffffffu);
    }
    /* the second carrier stays on a clean channel */
    stim[1].echo[1][1] = 0.0;
    stim[1].echo[2][0] = 0.0;
    switch (variant) {
    case 1:
        dd_start = 300;
        dd_gap_start = 900;
        dd_gap_end = 940;
        for (int c = 0; c < CARRIERS; c++)
            ctx[c].cfg[NZC_BANK_EQ][0] = cfg_word0(25000000u, 14, 1, 12, 1, 0, 24, 16) | cfg_gate(1);
        break;
    case 2:
        dd_start = 100;
        dd_gap_start = 700;
        dd_gap_end = 730;
        for (int c = 0; c < CARRIERS; c++) {
            stim[c].modulation = NZC_MOD_OQPSK;
            ctx[c].cfg[NZC_BANK_EQ][0] = cfg_word0(25000000u, 14, 1, 12, 1, 0, 16, 16);
        }
        break;
    case 3:
        for (int c = 0; c < CARRIERS; c++) {
            ctx[c].cfg[NZC_BANK_EQ][0] = cfg_word0(25000000u, c == 0 ? 4 : 14, 1, 14, 0, 1, 32, 16);
            ctx[c].cfg[NZC_BANK_EQ][1] = cfg_word1(0x01000000u, 0xffffffffu);
        }
        break;
    case 4:
        dd_start = 200;
        stim[0].change_at = 2400;
        stim[0].change_echo[0][0] = 0.3;
        stim[0].change_echo[1][0] = -0.9;
        stim[0].change_echo[2][1] = 0.8;
        for (int c = 0; c < CARRIERS; c++) {
            ctx[c].cfg[NZC_BANK_EQ][0] = cfg_word0(25000000u, 14, 1, 12, 1, 1, 24, 8) | cfg_gate(2);
            ctx[c].cfg[NZC_BANK_EQ][1] = cfg_word1(0x08000000u, 0x00200000u);
        }
        break;
    case 5:
        stim[0].modulation = NZC_MOD_BPSK;
        stim[1].modulation = NZC_MOD_8PSK;
        stim[0].amplitude = 14000.0;
        dd_start = 200;
        for (int c = 0; c < CARRIERS; c++) ctx[c].cfg[NZC_BANK_EQ][0] = cfg_word0(25000000u, 1, 1, 1, 1, 0, 24, 16);
        break;
    case 6:
        dd_start = 200;
        loop_on = 1;
        loop_kp = 1.0 / 64;
        loop_ki = 1.0 / 8192;
        angle_from_job = 12;
        for (int c = 0; c < CARRIERS; c++) {
            /* the same symbols and noise on both carriers, so the leak is the only difference */
            stim[c].rng = stim[0].rng;
            memcpy(stim[c].echo, two_ray, sizeof(two_ray));
            stim[c].step_at = 2 * 1600;
            stim[c].step_re = cos(40.0 * M_PI / 180.0);
            stim[c].step_im = sin(40.0 * M_PI / 180.0);
            ctx[c].cfg[NZC_BANK_EQ][0] = cfg_word0(25000000u, 14, 1, 12, 1, 0, 24, 16);
        }
        break;
    case 7:
        dd_start = 100;
        stim[0].change_at = 2400;
        stim[0].change_echo[0][0] = 0.3;
        stim[0].change_echo[1][0] = -0.9;
        stim[0].change_echo[2][1] = 0.8;
        for (int c = 0; c < CARRIERS; c++) {
            stim[c].modulation = NZC_MOD_OQPSK;
            ctx[c].cfg[NZC_BANK_EQ][0] = cfg_word0(25000000u, 14, 1, 12, 1, 1, 24, 8) | cfg_gate(2);
            ctx[c].cfg[NZC_BANK_EQ][1] = cfg_word1(0x08000000u, 0x00100000u);
        }
        break;
    case 8:
        stim[0].amplitude = 3500.0 * 2.5;
        stim[0].settle = 0.85;
        stim[0].floor = 3500.0;
        break;
    case 9:
        dd_start = 200;
        stim[0].echo[1][1] = 0.0;
        stim[0].echo[2][0] = 0.0;
        stim[0].skip_at = 3000;
        for (int c = 0; c < CARRIERS; c++) {
            ctx[c].cfg[NZC_BANK_EQ][0] = cfg_word0(25000000u, 14, 1, 10, 1, 1, 24, 16);
            ctx[c].cfg[NZC_BANK_EQ][1] = cfg_word1(0xffffffffu, 0xffffffffu);
        }
        break;
    default:
        break;
    }
    printf("eq_tb: variant %d seed %d\n", variant, seed);
    return 0;
}

/* LEAK of one carrier, 0 turning the leak off */
void eqt_leak(int carrier, int leak)
{
    if (carrier >= 0 && carrier < CARRIERS) ctx[carrier].cfg[NZC_BANK_EQ][2] = cfg_word2(leak);
}

/* centre tap phase in millidegrees, at the end of the carrier's last job (what 0) or the largest
   magnitude at the end of its jobs from the variant's settling job on (what 1) */
int eqt_centre_angle(int carrier, int what)
{
    if (carrier < 0 || carrier >= CARRIERS) return 0;
    return (int)lround(1000.0 * (what ? centre_angle_max[carrier] : centre_angle[carrier]));
}

int eqt_modulation(int carrier)
{
    return stim[carrier].modulation;
}

long long eqt_cfg(int carrier, int word)
{
    return (long long)ctx[carrier].cfg[NZC_BANK_EQ][word];
}

/* run the model over one job when its token enters the stage */
void eqt_job(int slot, int carrier, int fresh, int lost, int close, int los)
{
    job_t *job = &jobs[slot & (JOB_SLOTS - 1)];
    nzc_token_t token;
    uint64_t state_out[NZC_EQ_STATE_WORDS];

    memset(job, 0, sizeof(*job));
    memset(&token, 0, sizeof(token));
    job->carrier = carrier;
    job->close = close;
    if (close) return;
    token.job.carrier = (uint8_t)carrier;
    token.modulation = stim[carrier].modulation;
    token.fresh = fresh;
    token.job.flags.los = (uint8_t)(los != 0);
    nzc_eq_begin(&model, &ctx[carrier], &token, has_oqpsk, lost);
    job_error_power = 0.0;
    job_errors = 0;
    for (int p = 0; p < NZC_JOB_OUTPUTS; p++) {
        int valid, dd;
        nzc_cplx_t err = {0, 0};
        job->x[p] = stim_next(&stim[carrier]);
        job->y[p] = nzc_eq_step(&model, p, job->x[p], &job->evt[p]);
        nzc_eq_taps(&model, job->taps[p]);
        dd_error(carrier, stim[carrier].modulation, p, job->y[p], &err, &valid, &dd);
        if (p & 1) symbols[carrier]++;
        job->err[p] = err;
        job->err_valid[p] = (uint8_t)valid;
        job->err_dd[p] = (uint8_t)dd;
        /* the last 8 of every 128 symbols stand for a known span, whose updates are held */
        job->err_known[p] = (uint8_t)(((p >> 1) & 127) >= 120);
        if (valid) nzc_eq_error(&model, p, err, dd, job->err_known[p]);
        if (job->evt[p].eq_div) divergences++;
        if (job->evt[p].eq_acq) acq_samples++;
    }
    nzc_eq_end(&model, state_out);
    if (stim[carrier].settle > 0.0)
        stim[carrier].amplitude = fmax(stim[carrier].floor, stim[carrier].amplitude * stim[carrier].settle);
    if (loop_on) {
        int32_t w[NZC_EQ_TAPS][2];
        nzc_eq_taps(&model, w);
        centre_angle[carrier] = atan2(w[NZC_EQ_CENTRE][1], w[NZC_EQ_CENTRE][0]) * 180.0 / M_PI;
        if (jobs_done[carrier] >= angle_from_job && fabs(centre_angle[carrier]) > centre_angle_max[carrier])
            centre_angle_max[carrier] = fabs(centre_angle[carrier]);
        printf("eq_tb: carrier %d job %d centre tap %.1f degrees, loop phase %.1f degrees, MER %.1f dB\n", carrier,
               jobs_done[carrier], centre_angle[carrier], loop_phase[carrier] * 180.0 / M_PI,
               10.0 * log10(dd_radius * dd_radius * job_errors / fmax(job_error_power, 1.0)));
    }
    jobs_done[carrier]++;
    updates_seen += model.updates_cma + model.updates_dd;
    dd_updates += model.updates_dd;
    held_updates += model.holds;
    level_holds += model.level_holds;
    cma_updates += model.updates_cma;
    job->saturations = model.saturations;
    sat_expected += model.saturations;
    for (int w = 0; w < NZC_EQ_STATE_WORDS; w++) {
        expected_save[carrier][w] = state_out[w];
        save_seen[carrier][w] = 0;
        ctx[carrier].state[NZC_BANK_EQ][w] = state_out[w];
    }
}

int eqt_sample(int slot, int p)
{
    nzc_cplx_t x = jobs[slot & (JOB_SLOTS - 1)].x[p];
    return (int)(((uint32_t)(uint16_t)x.re << 16) | (uint16_t)x.im);
}

int eqt_error(int slot, int q, int *valid, int *dd, int *known)
{
    const job_t *job = &jobs[slot & (JOB_SLOTS - 1)];
    *valid = job->err_valid[q];
    *dd = job->err_dd[q];
    *known = job->err_known[q];
    return (int)(((uint32_t)(uint16_t)job->err[q].re << 16) | (uint16_t)job->err[q].im);
}

int eqt_check_out(int slot, int p, int re, int im, int div, int acq)
{
    const job_t *job = &jobs[slot & (JOB_SLOTS - 1)];
    if (p < 0 || p >= NZC_JOB_OUTPUTS) {
        printf("MISMATCH output %d of job %d\n", p, slot);
        mismatches++;
        return 1;
    }
    outputs_checked++;
    if (re != job->y[p].re || im != job->y[p].im || div != job->evt[p].eq_div || acq != job->evt[p].eq_acq) {
        if (mismatches < 20)
            printf("MISMATCH carrier %d output %d: rtl (%d, %d) div %d acq %d, model (%d, %d) div %d acq %d\n",
                   job->carrier, p, re, im, div, acq, job->y[p].re, job->y[p].im, job->evt[p].eq_div,
                   job->evt[p].eq_acq);
        mismatches++;
        return 1;
    }
    return 0;
}

/* taps register in the cycle in which sample p enters, against the model's taps of output p */
int eqt_check_taps(int slot, int p, const svBitVecVal *taps)
{
    const job_t *job = &jobs[slot & (JOB_SLOTS - 1)];
    int bad = 0;
    if (p < 0 || p >= NZC_JOB_OUTPUTS) {
        printf("MISMATCH sample %d of job %d at the input\n", p, slot);
        mismatches++;
        return 1;
    }
    taps_checked++;
    for (int r = 0; r < RAILS; r++) {
        uint32_t raw = 0;
        for (int b = 0; b < TAP_W; b++) {
            int bit = r * TAP_W + b;
            raw |= ((taps[bit / 32] >> (bit % 32)) & 1u) << b;
        }
        int32_t value = (int32_t)nzc_eng_sext(raw, TAP_W);
        if (value != job->taps[p][r / 2][r % 2]) {
            if (!bad && mismatches < 3)
                printf("  rail %d: rtl %d model %d\n", r, value, job->taps[p][r / 2][r % 2]);
            bad = 1;
        }
    }
    if (bad) {
        if (mismatches < 20) printf("MISMATCH carrier %d taps at position %d\n", job->carrier, p);
        mismatches++;
    }
    return bad;
}

int eqt_check_save(int carrier, int word, long long data)
{
    words_checked++;
    if (word < 0 || word >= NZC_EQ_STATE_WORDS) {
        printf("MISMATCH carrier %d state write to word %d\n", carrier, word);
        mismatches++;
        return 1;
    }
    save_seen[carrier][word]++;
    if ((uint64_t)data != expected_save[carrier][word]) {
        if (mismatches < 20)
            printf("MISMATCH carrier %d state word %d: rtl %016llx model %016llx\n", carrier, word,
                   (unsigned long long)data, (unsigned long long)expected_save[carrier][word]);
        mismatches++;
        return 1;
    }
    return 0;
}

/* every word of the carrier's last job written exactly once */
int eqt_check_saved(int carrier)
{
    int bad = 0;
    for (int w = 0; w < NZC_EQ_STATE_WORDS; w++) {
        if (save_seen[carrier][w] != 1) bad = 1;
        save_seen[carrier][w] = 0;
    }
    if (bad) {
        printf("MISMATCH carrier %d saved report without every state word written once\n", carrier);
        mismatches++;
    }
    return bad;
}

/* a reset clears the stage: nothing written back is owed any more */
void eqt_reset(void)
{
    memset(save_seen, 0, sizeof(save_seen));
    resets++;
}

int eqt_finish(long long sat_seen)
{
    if (sat_seen >= 0 && (uint64_t)sat_seen != sat_expected) {
        printf("MISMATCH saturations: rtl %lld model %u\n", sat_seen, sat_expected);
        mismatches++;
    }
    printf("eq_tb: %ld outputs, %ld tap sets, %ld state words checked; %ld updates (%ld in DD mode), "
           "%ld held, %ld divergences, %ld acquisition samples, %u saturations\n",
           outputs_checked, taps_checked, words_checked, updates_seen, dd_updates, held_updates, divergences,
           acq_samples, sat_expected);
    return (int)mismatches;
}

long long eqt_count(int what)
{
    switch (what) {
    case 0: return updates_seen;
    case 1: return dd_updates;
    case 2: return divergences;
    case 4: return held_updates;
    case 5: return level_holds;
    case 6: return cma_updates;
    default: return acq_samples;
    }
}

#ifdef __cplusplus
}
#endif

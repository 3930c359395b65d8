#include <stdlib.h>
#include <string.h>

#include "nzc_model_engine.h"

#define TAP_MAX ((1 << 20) - 1)
#define TAP_MIN (-(1 << 20))
#define TAP_ONE (1 << 18)
#define POWER_SPAN 224
#define HALF_SPAN 256
#define DIV_DROP_BEFORE 20
#define DIV_DROP_AFTER 8
#define DIV_RESET_AFTER 9
#define DIV_DECIDE_BEFORE 5
#define QUARTER_SPAN 128
#define LEVEL_SHIFT 6

static int32_t sat21(int64_t value, int *clamped)
{
    if (value > TAP_MAX) {
        *clamped = 1;
        return TAP_MAX;
    }
    if (value < TAP_MIN) {
        *clamped = 1;
        return TAP_MIN;
    }
    return (int32_t)value;
}

static int32_t tap16(int32_t w)
{
    int64_t f = nzc_eng_asr((int64_t)w + 16, 5);
    return f > 32767 ? 32767 : (int32_t)f;
}

static void centre_taps_of(int32_t w[NZC_EQ_TAPS][2])
{
    memset(w, 0, sizeof(int32_t) * NZC_EQ_TAPS * 2);
    w[NZC_EQ_CENTRE][0] = TAP_ONE;
}

static void centre_taps(nzc_eq_t *eq)
{
    centre_taps_of(eq->w);
}

static nzc_cplx_t sample_at(const nzc_eq_t *eq, int position)
{
    return eq->x[position + NZC_EQ_HISTORY];
}

/* rail r is w[r / 2].re for even r and w[r / 2].im for odd r */
static int32_t *tap_rail(nzc_eq_t *eq, int r)
{
    return &eq->w[r / 2][r % 2];
}

static int is_slot(const nzc_eq_t *eq, int q)
{
    if (q < 0 || q > NZC_EQ_LAST_SLOT) return 0;
    return eq->oqpsk || (q & 1);
}

/* the position whose update latency an update of slot q takes, or -1 when slot q makes no update:
   offset-qpsk updates the I rail at 4k + 1 and the Q rail at 4k + 2, the latter one position late */
static int update_position(const nzc_eq_t *eq, int q)
{
    if (!eq->oqpsk) return q;
    if ((q & 3) == 1) return q;
    if ((q & 3) == 2) return q + 1;
    return -1;
}

void nzc_eq_begin(nzc_eq_t *eq, const nzc_eng_ctx_t *ctx, const nzc_token_t *token, int has_oqpsk, int lost)
{
    const uint64_t *cfg = ctx->cfg[NZC_BANK_EQ];
    const uint64_t *state = ctx->state[NZC_BANK_EQ];
    nzc_ctx_eq_cfg_cma_t cma = nzc_ctx_eq_cfg_cma_unpack(cfg[0]);
    nzc_ctx_eq_cfg_limit_t limit = nzc_ctx_eq_cfg_limit_unpack(cfg[1]);
    nzc_ctx_eq_cfg_leak_t leak = nzc_ctx_eq_cfg_leak_unpack(cfg[2]);

    memset(eq, 0, sizeof(*eq));
    eq->cma_r2 = (uint32_t)cma.cma_r2;
    eq->mu_cma = (int)cma.mu_cma;
    eq->cma_en = (int)cma.cma_en;
    eq->mu_dd = (int)cma.mu_dd;
    eq->dd_en = (int)cma.dd_en;
    eq->div_en = (int)cma.div_en;
    eq->dd_on = (int)cma.dd_on;
    eq->dd_off = (int)cma.dd_off;
    eq->dd_gate = (int)cma.dd_gate;
    eq->tap_limit = (uint32_t)limit.tap_limit;
    eq->err_limit = (uint32_t)limit.err_limit;
    eq->leak = (int)leak.leak;
    eq->oqpsk = has_oqpsk && token->modulation == NZC_MOD_OQPSK;
    eq->los = token->job.flags.los;

    if (token->fresh || lost) {
        centre_taps(eq);
    } else {
        nzc_ctx_eq_state_mode_t mode = nzc_ctx_eq_state_mode_unpack(state[7]);
        for (int w = 0; w < 7; w++) {
            nzc_ctx_eq_state_taps_t taps = nzc_ctx_eq_state_taps_unpack(state[w]);
            *tap_rail(eq, 3 * w) = (int32_t)nzc_eng_sext(taps.rail0, 21);
            *tap_rail(eq, 3 * w + 1) = (int32_t)nzc_eng_sext(taps.rail1, 21);
            *tap_rail(eq, 3 * w + 2) = (int32_t)nzc_eng_sext(taps.rail2, 21);
        }
        *tap_rail(eq, 21) = (int32_t)nzc_eng_sext(mode.rail, 21);
        eq->mode = (int)mode.mode;
        eq->acq = (int)mode.acq;
        eq->run_dd = (int)mode.run_dd;
        eq->run_nd = (int)mode.run_nd;
        eq->div_count = (int)mode.div_count;
        eq->level_ok[0] = (int)mode.level;
        for (int j = 0; j < NZC_EQ_HISTORY / 2; j++) {
            nzc_ctx_eq_state_line_t line = nzc_ctx_eq_state_line_unpack(state[8 + j]);
            nzc_cplx_t *newer = &eq->x[NZC_EQ_HISTORY - 1 - 2 * j];
            nzc_cplx_t *older = &eq->x[NZC_EQ_HISTORY - 2 - 2 * j];
            newer->re = (int16_t)line.sample0_re;
            newer->im = (int16_t)line.sample0_im;
            older->re = (int16_t)line.sample1_re;
            older->im = (int16_t)line.sample1_im;
        }
    }
    /* loss of signal: centre tap and CMA, acq, count and delay line as loaded */
    if (eq->los) {
        centre_taps(eq);
        eq->mode = 0;
        eq->run_dd = 0;
        eq->run_nd = 0;
    }
    memcpy(eq->w_last[0], eq->w, sizeof(eq->w));
    memcpy(eq->w_last[1], eq->w, sizeof(eq->w));
    eq->drop_low = 1;
    eq->drop_high = 0;
    eq->time = 0;
}

void nzc_eq_error(nzc_eq_t *eq, int position, nzc_cplx_t err, int dd, int known)
{
    if (position < 0 || position >= NZC_JOB_OUTPUTS) return;
    eq->err[position] = err;
    eq->err_dd[position] = (uint8_t)(dd != 0);
    eq->err_known[position] = (uint8_t)(known != 0);
    eq->err_valid[position] = 1;
}

/* only the imaginary rail of the centre tap leaks */
static int64_t leak_of(int32_t w, int leak, int j, int k)
{
    if (!leak || j != NZC_EQ_CENTRE || k != 1) return 0;
    return nzc_eng_asr((int64_t)w + (1 << (leak - 1)), leak);
}

static void apply_delta(int32_t w[NZC_EQ_TAPS][2], const int32_t delta[NZC_EQ_TAPS][2],
                        const int32_t source[NZC_EQ_TAPS][2], int leak, int *clamped)
{
    for (int j = 0; j < NZC_EQ_TAPS; j++) {
        for (int k = 0; k < 2; k++)
            w[j][k] = sat21((int64_t)w[j][k] + delta[j][k] - leak_of(source[j][k], leak, j, k), clamped);
    }
}

/* one position of the tap register: the update of slot t - 29, leaking from the taps of position t - 2 */
static void tap_time(const nzc_eq_t *eq, int32_t w[NZC_EQ_TAPS][2], int32_t last[2][NZC_EQ_TAPS][2], int t,
                     int reset, int *clamped)
{
    int q = t - NZC_EQ_UPDATE_LATENCY;

    memcpy(last[1], last[0], sizeof(last[0]));
    memcpy(last[0], w, sizeof(last[0]));
    if (reset) centre_taps_of(w);
    if (q >= 0 && q < NZC_JOB_OUTPUTS && eq->updated[q])
        apply_delta(w, (const int32_t(*)[2])eq->delta[q], (const int32_t(*)[2])last[1], eq->leak, clamped);
}

/* slot q: lock flag count, mode rule, then at most one update */
static void eq_slot(nzc_eq_t *eq, int q)
{
    nzc_cplx_t e;
    int shift;
    int update = 0;
    int hold = 0;
    int v;

    if (!is_slot(eq, q) || eq->los) return;
    if (q >= eq->drop_low && q <= eq->drop_high) return;

    if (eq->err_valid[q] && (q & 1)) {
        if (eq->err_dd[q]) {
            eq->run_dd = eq->run_dd < 255 ? eq->run_dd + 1 : 255;
            eq->run_nd = 0;
        } else {
            eq->run_nd = eq->run_nd < 255 ? eq->run_nd + 1 : 255;
            eq->run_dd = 0;
        }
    }
    if (!eq->mode && eq->dd_en && eq->run_dd >= eq->dd_on) {
        eq->mode = 1;
        eq->acq = 0;
    } else if (eq->mode && eq->run_nd >= eq->dd_off) {
        eq->mode = 0;
    }

    if (eq->mode) {
        if (eq->err_valid[q] && eq->err_dd[q]) {
            e = eq->err[q];
            shift = eq->mu_dd;
            update = 1;
            /* a known symbol is no payload decision, and a large error marks a doubtful one, such as a
               symbol decided wrongly after a phase step */
            hold = eq->err_known[q] || (eq->dd_gate && abs(e.re) + abs(e.im) >= (1 << (10 + eq->dd_gate)));
        }
    } else if (eq->cma_en && (q & 1) && !eq->oqpsk) {
        /* cma waits while the input is too strong for its error */
        e = eq->e_cma[q];
        shift = eq->mu_cma;
        update = eq->level_ok[q / QUARTER_SPAN];
        eq->level_holds += !update;
    }
    v = update_position(eq, q);
    if (!update || v < 0) return;

    for (int j = 0; j < NZC_EQ_TAPS; j++) {
        nzc_cplx_t x = sample_at(eq, q - j);
        int64_t g_re = (int64_t)e.re * x.re + (int64_t)e.im * x.im;
        int64_t g_im = (int64_t)e.im * x.re - (int64_t)e.re * x.im;
        int64_t half = shift > 0 ? ((int64_t)1 << (shift - 1)) : 0;
        int64_t d_re = nzc_eng_asr(g_re + half, shift);
        int64_t d_im = nzc_eng_asr(g_im + half, shift);
        /* a step beyond the tap range saturates the same way as the clamped one */
        d_re = d_re > (1 << 22) ? (1 << 22) : (d_re < -(1 << 22) ? -(1 << 22) : d_re);
        d_im = d_im > (1 << 22) ? (1 << 22) : (d_im < -(1 << 22) ? -(1 << 22) : d_im);
        eq->delta[v][j][0] = hold ? 0 : (int32_t)d_re;
        eq->delta[v][j][1] = hold ? 0 : (int32_t)d_im;
    }
    /* a held update leaves the taps alone, leak included */
    eq->updated[v] = !hold;
    eq->holds += hold;
    if (eq->mode) eq->updates_dd++;
    else eq->updates_cma++;
    if ((q % HALF_SPAN) < POWER_SPAN) {
        eq->power += (uint32_t)(((int64_t)e.re * e.re + (int64_t)e.im * e.im) >> 8);
    }
}

static uint64_t single_energy(const int32_t w[2])
{
    int64_t re = tap16(w[0]);
    int64_t im = tap16(w[1]);
    return (uint64_t)(re * re) + (uint64_t)(im * im);
}

static uint64_t tap_energy(const int32_t w[NZC_EQ_TAPS][2])
{
    uint64_t energy = 0;
    for (int j = 0; j < NZC_EQ_TAPS; j++) energy += single_energy(w[j]);
    return energy;
}

/* the main tap has left the centre when another tap holds more energy */
static int centre_moved(const int32_t w[NZC_EQ_TAPS][2])
{
    uint64_t centre = single_energy(w[NZC_EQ_CENTRE]);
    for (int j = 0; j < NZC_EQ_TAPS; j++)
        if (j != NZC_EQ_CENTRE && single_energy(w[j]) > centre) return 1;
    return 0;
}

/* the check at p_d uses the taps of output p_d and the error power of the half */
static void eq_decide(nzc_eq_t *eq, int half, int pd)
{
    int32_t w[NZC_EQ_TAPS][2];
    int32_t last[2][NZC_EQ_TAPS][2];
    int clamped = 0;
    uint64_t energy;

    memcpy(w, eq->w, sizeof(w));
    memcpy(last, eq->w_last, sizeof(last));
    for (int t = eq->time + 1; t <= pd; t++) tap_time(eq, w, last, t, 0, &clamped);
    energy = tap_energy(w);
    eq->div_fired[half] = eq->div_en && !eq->los &&
                          (energy > ((uint64_t)eq->tap_limit << 4) || eq->power > eq->err_limit || centre_moved(w));
    eq->power = 0;
    if (eq->div_fired[half]) {
        eq->drop_low = pd - DIV_DROP_BEFORE;
        eq->drop_high = pd + DIV_DROP_AFTER;
        /* a late update of an earlier slot can fall in the dropped positions */
        for (int v = eq->drop_low; v <= eq->drop_high && v < NZC_JOB_OUTPUTS; v++) eq->updated[v] = 0;
    }
}

/* everything that happens at position time t, in the stage's order */
static void eq_time(nzc_eq_t *eq, int t)
{
    int clamped = 0;
    int reset = 0;

    eq->time = t;
    for (int half = 0; half < 2; half++) {
        int pd = HALF_SPAN * half + HALF_SPAN - 1;
        if (t == pd + DIV_RESET_AFTER && eq->div_fired[half]) reset = 1;
    }
    tap_time(eq, eq->w, eq->w_last, t, reset, &clamped);
    eq->saturations += (uint32_t)clamped;

    for (int half = 0; half < 2; half++) {
        int pd = HALF_SPAN * half + HALF_SPAN - 1;
        if (t == pd - DIV_DECIDE_BEFORE) eq_decide(eq, half, pd);
    }

    eq_slot(eq, t - NZC_EQ_SLOT_LAG);

    for (int half = 0; half < 2; half++) {
        int pd = HALF_SPAN * half + HALF_SPAN - 1;
        if (t == pd && eq->div_fired[half]) {
            eq->mode = 0;
            eq->run_dd = 0;
            eq->run_nd = 0;
            eq->acq = 1;
            if (eq->div_count < 65535) eq->div_count++;
        }
    }
}

nzc_cplx_t nzc_eq_step(nzc_eq_t *eq, int position, nzc_cplx_t sample, nzc_eq_evt_t *evt)
{
    int64_t acc_re = 0, acc_im = 0;
    nzc_cplx_t y;

    eq_time(eq, position);
    eq->x[position + NZC_EQ_HISTORY] = sample;
    for (int j = 0; j < NZC_EQ_TAPS; j++) {
        nzc_cplx_t x = sample_at(eq, position - j);
        int64_t f_re = tap16(eq->w[j][0]);
        int64_t f_im = tap16(eq->w[j][1]);
        acc_re += f_re * x.re - f_im * x.im;
        acc_im += f_re * x.im + f_im * x.re;
    }
    y.re = nzc_eng_sat16(nzc_eng_asr(acc_re + (1 << 12), 13), &eq->saturations);
    y.im = nzc_eng_sat16(nzc_eng_asr(acc_im + (1 << 12), 13), &eq->saturations);

    /* input level of the quarter at the symbol centres */
    if (position & 1) {
        uint32_t power = (uint32_t)((int64_t)sample.re * sample.re + (int64_t)sample.im * sample.im);
        eq->level_sum += power >> LEVEL_SHIFT;
        if ((position % QUARTER_SPAN) == QUARTER_SPAN - 1) {
            uint64_t limit = (uint64_t)eq->cma_r2 + (eq->cma_r2 >> 1);
            eq->level_ok[position / QUARTER_SPAN + 1] = eq->level_sum <= limit;
            eq->level_sum = 0;
        }
    }

    if (is_slot(eq, position) && (position & 1)) {
        uint32_t pw = (uint32_t)((int64_t)y.re * y.re + (int64_t)y.im * y.im);
        int64_t d = (int64_t)eq->cma_r2 - (int64_t)pw;
        int64_t k = nzc_eng_sat16(nzc_eng_asr(d, 12), NULL);
        eq->e_cma[position].re = nzc_eng_sat16(nzc_eng_asr(y.re * k + (1 << 14), 15), NULL);
        eq->e_cma[position].im = nzc_eng_sat16(nzc_eng_asr(y.im * k + (1 << 14), 15), NULL);
    }

    if (evt) {
        evt->eq_div = 0;
        for (int half = 0; half < 2; half++) {
            if (position == HALF_SPAN * half + HALF_SPAN - 1 && eq->div_fired[half]) evt->eq_div = 1;
        }
        evt->eq_acq = eq->acq;
    }
    return y;
}

void nzc_eq_taps(const nzc_eq_t *eq, int32_t taps[NZC_EQ_TAPS][2])
{
    memcpy(taps, eq->w, sizeof(eq->w));
}

void nzc_eq_end(nzc_eq_t *eq, uint64_t eq_state_out[NZC_EQ_STATE_WORDS])
{
    for (int t = eq->time + 1; t <= NZC_EQ_TAIL; t++) eq_time(eq, t);

    for (int w = 0; w < 7; w++) {
        nzc_ctx_eq_state_taps_t taps = {.rail0 = (uint32_t)*tap_rail(eq, 3 * w),
                                        .rail1 = (uint32_t)*tap_rail(eq, 3 * w + 1),
                                        .rail2 = (uint32_t)*tap_rail(eq, 3 * w + 2)};
        eq_state_out[w] = nzc_ctx_eq_state_taps_pack(&taps);
    }
    {
        nzc_ctx_eq_state_mode_t mode = {.rail = (uint32_t)*tap_rail(eq, 21),
                                        .mode = (uint64_t)eq->mode,
                                        .acq = (uint64_t)eq->acq,
                                        .run_dd = (uint64_t)eq->run_dd,
                                        .run_nd = (uint64_t)eq->run_nd,
                                        .div_count = (uint64_t)eq->div_count,
                                        .level = (uint64_t)eq->level_ok[NZC_EQ_QUARTERS]};
        eq_state_out[7] = nzc_ctx_eq_state_mode_pack(&mode);
    }
    for (int j = 0; j < NZC_EQ_HISTORY / 2; j++) {
        nzc_cplx_t newer = sample_at(eq, NZC_JOB_OUTPUTS - 1 - 2 * j);
        nzc_cplx_t older = sample_at(eq, NZC_JOB_OUTPUTS - 2 - 2 * j);
        nzc_ctx_eq_state_line_t line = {.sample0_im = (uint16_t)newer.im,
                                        .sample0_re = (uint16_t)newer.re,
                                        .sample1_im = (uint16_t)older.im,
                                        .sample1_re = (uint16_t)older.re};
        eq_state_out[8 + j] = nzc_ctx_eq_state_line_pack(&line);
    }
}

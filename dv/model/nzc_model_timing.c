#include "nzc_model_engine.h"

#define LOOP_LATENCY 24
#define LIMIT_SHIFT 6

static int64_t clamp64(int64_t value, int64_t low, int64_t high)
{
    return value < low ? low : (value > high ? high : value);
}

static int16_t interp_rail(int32_t ym1, int32_t y0, int32_t y1, int32_t y2, uint32_t u, uint32_t *saturations)
{
    int64_t b1 = y1 - ym1;
    int64_t b2 = 2 * ym1 - 5 * y0 + 4 * y1 - y2;
    int64_t b3 = -ym1 + 3 * y0 - 3 * y1 + y2;
    int64_t p3 = nzc_eng_asr(b3 * (int64_t)u + (1 << 15), 16);
    int64_t s2 = b2 + p3;
    int64_t p2 = nzc_eng_asr(s2 * (int64_t)u + (1 << 15), 16);
    int64_t s1 = b1 + p2;
    int64_t p1 = nzc_eng_asr(s1 * (int64_t)u + (1 << 15), 16);
    return nzc_eng_sat16(y0 + nzc_eng_asr(p1 + 1, 1), saturations);
}

static int32_t absolute(int32_t value)
{
    return value < 0 ? -value : value;
}

/* larger rail plus a share of the smaller, within -3.0% and +0.8% of |z| at every angle */
static int32_t magnitude(nzc_cplx_t z)
{
    int32_t x = absolute(z.re);
    int32_t y = absolute(z.im);
    int32_t high = x > y ? x : y;
    int32_t low = x > y ? y : x;
    return 4 * low > high ? high - (high >> 3) + (low >> 1) : high;
}

void nzc_timing_begin(nzc_timing_t *t, const nzc_eng_ctx_t *ctx, const nzc_token_t *token, const nzc_mf_out_t *in,
                      nzc_timing_out_t *out)
{
    const uint64_t *cfg = ctx->cfg[NZC_BANK_TIMING];
    const uint64_t *state = ctx->state[NZC_BANK_TIMING];
    int initial = token->fresh || token->ctx_lost;
    nzc_ctx_timing_cfg_loop_t loop = nzc_ctx_timing_cfg_loop_unpack(cfg[0]);
    nzc_ctx_timing_cfg_shift_t shift = nzc_ctx_timing_cfg_shift_unpack(cfg[1]);
    nzc_ctx_timing_state_phase_t phase = nzc_ctx_timing_state_phase_unpack(state[0]);
    nzc_ctx_timing_state_filter_t filter = nzc_ctx_timing_state_filter_unpack(state[1]);
    nzc_ctx_timing_state_centre_t centre = nzc_ctx_timing_state_centre_unpack(state[2]);

    t->step = (uint32_t)loop.step;
    t->kp = (uint32_t)loop.kp;
    t->ki = (uint32_t)loop.ki;
    t->kp_shift = (int)shift.kp_shift;
    t->ki_shift = (int)shift.ki_shift;
    t->lock_shift = (int)shift.lock_shift;
    t->unlock_shift = (int)shift.unlock_shift;
    t->loop_enable = (int)shift.loop_enable;
    t->kp_track = (int)shift.kp_track;
    t->ki_track = (int)shift.ki_track;
    t->lim = t->step >> LIMIT_SHIFT;
    t->oqpsk = nzc_eng_build.has_oqpsk && token->modulation == NZC_MOD_OQPSK;
    t->latency = t->oqpsk ? NZC_TIMING_OQPSK_LATENCY + (nzc_eng_build.has_eq ? NZC_EQ_LATENCY : 0) : LOOP_LATENCY;
    t->close = token->job.flags.close;
    t->in = in;
    t->out = out;
    for (int w = 0; w < 3; w++) t->state_loaded[w] = state[w];
    out->saturations = 0;
    out->resume = token->job.resume;
    out->timing_lock_next = initial ? 0 : (int)phase.lock;
    if (initial) {
        t->mu = 0;
        t->lock = 0;
        t->integ = 0;
        t->v = 0;
        t->cp.re = 0;
        t->cp.im = 0;
    } else {
        t->mu = (uint32_t)phase.mu;
        t->lock = (int)phase.lock;
        t->integ = nzc_eng_sext(filter.integral, 32);
        t->v = nzc_eng_sext(filter.v, 32);
        t->cp.re = (int16_t)centre.centre_re;
        t->cp.im = (int16_t)centre.centre_im;
    }
    t->integ = clamp64(t->integ, -t->lim, t->lim);
    t->v = clamp64(t->v, -t->lim, t->lim);
    t->v_loaded = t->v;

    /* tracking gains while the loaded lock flag is set */
    if (t->lock) {
        t->kp_shift += t->kp_track;
        t->ki_shift += t->ki_track;
    }
    for (int k = 0; k < NZC_JOB_OUTPUTS; k++) t->has_error[k] = 0;
    t->n = 0;
    t->sum_all = t->sum_odd = t->sum_even = t->sum_metric = 0;
}

/* one pi loop update; v' first used by output k + latency */
static void timing_loop(nzc_timing_t *t, int k, int64_t e)
{
    int64_t tp = nzc_eng_asr(e * (int64_t)t->kp, t->kp_shift);
    int64_t ti = nzc_eng_asr(e * (int64_t)t->ki, t->ki_shift);
    t->integ = clamp64(t->integ + ti, -t->lim, t->lim);
    t->v = clamp64(t->integ + tp, -t->lim, t->lim);
    t->v_after[k] = t->v;
    t->has_error[k] = 1;
}

nzc_cplx_t nzc_timing_step(nzc_timing_t *t, int k)
{
    nzc_timing_out_t *out = t->out;
    /* v in effect: latest error at kc <= k - latency */
    int64_t v_k = t->v_loaded;
    for (int kc = k - t->latency; kc >= 0; kc--) {
        if (t->has_error[kc]) {
            v_k = t->v_after[kc];
            break;
        }
    }

    uint32_t u = (t->mu >> 14) & 0xffff;
    int base = (int)t->n;
    nzc_cplx_t w[4];
    for (int j = 0; j < 4; j++) {
        int index = base + j;
        if (index < t->in->count) {
            w[j] = t->in->z[index];
        } else {
            w[j].re = 0;
            w[j].im = 0;
        }
    }
    nzc_cplx_t z;
    z.re = interp_rail(w[0].re, w[1].re, w[2].re, w[3].re, u, &out->saturations);
    z.im = interp_rail(w[0].im, w[1].im, w[2].im, w[3].im, u, &out->saturations);
    out->z[k] = z;

    /* offset qpsk keeps the rail sum for S, its M comes from nzc_carrier */
    int32_t a = magnitude(z);
    t->sum_all += t->oqpsk ? absolute(z.re) + absolute(z.im) : a;
    if (k & 1)
        t->sum_odd += a;
    else
        t->sum_even += a;

    /* gardner error at centres */
    if (k & 1) {
        nzc_cplx_t prev = (k == 1) ? t->cp : out->z[k - 2];
        nzc_cplx_t mid = out->z[k - 1];
        int64_t e_raw = (int64_t)(prev.re - z.re) * mid.re + (int64_t)(prev.im - z.im) * mid.im;
        int64_t e = nzc_eng_sat16(nzc_eng_asr(e_raw + (1 << 15), 16), &out->saturations);
        if (t->loop_enable && !t->oqpsk) timing_loop(t, k, e);
    }

    /* next position */
    uint64_t sum = (uint64_t)t->mu + (uint32_t)((int64_t)t->step + v_k);
    sum &= 0xffffffffu;
    t->n += (uint32_t)(sum >> 30);
    t->mu = (uint32_t)(sum & 0x3fffffffu);
    return z;
}

void nzc_timing_feedback(nzc_timing_t *t, int k, int16_t err, int32_t metric)
{
    if (!t->oqpsk || t->close) return;
    if (t->loop_enable) timing_loop(t, k, err);
    t->sum_metric += metric;
}

void nzc_timing_end(nzc_timing_t *t, uint64_t timing_state_out[3])
{
    nzc_timing_out_t *out = t->out;
    for (int w = 0; w < 3; w++) timing_state_out[w] = t->state_loaded[w];
    if (t->close) return;
    out->resume = (uint16_t)((out->resume + t->n) & (NZC_BUF_SAMPLES - 1));

    /* lock decision at the job end */
    {
        int64_t s = t->sum_all & ((INT64_C(1) << 26) - 1);
        int64_t m = t->oqpsk ? t->sum_metric : t->sum_odd - t->sum_even;
        if (!t->lock && m > (s >> t->lock_shift))
            t->lock = 1;
        else if (t->lock && m <= (s >> t->unlock_shift))
            t->lock = 0;
    }
    out->timing_lock_next = t->lock;

    {
        nzc_ctx_timing_state_phase_t phase = {.mu = t->mu, .lock = (uint64_t)t->lock};
        nzc_ctx_timing_state_filter_t filter = {.integral = (uint64_t)t->integ, .v = (uint64_t)t->v};
        nzc_ctx_timing_state_centre_t centre = {.centre_im = (uint64_t)(uint16_t)out->z[NZC_JOB_OUTPUTS - 1].im,
                                                .centre_re = (uint64_t)(uint16_t)out->z[NZC_JOB_OUTPUTS - 1].re};
        timing_state_out[0] = nzc_ctx_timing_state_phase_pack(&phase);
        timing_state_out[1] = nzc_ctx_timing_state_filter_pack(&filter);
        timing_state_out[2] = nzc_ctx_timing_state_centre_pack(&centre);
    }
}

void nzc_timing(const nzc_eng_ctx_t *ctx, const nzc_token_t *token, const nzc_mf_out_t *in,
                uint64_t timing_state_out[3], nzc_timing_out_t *out)
{
    static nzc_timing_t t;
    nzc_timing_begin(&t, ctx, token, in, out);
    if (!t.close)
        for (int k = 0; k < NZC_JOB_OUTPUTS; k++) nzc_timing_step(&t, k);
    nzc_timing_end(&t, timing_state_out);
}

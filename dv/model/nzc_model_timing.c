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

void nzc_timing(const nzc_eng_ctx_t *ctx, const nzc_token_t *token, const nzc_mf_out_t *in,
                uint64_t timing_state_out[3], nzc_timing_out_t *out)
{
    const uint64_t *cfg = ctx->cfg[NZC_BANK_TIMING];
    const uint64_t *state = ctx->state[NZC_BANK_TIMING];
    uint32_t step = (uint32_t)nzc_eng_field(cfg[0], 0, 32);
    uint32_t kp = (uint32_t)nzc_eng_field(cfg[0], 32, 16);
    uint32_t ki = (uint32_t)nzc_eng_field(cfg[0], 48, 16);
    int kp_shift = (int)nzc_eng_field(cfg[1], 0, 5);
    int ki_shift = (int)nzc_eng_field(cfg[1], 8, 5);
    int lock_shift = (int)nzc_eng_field(cfg[1], 16, 4);
    int unlock_shift = (int)nzc_eng_field(cfg[1], 20, 4);
    int loop_enable = (int)nzc_eng_field(cfg[1], 24, 1);
    int64_t lim = step >> LIMIT_SHIFT;
    int initial = token->fresh || token->ctx_lost;
    uint32_t mu;
    int lock;
    int64_t integ, v;
    nzc_cplx_t cp;
    /* v' of the error at centre k, by k */
    int64_t v_after[NZC_JOB_OUTPUTS];
    int has_error[NZC_JOB_OUTPUTS];
    int64_t v_loaded;
    uint32_t n = 0;
    int64_t sum_all = 0, sum_odd = 0, sum_even = 0;

    for (int w = 0; w < 3; w++) timing_state_out[w] = state[w];
    out->saturations = 0;
    out->resume = token->job.resume;
    out->timing_lock_next = initial ? 0 : (int)nzc_eng_field(state[0], 32, 1);
    if (token->job.flags.close) return;

    if (initial) {
        mu = 0;
        lock = 0;
        integ = 0;
        v = 0;
        cp.re = 0;
        cp.im = 0;
    } else {
        mu = (uint32_t)nzc_eng_field(state[0], 0, 30);
        lock = (int)nzc_eng_field(state[0], 32, 1);
        integ = nzc_eng_sext(state[1], 32);
        v = nzc_eng_sext(state[1] >> 32, 32);
        cp.re = (int16_t)nzc_eng_field(state[2], 16, 16);
        cp.im = (int16_t)nzc_eng_field(state[2], 0, 16);
    }
    integ = clamp64(integ, -lim, lim);
    v = clamp64(v, -lim, lim);
    v_loaded = v;
    for (int k = 0; k < NZC_JOB_OUTPUTS; k++) has_error[k] = 0;

    for (int k = 0; k < NZC_JOB_OUTPUTS; k++) {
        /* v in effect: latest error at centre kc <= k - 24 */
        int64_t v_k = v_loaded;
        for (int kc = k - LOOP_LATENCY; kc >= 0; kc--) {
            if (has_error[kc]) {
                v_k = v_after[kc];
                break;
            }
        }

        uint32_t u = (mu >> 14) & 0xffff;
        int base = (int)n;
        nzc_cplx_t w[4];
        for (int j = 0; j < 4; j++) {
            int index = base + j;
            if (index < in->count) {
                w[j] = in->z[index];
            } else {
                w[j].re = 0;
                w[j].im = 0;
            }
        }
        nzc_cplx_t z;
        z.re = interp_rail(w[0].re, w[1].re, w[2].re, w[3].re, u, &out->saturations);
        z.im = interp_rail(w[0].im, w[1].im, w[2].im, w[3].im, u, &out->saturations);
        out->z[k] = z;

        int32_t a = absolute(z.re) + absolute(z.im);
        sum_all += a;
        if (k & 1)
            sum_odd += a;
        else
            sum_even += a;

        /* gardner error at centres */
        if (k & 1) {
            nzc_cplx_t prev = (k == 1) ? cp : out->z[k - 2];
            nzc_cplx_t mid = out->z[k - 1];
            int64_t e_raw = (int64_t)(prev.re - z.re) * mid.re + (int64_t)(prev.im - z.im) * mid.im;
            int64_t e = nzc_eng_sat16(nzc_eng_asr(e_raw + (1 << 15), 16), &out->saturations);
            if (loop_enable && token->modulation != NZC_MOD_OQPSK) {
                int64_t tp = nzc_eng_asr(e * (int64_t)kp, kp_shift);
                int64_t ti = nzc_eng_asr(e * (int64_t)ki, ki_shift);
                integ = clamp64(integ + ti, -lim, lim);
                v = clamp64(integ + tp, -lim, lim);
                v_after[k] = v;
                has_error[k] = 1;
            }
        }

        /* next position */
        uint64_t sum = (uint64_t)mu + (uint32_t)((int64_t)step + v_k);
        sum &= 0xffffffffu;
        n += (uint32_t)(sum >> 30);
        mu = (uint32_t)(sum & 0x3fffffffu);
    }

    out->resume = (uint16_t)((token->job.resume + n) & (NZC_BUF_SAMPLES - 1));

    /* lock decision at the job end */
    {
        int64_t s = sum_all & ((INT64_C(1) << 26) - 1);
        int64_t m = sum_odd - sum_even;
        if (!lock && m > (s >> lock_shift))
            lock = 1;
        else if (lock && m <= (s >> unlock_shift))
            lock = 0;
    }
    out->timing_lock_next = lock;

    timing_state_out[0] = (uint64_t)mu | ((uint64_t)lock << 32);
    timing_state_out[1] = (uint64_t)(uint32_t)integ | ((uint64_t)(uint32_t)v << 32);
    timing_state_out[2] = ((uint64_t)(uint16_t)out->z[NZC_JOB_OUTPUTS - 1].re << 16) |
                          (uint64_t)(uint16_t)out->z[NZC_JOB_OUTPUTS - 1].im;
}

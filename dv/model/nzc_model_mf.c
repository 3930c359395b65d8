#include "nzc_model_engine.h"

#define MF_TAPS 41
#define MF_HALF 20
#define AGC_BLOCK 64
#define AGC_BLOCKS 8
#define AGC_LATENCY 32

nzc_eng_build_t nzc_eng_build = {0, 1};

int16_t nzc_eng_sat16(int64_t value, uint32_t *saturations)
{
    if (value > 32767) {
        if (saturations) (*saturations)++;
        return 32767;
    }
    if (value < -32768) {
        if (saturations) (*saturations)++;
        return -32768;
    }
    return (int16_t)value;
}

int64_t nzc_eng_asr(int64_t value, int shift)
{
    if (shift <= 0) return value;
    if (shift >= 63) return value < 0 ? -1 : 0;
    /* floor division by 2^shift */
    return value >= 0 ? value >> shift : -((-value + ((int64_t)1 << shift) - 1) >> shift);
}

int64_t nzc_eng_sext(uint64_t value, int width)
{
    uint64_t sign = UINT64_C(1) << (width - 1);
    value &= (width >= 64) ? ~UINT64_C(0) : ((UINT64_C(1) << width) - 1);
    return (int64_t)((value ^ sign) - sign);
}

static int16_t mf_rail(const int16_t coef[MF_HALF + 1], const int32_t x[MF_TAPS], uint32_t *saturations)
{
    int64_t acc = (int64_t)coef[MF_HALF] * x[MF_HALF];
    for (int j = 0; j < MF_HALF; j++) acc += (int64_t)coef[j] * (x[j] + x[MF_TAPS - 1 - j]);
    return nzc_eng_sat16(nzc_eng_asr(acc + (1 << 14), 15), saturations);
}

void nzc_mf(const nzc_eng_ctx_t *ctx, const nzc_token_t *token, const nzc_cplx_t *buffer, uint64_t *mf_state_out,
            nzc_mf_out_t *out)
{
    const uint64_t *cfg = ctx->cfg[NZC_BANK_MF];
    nzc_ctx_mf_cfg_agc_t agc = nzc_ctx_mf_cfg_agc_unpack(cfg[1]);
    nzc_ctx_mf_state_gain_t saved = nzc_ctx_mf_state_gain_unpack(ctx->state[NZC_BANK_MF][0]);
    int16_t coef[MF_HALF + 1];
    uint32_t target = (uint32_t)agc.agc_target;
    uint16_t init_gain = (uint16_t)agc.agc_init_gain;
    int step_shift = (int)agc.agc_step_shift;
    int tol_shift = (int)agc.agc_tol_shift;
    int enable = (int)agc.agc_enable;
    /* a job with loss of signal holds the gain it loaded */
    int hold = token->job.flags.los;
    /* a job that starts from the initial gain doubles or halves it while the power is 6 db off the target */
    int coarse = token->fresh || token->ctx_lost;
    uint16_t resume = token->job.resume;
    uint32_t gain;
    uint32_t pending_gain = 0;
    int pending_at = -1;
    uint64_t block_sum = 0;

    for (int w = 0; w < 5; w++) {
        nzc_ctx_mf_cfg_coef_t word = nzc_ctx_mf_cfg_coef_unpack(cfg[2 + w]);
        coef[4 * w] = (int16_t)word.coef0;
        coef[4 * w + 1] = (int16_t)word.coef1;
        coef[4 * w + 2] = (int16_t)word.coef2;
        coef[4 * w + 3] = (int16_t)word.coef3;
    }
    coef[20] = (int16_t)nzc_ctx_mf_cfg_centre_unpack(cfg[7]).coef;

    out->count = 0;
    out->saturations = 0;
    *mf_state_out = ctx->state[NZC_BANK_MF][0];
    if (token->job.flags.close) return;

    gain = (token->fresh || token->ctx_lost || !enable) ? init_gain : (uint32_t)saved.gain;

    for (int i = 0; i < NZC_MF_OUTPUTS; i++) {
        /* y[r - 1 + i] from x[r - 41 + i] .. x[r - 1 + i], newest first */
        int32_t xr[MF_TAPS], xi[MF_TAPS];
        for (int j = 0; j < MF_TAPS; j++) {
            nzc_cplx_t s = buffer[(uint16_t)(resume - 1 + i - j) & (NZC_BUF_SAMPLES - 1)];
            xr[j] = s.re;
            xi[j] = s.im;
        }
        int16_t mre = mf_rail(coef, xr, &out->saturations);
        int16_t mim = mf_rail(coef, xi, &out->saturations);

        if (i == pending_at) gain = pending_gain;
        nzc_cplx_t z;
        z.re = nzc_eng_sat16(nzc_eng_asr((int64_t)mre * gain + (1 << 9), 10), &out->saturations);
        z.im = nzc_eng_sat16(nzc_eng_asr((int64_t)mim * gain + (1 << 9), 10), &out->saturations);
        out->z[i] = z;
        out->count = i + 1;

        if (i < AGC_BLOCK * AGC_BLOCKS) {
            block_sum += (uint64_t)((int32_t)z.re * z.re) + (uint64_t)((int32_t)z.im * z.im);
            if ((i % AGC_BLOCK) == AGC_BLOCK - 1) {
                uint64_t mean = (block_sum >> 6) & 0xffffffffu;
                uint64_t hi = (uint64_t)target + (target >> tol_shift);
                uint64_t lo = (uint64_t)target - (target >> tol_shift);
                /* the decided gain is the one in effect at the end of the block */
                uint32_t current = (pending_at > i) ? pending_gain : gain;
                uint32_t d = current >> step_shift;
                uint32_t next = current;
                if (d < 1) d = 1;
                if (coarse && mean > ((uint64_t)target << 2))
                    next = (current >> 1) ? current >> 1 : 1;
                else if (coarse && mean < (target >> 2))
                    next = (current << 1) > 65535 ? 65535 : (current << 1) ? current << 1 : 1;
                else if (mean > hi)
                    next = (current > d) ? current - d : 1;
                else if (mean < lo)
                    next = (current + d > 65535) ? 65535 : current + d;
                if (enable && !hold) {
                    pending_gain = next;
                    pending_at = i + 1 + AGC_LATENCY;
                }
                block_sum = 0;
            }
        }
    }

    /* saved gain is the one decided after block 7, whether or not it took effect inside the job */
    saved.gain = !enable ? init_gain : (pending_at >= 0) ? pending_gain : gain;
    *mf_state_out = nzc_ctx_mf_state_gain_pack(&saved);
}

#include <string.h>

#include "nzc_model_engine.h"

/* one job of one carrier through the five stages, stage 3 only when the build has the equalizer */
int nzc_model_engine_job(nzc_eng_ctx_t *ctx, const nzc_job_t *job, const nzc_cplx_t buffer[NZC_BUF_SAMPLES],
                         nzc_eng_job_out_t *out)
{
    static nzc_mf_out_t mf;
    nzc_token_t token;
    static nzc_timing_t timing;
    static nzc_carrier_t carrier;
    static nzc_eq_t eq;
    nzc_frame_t frame;
    uint64_t mf_state;
    uint64_t timing_state[3];
    uint64_t carrier_state[NZC_CARRIER_STATE_WORDS];
    uint64_t eq_state[NZC_EQ_STATE_WORDS];
    uint64_t frame_state[NZC_FRAME_STATE_WORDS];
    nzc_frame_fb_t fb = {0, 0, 0, 0, 0, 0, 0, 0, 0};

    memset(&token, 0, sizeof(token));
    token.job = *job;
    token.modulation = (int)nzc_ctx_mf_cfg_job_unpack(ctx->cfg[NZC_BANK_MF][0]).modulation;
    token.fresh = job->flags.epoch || job->flags.ctx_reset;
    token.ctx_lost = 0;
    token.timing_lock = token.fresh ? 0 : (int)nzc_ctx_timing_state_phase_unpack(ctx->state[NZC_BANK_TIMING][0]).lock;
    out->token = token;

    nzc_mf(ctx, &token, buffer, &mf_state, &mf);
    nzc_timing_begin(&timing, ctx, &token, &mf, &out->timing);

    /* timing, equalizer, carrier and frame one position at a time: the offset-qpsk error of the symbol
       output at p (I centre p - 2) returns to the timing loop, the decision-directed error of p to the
       equalizer */
    nzc_frame_begin(&frame, ctx, &token, out->entry, NZC_JOB_OUT_MAX);
    if (!job->flags.close) {
        if (nzc_eng_build.has_eq) nzc_eq_begin(&eq, ctx, &token, nzc_eng_build.has_oqpsk, 0);
        nzc_carrier_begin(&carrier, ctx, &token);
        for (int p = 0; p < NZC_JOB_OUTPUTS; p++) {
            nzc_cplx_t y = nzc_timing_step(&timing, p);
            nzc_eq_evt_t evt = {0, 0};
            if (nzc_eng_build.has_eq) y = nzc_eq_step(&eq, p, y, &evt);
            out->eq[p] = y;
            out->eq_evt[p] = evt;
            nzc_cplx_t z = nzc_carrier_step(&carrier, p, y, &fb);
            if (carrier.timing_fb_valid)
                nzc_timing_feedback(&timing, p - 2, carrier.timing_fb_err, carrier.timing_fb_metric);
            if (nzc_eng_build.has_eq && carrier.eq_err_valid)
                nzc_eq_error(&eq, p, carrier.eq_err, carrier.eq_err_dd, carrier.eq_err_known);
            out->symbols[p] = z;
            int stage_evt = (carrier.carrier_drop ? NZC_EVT_CARRIER_DROP : 0) | (evt.eq_acq ? NZC_EVT_EQ_ACQ : 0) |
                            (evt.eq_div ? NZC_EVT_EQ_DIV : 0);
            nzc_frame_step_evt(&frame, p, z, stage_evt, &fb);
        }
        /* a check ending at position 511 still lands at 528, before the capture, so it is saved */
        if (fb.valid) nzc_carrier_feedback(&carrier, &fb);
        nzc_carrier_end(&carrier, carrier_state);
        if (nzc_eng_build.has_eq) nzc_eq_end(&eq, eq_state);
    }
    nzc_timing_end(&timing, timing_state);
    out->resume = out->timing.resume;
    nzc_frame_end(&frame, frame_state, &out->status);
    out->count = frame.out_count;
    out->sat[NZC_BANK_MF] = mf.saturations;
    out->sat[NZC_BANK_TIMING] = out->timing.saturations;
    out->sat[NZC_BANK_EQ] = (nzc_eng_build.has_eq && !job->flags.close) ? eq.saturations : 0;
    out->sat[NZC_BANK_CARRIER] = job->flags.close ? 0 : carrier.saturations;
    out->sat[NZC_BANK_FRAME] = frame.saturations;

    /* saves: a close job writes no MF, TIMING, EQ or CARRIER state */
    if (!job->flags.close) {
        ctx->state[NZC_BANK_MF][0] = mf_state;
        for (int w = 0; w < 3; w++) ctx->state[NZC_BANK_TIMING][w] = timing_state[w];
        for (int w = 0; w < (nzc_eng_build.has_oqpsk ? 3 : 2); w++)
            ctx->state[NZC_BANK_CARRIER][w] = carrier_state[w];
        if (nzc_eng_build.has_eq)
            for (int w = 0; w < NZC_EQ_STATE_WORDS; w++) ctx->state[NZC_BANK_EQ][w] = eq_state[w];
    }
    for (int w = 0; w < NZC_FRAME_STATE_WORDS; w++) ctx->state[NZC_BANK_FRAME][w] = frame_state[w];
    return out->count;
}

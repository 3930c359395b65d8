#include <string.h>

#include "nzc_model_engine.h"

int nzc_model_engine_job(nzc_eng_ctx_t *ctx, const nzc_job_t *job, const nzc_cplx_t buffer[NZC_BUF_SAMPLES],
                         nzc_eng_job_out_t *out)
{
    return nzc_model_engine_job_dbe(ctx, NULL, job, buffer, out, NULL);
}

static int marked(const uint8_t *marks, int count)
{
    int found = 0;
    for (int w = 0; w < count; w++) found |= marks[w];
    return found;
}

static int mark_bits(const uint8_t *marks, int count)
{
    int bits = 0;
    for (int w = 0; w < count; w++)
        if (marks[w]) bits |= 1 << w;
    return bits;
}

/* one job of one carrier through the five stages, stage 3 only when the build has the equalizer */
int nzc_model_engine_job_dbe(nzc_eng_ctx_t *ctx, nzc_eng_dbe_t *dbe, const nzc_job_t *job,
                             const nzc_cplx_t buffer[NZC_BUF_SAMPLES], nzc_eng_job_out_t *out,
                             nzc_eng_dbe_seen_t *seen)
{
    static nzc_mf_out_t mf;
    static nzc_eng_ctx_t loaded;
    static const nzc_eng_dbe_t intact = {{{0}}, {{0}}, {{0}}};
    nzc_token_t token;
    nzc_token_t mf_token;
    nzc_token_t timing_token;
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

    int fresh = job->flags.epoch || job->flags.ctx_reset;
    int close = job->flags.close;
    int carrier_words = nzc_eng_build.has_oqpsk ? 3 : 2;
    int eq_read = nzc_eng_build.has_eq && !close;
    int state_read = !fresh;
    int mf_state_dbe, timing_state_dbe, eq_state_dbe, frame_cfg_dbe, frame_state_dbe;
    int carrier_lost[NZC_CARRIER_STATE_WORDS] = {0, 0, 0};
    nzc_eng_dbe_seen_t found = {0, 0, 0};

    /* words read with a double-bit error: configuration is used as read, a state word not at all */
    const nzc_eng_dbe_t *marks = dbe ? dbe : &intact;
    loaded = *ctx;
    for (int b = 0; b < NZC_CTX_BANKS; b++)
        for (int w = 0; w < NZC_CTX_CFG_WORDS; w++)
            if (marks->cfg[b][w]) loaded.cfg[b][w] ^= marks->cfg_error[b][w];
    mf_state_dbe = state_read && marks->state[NZC_BANK_MF][0];
    timing_state_dbe = state_read && marked(marks->state[NZC_BANK_TIMING], 3);
    eq_state_dbe = eq_read && state_read && marked(marks->state[NZC_BANK_EQ], NZC_EQ_STATE_WORDS);
    if (!close && state_read)
        for (int w = 0; w < carrier_words; w++) carrier_lost[w] = marks->state[NZC_BANK_CARRIER][w];
    frame_cfg_dbe = mark_bits(marks->cfg[NZC_BANK_FRAME], 6);
    frame_state_dbe = mark_bits(marks->state[NZC_BANK_FRAME], NZC_FRAME_STATE_WORDS);
    found.cfg_dbe = marked(marks->cfg[NZC_BANK_MF], 8) || marked(marks->cfg[NZC_BANK_TIMING], 2) ||
                    (eq_read && marked(marks->cfg[NZC_BANK_EQ], 2)) ||
                    (!close && marked(marks->cfg[NZC_BANK_CARRIER], 2)) || frame_cfg_dbe;
    found.state_dbe = mf_state_dbe || timing_state_dbe || eq_state_dbe || carrier_lost[0] || carrier_lost[1] ||
                      carrier_lost[2] || frame_state_dbe;

    memset(&token, 0, sizeof(token));
    token.job = *job;
    token.modulation = (int)nzc_ctx_mf_cfg_job_unpack(loaded.cfg[NZC_BANK_MF][0]).modulation;
    token.fresh = fresh;
    token.ctx_lost = marked(marks->cfg[NZC_BANK_MF], 8) || marked(marks->cfg[NZC_BANK_TIMING], 2) || mf_state_dbe ||
                     timing_state_dbe;
    token.timing_lock =
        (fresh || timing_state_dbe) ? 0 : (int)nzc_ctx_timing_state_phase_unpack(loaded.state[NZC_BANK_TIMING][0]).lock;
    out->token = token;
    found.lost = token.ctx_lost || frame_cfg_dbe || frame_state_dbe;
    if (seen) *seen = found;

    /* the filter and timing stages take ctx_lost as an error on their own state reads only */
    mf_token = token;
    mf_token.ctx_lost = mf_state_dbe;
    timing_token = token;
    timing_token.ctx_lost = timing_state_dbe;
    nzc_mf(&loaded, &mf_token, buffer, &mf_state, &mf);
    nzc_timing_begin(&timing, &loaded, &timing_token, &mf, &out->timing);

    /* timing, equalizer, carrier and frame one position at a time: the offset-qpsk error of the symbol
       output at p (I centre p - 2) returns to the timing loop, the decision-directed error of p to the
       equalizer */
    nzc_frame_begin_dbe(&frame, &loaded, &token, out->entry, NZC_JOB_OUT_MAX, frame_cfg_dbe, frame_state_dbe);
    if (!job->flags.close) {
        if (nzc_eng_build.has_eq) nzc_eq_begin(&eq, &loaded, &token, nzc_eng_build.has_oqpsk, eq_state_dbe);
        nzc_carrier_load(&carrier, &token, loaded.cfg[NZC_BANK_CARRIER], loaded.state[NZC_BANK_CARRIER],
                         carrier_lost);
        for (int p = 0; p < NZC_JOB_OUTPUTS; p++) {
            nzc_cplx_t y = nzc_timing_step(&timing, p);
            nzc_eq_evt_t evt = {0, 0};
            if (nzc_eng_build.has_eq) y = nzc_eq_step(&eq, p, y, &evt);
            out->eq[p] = y;
            out->eq_evt[p] = evt;
            nzc_carrier_eq_event(&carrier, evt.eq_div, evt.eq_acq);
            nzc_cplx_t z = nzc_carrier_step(&carrier, p, y, &fb);
            if (carrier.timing_fb_valid)
                nzc_timing_feedback(&timing, p - 2, carrier.timing_fb_err, carrier.timing_fb_metric);
            if (nzc_eng_build.has_eq && carrier.eq_err_valid)
                nzc_eq_error(&eq, p, carrier.eq_err, carrier.eq_err_dd, carrier.eq_err_known);
            out->symbols[p] = z;
            int stage_evt = (carrier.carrier_drop ? NZC_EVT_CARRIER_DROP : 0) | (evt.eq_acq ? NZC_EVT_EQ_ACQ : 0) |
                            (evt.eq_div ? NZC_EVT_EQ_DIV : 0) | (carrier.carrier_slip ? NZC_EVT_CARRIER_SLIP : 0);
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
        for (int w = 0; w < carrier_words; w++) ctx->state[NZC_BANK_CARRIER][w] = carrier_state[w];
        if (nzc_eng_build.has_eq)
            for (int w = 0; w < NZC_EQ_STATE_WORDS; w++) ctx->state[NZC_BANK_EQ][w] = eq_state[w];
    }
    for (int w = 0; w < NZC_FRAME_STATE_WORDS; w++) ctx->state[NZC_BANK_FRAME][w] = frame_state[w];

    /* every saved word is written with a fresh code */
    if (dbe) {
        if (!job->flags.close) {
            dbe->state[NZC_BANK_MF][0] = 0;
            memset(dbe->state[NZC_BANK_TIMING], 0, 3);
            memset(dbe->state[NZC_BANK_CARRIER], 0, (size_t)carrier_words);
            if (nzc_eng_build.has_eq) memset(dbe->state[NZC_BANK_EQ], 0, NZC_EQ_STATE_WORDS);
        }
        memset(dbe->state[NZC_BANK_FRAME], 0, NZC_FRAME_STATE_WORDS);
    }
    return out->count;
}

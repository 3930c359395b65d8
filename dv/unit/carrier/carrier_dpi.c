#include <string.h>

#include "../../model/nzc_model_engine.h"

#ifdef __cplusplus
extern "C" {
#endif

#define FB_MAX 16

static nzc_carrier_t carrier;
static nzc_frame_fb_t fb_pending[FB_MAX];
static int fb_count;
static uint32_t sat_total;

static void feedback_until(int position)
{
    int kept = 0;
    for (int i = 0; i < fb_count; i++) {
        if (fb_pending[i].position < position)
            nzc_carrier_feedback(&carrier, &fb_pending[i]);
        else
            fb_pending[kept++] = fb_pending[i];
    }
    fb_count = kept;
}

void cm_carrier_job_start(int modulation, int fresh, int timing_lock, uint64_t cfg0, uint64_t cfg1, uint64_t st0,
                          uint64_t st1, uint64_t st2, int st0_dbe, int st1_dbe, int st2_dbe, int los,
                          int disc, int ctx_lost)
{
    nzc_token_t token;
    uint64_t cfg[2] = {cfg0, cfg1};
    uint64_t state[3] = {st0, st1, st2};
    int lost[3] = {st0_dbe, st1_dbe, st2_dbe};

    memset(&token, 0, sizeof(token));
    token.modulation = modulation;
    token.fresh = fresh;
    token.timing_lock = timing_lock;
    token.job.flags.los = (uint8_t)los;
    token.job.flags.disc = (uint8_t)disc;
    token.ctx_lost = (uint8_t)ctx_lost;
    nzc_eng_build.has_eq = 1;
    nzc_eng_build.has_oqpsk = 1;
    nzc_carrier_load(&carrier, &token, cfg, state, lost);
    fb_count = 0;
}

/* the check ending at position n; handed to the model before position n + 1 */
void cm_carrier_feedback(int n, int rotate, int rotation, int pilot, int phase, int gap, int span)
{
    nzc_frame_fb_t *fb = &fb_pending[fb_count++];
    memset(fb, 0, sizeof(*fb));
    fb->valid = 1;
    fb->rotation = rotate ? rotation : 0;
    fb->position = n;
    fb->pilot = pilot;
    fb->phase = phase;
    fb->gap = gap;
    fb->span = span;
}

uint32_t cm_carrier_sample(int p, int re, int im, int sym)
{
    nzc_cplx_t y, z;
    (void)sym;
    y.re = (int16_t)re;
    y.im = (int16_t)im;
    feedback_until(p);
    z = nzc_carrier_step(&carrier, p, y, NULL);
    return ((uint32_t)(uint16_t)z.re << 16) | (uint16_t)z.im;
}

/* event bits of the equalizer on the sample just stepped */
void cm_carrier_eq_event(int eq_div, int eq_acq) { nzc_carrier_eq_event(&carrier, eq_div, eq_acq); }

/* error to the equalizer for the sample just stepped; returns its valid bit */
int cm_carrier_eq_err(int *dd, int *known, int *re, int *im)
{
    *dd = carrier.eq_err_dd;
    *known = carrier.eq_err_known;
    *re = carrier.eq_err.re;
    *im = carrier.eq_err.im;
    return carrier.eq_err_valid;
}

int cm_carrier_drop(void) { return carrier.carrier_drop; }
int cm_carrier_slip(void) { return carrier.carrier_slip; }

/* offset-qpsk quarter turns of the job so far */
int cm_carrier_turns(void) { return carrier.turns; }

/* offset-qpsk timing error and metric of the sample just stepped; returns its valid bit */
int cm_carrier_timing_fb(int *err, int *metric)
{
    *err = carrier.timing_fb_err;
    *metric = carrier.timing_fb_metric;
    return carrier.timing_fb_valid;
}

void cm_carrier_job_end(int last, uint64_t *st0, uint64_t *st1, uint64_t *st2)
{
    uint64_t state[3];
    (void)last;
    feedback_until(NZC_JOB_OUTPUTS);
    nzc_carrier_end(&carrier, state);
    *st0 = state[0];
    *st1 = state[1];
    *st2 = state[2];
    sat_total += carrier.saturations;
}

int cm_carrier_sat(void)
{
    int value = (int)sat_total;
    sat_total = 0;
    return value;
}

#ifdef __cplusplus
}
#endif

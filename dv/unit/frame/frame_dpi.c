#include <stdint.h>
#include <string.h>

#include "../../model/nzc_model_engine.h"

#ifdef __cplusplus
extern "C" {
#endif

#define MAX_FB 16

static nzc_eng_ctx_t ctx;
static nzc_frame_t frame;
static nzc_entry_t out[NZC_JOB_OUT_MAX];
static nzc_eng_status_t status;
static uint64_t state_out[NZC_FRAME_STATE_WORDS];
static nzc_frame_fb_t fb_list[MAX_FB];
static int fb_count;

void fm_job_start(int carrier, int seq, int modulation, int fresh, int close, int disc, int ctx_lost,
                  int timing_lock, int los, int ovr, int overflow, long long unsigned base_ts,
                  int unsigned sample_number, int hb, const long long unsigned *cfg_words,
                  const long long unsigned *state_words, int cfg_dbe, int state_dbe)
{
    nzc_token_t token;

    memset(&token, 0, sizeof token);
    token.job.carrier = carrier;
    token.job.seq = seq;
    token.job.flags.close = close;
    token.job.flags.disc = disc;
    token.job.flags.epoch = fresh;
    token.job.flags.los = los;
    token.job.flags.ovr = ovr;
    token.job.flags.overflow = overflow;
    token.job.base_ts = base_ts;
    token.job.sample_number = sample_number;
    token.job.hb_count = hb;
    token.modulation = modulation;
    token.fresh = fresh;
    token.ctx_lost = ctx_lost;
    token.timing_lock = timing_lock;

    for (int w = 0; w < 6; w++) ctx.cfg[NZC_BANK_FRAME][w] = cfg_words[w];
    for (int w = 0; w < NZC_FRAME_STATE_WORDS; w++) ctx.state[NZC_BANK_FRAME][w] = state_words[w];
    fb_count = 0;
    nzc_frame_begin_dbe(&frame, &ctx, &token, out, NZC_JOB_OUT_MAX, cfg_dbe, state_dbe);
}

void fm_sample(int p, int re, int im, int evt)
{
    nzc_cplx_t z;
    nzc_frame_fb_t fb;

    z.re = (int16_t)re;
    z.im = (int16_t)im;
    nzc_frame_step_evt(&frame, p, z, evt, &fb);
    if (fb.valid && fb_count < MAX_FB) fb_list[fb_count++] = fb;
}

void fm_job_end(void) { nzc_frame_end(&frame, state_out, &status); }

int fm_out_count(void) { return frame.out_count; }

void fm_out_get(int i, int *kind, int unsigned *d0, int unsigned *d1, int unsigned *d2, int unsigned *d3)
{
    *kind = out[i].kind;
    *d0 = out[i].data[0];
    *d1 = out[i].data[1];
    *d2 = out[i].data[2];
    *d3 = out[i].data[3];
}

int fm_fb_count(void) { return fb_count; }
int fm_fb_pos(int i) { return fb_list[i].position; }
int fm_fb_rot(int i) { return fb_list[i].rotation; }
int fm_fb_pilot(int i) { return fb_list[i].pilot; }
int fm_fb_phase(int i) { return fb_list[i].phase; }
int fm_fb_gap(int i) { return fb_list[i].gap; }
int fm_fb_span(int i) { return fb_list[i].span; }

/* {carrier[28:25], timing_lock, carrier_lock, frame_lock, slip, timing_unlock, frame_loss, eq_reset,
   ctx_error, los, snr[15:0]}, the layout of nzc_eng_status_t */
int unsigned fm_status(void)
{
    uint32_t v = status.snr;
    v |= (uint32_t)status.los << 16;
    v |= (uint32_t)status.ctx_error << 17;
    v |= (uint32_t)status.eq_reset << 18;
    v |= (uint32_t)status.frame_loss << 19;
    v |= (uint32_t)status.timing_unlock << 20;
    v |= (uint32_t)status.slip << 21;
    v |= (uint32_t)status.frame_lock << 22;
    v |= (uint32_t)status.carrier_lock << 23;
    v |= (uint32_t)status.timing_lock << 24;
    v |= (uint32_t)status.carrier << 25;
    return v;
}

long long unsigned fm_state_word(int i) { return state_out[i]; }

int fm_sat(void) { return (int)frame.saturations; }

#ifdef __cplusplus
}
#endif

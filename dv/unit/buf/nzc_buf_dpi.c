/* the lane model of the buffer behind plain DPI-C arguments, one copy per testbench side and carrier */
#include <string.h>

#include "../../model/nzc_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define SIDES 2

typedef struct {
    nzc_buf_t buf;
    nzc_buf_cfg_t cfg_delay[3];
} lane_t;

static lane_t lanes[SIDES][NZC_MAX_CARRIERS];

static lane_t *lane_of(int side, int carrier)
{
    if (side < 0 || side >= SIDES || carrier < 0 || carrier >= NZC_MAX_CARRIERS)
        return 0;
    return &lanes[side][carrier];
}

void nzc_buf_dpi_reset(void)
{
    memset(lanes, 0, sizeof(lanes));
    for (int side = 0; side < SIDES; side++)
        for (int c = 0; c < NZC_MAX_CARRIERS; c++)
            nzc_model_buf_reset(&lanes[side][c].buf, c);
}

/* one cycle of one carrier, in the order of the system checker: epoch pulse, stop, then the sample with
   the settings of two cycles before */
int nzc_buf_dpi_cycle(int side, int carrier, int enable, int hb_count, unsigned step, int epoch, int valid, int re,
                      int im, int ovr, int gap, int sample_epoch, int los, unsigned long long timestamp)
{
    lane_t *lane = lane_of(side, carrier);
    nzc_buf_cfg_t cfg = {.enable = enable, .hb_count = hb_count, .step = step};
    nzc_tsmp_t sample;
    if (!lane)
        return 0;
    sample.smp.re = (int16_t)re;
    sample.smp.im = (int16_t)im;
    sample.ovr = (uint8_t)ovr;
    sample.gap = (uint8_t)gap;
    sample.epoch = (uint8_t)sample_epoch;
    return nzc_model_buf_step(&lane->buf, lane->cfg_delay, &cfg, epoch, valid ? &sample : 0, los, timestamp) > 0;
}

void nzc_buf_dpi_ctx(int side, int carrier, int seq)
{
    lane_t *lane = lane_of(side, carrier);
    if (lane)
        nzc_model_buf_ctx_reset(&lane->buf, (uint8_t)seq);
}

/* 0 with no job, 1 for a data job with its age, 2 for a close job */
int nzc_buf_dpi_offer(int side, int carrier, unsigned *age)
{
    lane_t *lane = lane_of(side, carrier);
    nzc_job_t job;
    if (!lane || !nzc_model_buf_ready(&lane->buf, &job))
        return 0;
    *age = job.age;
    return job.flags.close ? 2 : 1;
}

/* the descriptor of a grant; flags are packed as nzc_job_flags_t, close in bit 6 down to los in bit 0.
   returns -1 with no job, 0 for a close job and 1 for a data job */
int nzc_buf_dpi_grant(int side, int carrier, int *seq, int *flags, int *resume, unsigned *sample_number,
                      unsigned long long *base_ts, int *hb_count)
{
    lane_t *lane = lane_of(side, carrier);
    nzc_job_t job;
    int kind;
    if (!lane)
        return -1;
    kind = nzc_model_buf_grant(&lane->buf, &job);
    if (kind < 0)
        return kind;
    *seq = job.seq;
    *flags = job.flags.close << 6 | job.flags.disc << 5 | job.flags.epoch << 4 | job.flags.ctx_reset << 3 |
             job.flags.overflow << 2 | job.flags.ovr << 1 | job.flags.los;
    *resume = job.resume;
    *sample_number = job.sample_number;
    *base_ts = job.base_ts;
    *hb_count = job.hb_count;
    return kind;
}

void nzc_buf_dpi_done(int side, int carrier, int resume)
{
    lane_t *lane = lane_of(side, carrier);
    if (lane)
        nzc_model_buf_done(&lane->buf, (uint16_t)resume);
}

void nzc_buf_dpi_stat(int side, int carrier, unsigned *dropped_jobs, int *occupancy)
{
    lane_t *lane = lane_of(side, carrier);
    if (!lane)
        return;
    *dropped_jobs = lane->buf.dropped_jobs;
    *occupancy = (int)lane->buf.occupancy;
}

#ifdef __cplusplus
}
#endif

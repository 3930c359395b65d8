#include <string.h>

#include "nzc_model.h"

#define INDEX_MASK (NZC_BUF_SAMPLES - 1)

uint32_t nzc_model_buf_threshold(uint32_t step)
{
    uint64_t product = 520ull * step;
    return (uint32_t)((product + (1ull << 30) - 1) >> 30) + NZC_HISTORY + 3;
}

void nzc_model_buf_reset(nzc_buf_t *buf, int carrier)
{
    memset(buf, 0, sizeof(*buf));
    buf->carrier = carrier;
}

static nzc_buf_record_t *last_record(nzc_buf_t *buf)
{
    return buf->records ? &buf->record[buf->records - 1] : 0;
}

static void close_last(nzc_buf_t *buf)
{
    nzc_buf_record_t *last = last_record(buf);
    if (last)
        last->closed = 1;
}

static void free_samples(nzc_buf_t *buf, uint32_t count)
{
    buf->occupancy = count > buf->occupancy ? 0 : buf->occupancy - count;
}

/* a record removed before it gave a data job hands its flags to the record after it, or to the next
   segment when there is none */
static void hand_on(nzc_buf_t *buf, const nzc_buf_record_t *removed, nzc_buf_record_t *next)
{
    if (removed->granted)
        return;
    if (next) {
        next->epoch |= removed->epoch;
        next->overflow |= removed->overflow;
    } else {
        buf->next_epoch |= removed->epoch;
        buf->next_overflow |= removed->overflow;
    }
}

/* frees the samples from b up to the next record, or every written sample when the head is the last record */
static void remove_head(nzc_buf_t *buf)
{
    if (buf->records > 1)
        free_samples(buf, (uint32_t)((buf->record[1].start - (buf->record[0].start + buf->base)) & INDEX_MASK));
    else
        free_samples(buf, buf->occupancy);
    hand_on(buf, &buf->record[0], buf->records > 1 ? &buf->record[1] : 0);
    memmove(&buf->record[0], &buf->record[1], sizeof(buf->record[0]) * (NZC_BUF_RECORDS - 1));
    buf->records--;
    buf->base = 0;
    buf->job_offered = 0;
    buf->job_running = 0;
    buf->job_close = 0;
}

static void map_write(nzc_buf_map_t *map, uint16_t index, int bit)
{
    int block = index >> 8;
    int offset = index & 0xff;
    if (offset == 0) {
        map->flag[block] = (uint8_t)bit;
        map->offset[block] = 0;
    } else if (bit && !map->flag[block]) {
        map->flag[block] = 1;
        map->offset[block] = (uint8_t)offset;
    }
}

static int map_window(const nzc_buf_map_t *map, uint16_t first, uint16_t last)
{
    int block = first >> 8;
    int last_block = last >> 8;
    while (block != last_block) {
        if (map->flag[block])
            return 1;
        block = (block + 1) & 15;
    }
    return map->flag[last_block] && map->offset[last_block] <= (last & 0xff);
}

static void start_segment(nzc_buf_t *buf, const nzc_buf_cfg_t *cfg, uint64_t timestamp)
{
    nzc_buf_record_t *last = last_record(buf);
    nzc_buf_record_t *record;
    uint8_t epoch = buf->next_epoch;
    uint8_t overflow = buf->next_overflow;

    if (last && buf->records > 1 && !last->close && last->length < last->threshold) {
        record = last;
        epoch |= record->epoch;
        overflow |= record->overflow;
    } else {
        record = &buf->record[buf->records++];
    }
    memset(record, 0, sizeof(*record));
    record->start = buf->write_index;
    record->base_ts = timestamp;
    record->hb_count = cfg->hb_count;
    record->threshold = nzc_model_buf_threshold(cfg->step);
    record->epoch = epoch;
    record->overflow = overflow;
    buf->next_epoch = 0;
    buf->next_overflow = 0;
}

static int can_start(const nzc_buf_t *buf)
{
    const nzc_buf_record_t *last = buf->records ? &buf->record[buf->records - 1] : 0;
    if (buf->records < NZC_BUF_RECORDS)
        return 1;
    return last && buf->records > 1 && !last->close && last->length < last->threshold;
}

/* one taken sample; returns 1 when written, 0 when dropped */
int nzc_model_buf_sample(nzc_buf_t *buf, const nzc_buf_cfg_t *cfg, const nzc_tsmp_t *sample, int los,
                         uint64_t timestamp)
{
    nzc_buf_record_t *last;
    int open;

    if (sample->gap || sample->epoch)
        close_last(buf);
    if (sample->epoch)
        buf->next_epoch = 1;

    last = last_record(buf);
    open = last && !last->closed;
    if (buf->occupancy + 8u - (buf->write_index & 7u) > NZC_BUF_SAMPLES || (!open && !can_start(buf))) {
        close_last(buf);
        buf->next_overflow = 1;
        if (!buf->dropping && buf->dropped_jobs != UINT32_MAX)
            buf->dropped_jobs++;
        buf->dropping = 1;
        return 0;
    }
    buf->dropping = 0;

    if (!open)
        start_segment(buf, cfg, timestamp);
    last = last_record(buf);

    buf->ram[buf->write_index] = sample->smp;
    buf->written[buf->write_index] = 1;
    map_write(&buf->ovr_map, buf->write_index, sample->ovr);
    map_write(&buf->los_map, buf->write_index, los);
    buf->write_index = (uint16_t)((buf->write_index + 1) & INDEX_MASK);
    last->length++;
    buf->occupancy++;
    if (buf->occupancy > buf->high_water)
        buf->high_water = buf->occupancy;
    return 1;
}

void nzc_model_buf_epoch(nzc_buf_t *buf)
{
    close_last(buf);
    buf->next_epoch = 1;
}

/* one cycle of a lane: the epoch pulse, a STOP, then the sample (none when null), judged with the settings of
   two cycles before. returns 1 for a written sample, 0 for a dropped one and -1 for none */
int nzc_model_buf_step(nzc_buf_t *buf, nzc_buf_cfg_t delay[3], const nzc_buf_cfg_t *cfg, int epoch,
                       const nzc_tsmp_t *sample, int los, uint64_t timestamp)
{
    delay[2] = delay[1];
    delay[1] = delay[0];
    delay[0] = *cfg;
    if (epoch)
        nzc_model_buf_epoch(buf);
    if (buf->enable_q != cfg->enable)
        nzc_model_buf_enable(buf, &delay[2], cfg->enable);
    if (!sample || !cfg->enable)
        return -1;
    return nzc_model_buf_sample(buf, &delay[2], sample, los, timestamp);
}

/* a report names the job that lost its context; the flag goes on the job after it in the carrier's own
   order, and a report whose flagged job is among the last 128 granted is ignored */
void nzc_model_buf_ctx_reset(nzc_buf_t *buf, uint8_t seq)
{
    uint8_t next = (uint8_t)(seq + 1);
    if ((uint8_t)(next - buf->seq) < 128) {
        buf->ctx_pending = 1;
        buf->ctx_next = next;
    }
}

static int ctx_flag(const nzc_buf_t *buf)
{
    return buf->ctx_pending && buf->seq == buf->ctx_next;
}

void nzc_model_buf_enable(nzc_buf_t *buf, const nzc_buf_cfg_t *cfg, int enable)
{
    nzc_buf_record_t *last;
    if (buf->enable_q && !enable) {
        last = last_record(buf);
        if (!last) {
            last = &buf->record[buf->records++];
            memset(last, 0, sizeof(*last));
            last->start = buf->write_index;
            last->threshold = nzc_model_buf_threshold(cfg->step);
        } else if (!(buf->records == 1 || last->close || last->length >= last->threshold)) {
            buf->records--;
            hand_on(buf, &buf->record[buf->records], 0);
            last = last_record(buf);
        }
        last->closed = 1;
        last->close = 1;
    }
    buf->enable_q = enable;
}

/* moves the chain forward; returns 1 when a job is offered */
int nzc_model_buf_ready(nzc_buf_t *buf, nzc_job_t *job)
{
    for (;;) {
        nzc_buf_record_t *head;
        if (buf->records == 0 || buf->job_running)
            return 0;
        head = &buf->record[0];
        if (buf->job_offered)
            break;
        if (head->length >= buf->base + head->threshold) {
            buf->job_offered = 1;
            buf->job_close = 0;
            break;
        }
        if (!head->closed)
            return 0;
        if (head->close) {
            buf->job_offered = 1;
            buf->job_close = 1;
            break;
        }

        /* the head can give no further job */
        remove_head(buf);
    }

    if (job) {
        nzc_buf_record_t *head = &buf->record[0];
        memset(job, 0, sizeof(*job));
        job->carrier = buf->carrier;
        job->seq = buf->seq;
        job->flags.close = (uint8_t)buf->job_close;
        job->flags.ctx_reset = (uint8_t)ctx_flag(buf);
        if (!buf->job_close) {
            uint32_t last = buf->base + head->threshold - 1;
            uint16_t first_index = (uint16_t)((head->start + buf->base) & INDEX_MASK);
            uint16_t last_index = (uint16_t)((first_index + head->threshold - 1) & INDEX_MASK);
            job->resume = (uint16_t)((head->start + buf->base + NZC_HISTORY) & INDEX_MASK);
            job->sample_number = buf->base + NZC_HISTORY;
            job->base_ts = head->base_ts;
            job->hb_count = head->hb_count;
            job->threshold = head->threshold;
            job->flags.disc = buf->base == 0;
            job->flags.epoch = buf->base == 0 && head->epoch;
            job->flags.overflow = buf->base == 0 && head->overflow;
            job->flags.ovr = (uint8_t)map_window(&buf->ovr_map, first_index, last_index);
            job->flags.los = (uint8_t)map_window(&buf->los_map, first_index, last_index);
            job->age = (uint32_t)(head->base_ts + ((uint64_t)last << (head->hb_count + 2)));
        }
    }
    return 1;
}

/* grant of the offered job; returns 1 when the job is a data job */
int nzc_model_buf_grant(nzc_buf_t *buf, nzc_job_t *job)
{
    int close;
    if (!nzc_model_buf_ready(buf, job))
        return -1;
    close = buf->job_close;
    if (ctx_flag(buf))
        buf->ctx_pending = 0;
    buf->seq++;
    buf->job_offered = 0;
    if (close) {
        remove_head(buf);
        return 0;
    }
    buf->job_running = 1;
    buf->record[0].granted = 1;
    return 1;
}

/* the report of a close job arrives with no data job running and is ignored */
void nzc_model_buf_done(nzc_buf_t *buf, uint16_t resume)
{
    nzc_buf_record_t *head = &buf->record[0];
    uint32_t d;
    if (!buf->job_running)
        return;
    d = (uint32_t)((resume - (head->start + buf->base + NZC_HISTORY)) & INDEX_MASK);
    buf->base += d;
    free_samples(buf, d);
    buf->job_running = 0;
}

nzc_cplx_t nzc_model_buf_read(const nzc_buf_t *buf, uint16_t index, int *valid)
{
    index &= INDEX_MASK;
    if (valid)
        *valid = buf->written[index];
    return buf->ram[index];
}

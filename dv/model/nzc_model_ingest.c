#include <string.h>

#include "nzc_model.h"

#define HISTORY NZC_INGEST_HISTORY

static int64_t floor_shift(int64_t value, int shift)
{
    if (value >= 0)
        return value >> shift;
    return -((-value + ((1ll << shift) - 1)) >> shift);
}

static int16_t lane(uint64_t data, int index)
{
    return (int16_t)(uint16_t)(data >> (16 * index));
}

static uint32_t add_saturated(uint32_t base, uint32_t amount)
{
    uint64_t sum = (uint64_t)base + amount;
    return sum > UINT32_MAX ? UINT32_MAX : (uint32_t)sum;
}

void nzc_model_ingest_reset(nzc_ingest_t *ingest)
{
    memset(ingest, 0, sizeof(*ingest));
    ingest->group_complete = 1;
}

static const nzc_ingest_cfg_t *cfg_at(const nzc_ingest_t *ingest, uint64_t cycle)
{
    return &ingest->cfg[cycle % HISTORY];
}

/* one cycle from cycle 0 out of reset; out is the beat that leaves in this cycle */
void nzc_model_ingest(nzc_ingest_t *ingest, const nzc_ingest_cfg_t *cfg, int clear, int valid, uint64_t data,
                      nzc_ingest_out_t *out)
{
    uint64_t t = ingest->cycle;
    uint32_t ovr_bits = 0;
    int gap_start = 0;

    ingest->cfg[t % HISTORY] = *cfg;
    ingest->valid[t % HISTORY] = (uint8_t)valid;
    ingest->data[t % HISTORY] = data;
    memset(out, 0, sizeof(*out));
    out->timestamp = 2 * t;
    out->beat.gap = 1;

    /* power window of last cycle's valid beat, whose window setting is presented one cycle later */
    if (ingest->power_waiting) {
        int window = cfg->power_window_log2;
        uint64_t mask = (1ull << window) - 1;
        if (ingest->window_count == 0)
            ingest->window_sum = ingest->power_sample;
        else
            ingest->window_sum += ingest->power_sample;
        if ((ingest->window_count & mask) == mask) {
            int slot = ingest->power_pending++ % HISTORY;
            ingest->power_due[slot] = t - 1 + NZC_INGEST_DELAY;
            ingest->power_value[slot] = (uint32_t)(ingest->window_sum >> (window + 1));
            ingest->window_count = 0;
        } else {
            ingest->window_count++;
        }
        ingest->power_waiting = 0;
    }

    if (t >= NZC_INGEST_DELAY) {
        uint64_t c = t - NZC_INGEST_DELAY;
        uint64_t group = c / 4;
        int beat_valid = ingest->valid[c % HISTORY];
        uint64_t beat_data = ingest->data[c % HISTORY];

        if (!beat_valid) {
            gap_start = c == 0 || ingest->previous_valid;
            ingest->group_complete = 0;
        } else {
            uint32_t level = cfg_at(ingest, c + 1)->ovr_level;
            int enable = cfg_at(ingest, c + 5)->dc_enable;
            uint64_t power = 0;
            out->beat.gap = 0;
            for (int i = 0; i < 2; i++) {
                int16_t x[2] = {lane(beat_data, 2 * i), lane(beat_data, 2 * i + 1)};
                int16_t y[2];
                uint32_t magnitude_i = (uint32_t)(x[0] < 0 ? -(int32_t)x[0] : x[0]);
                uint32_t magnitude_q = (uint32_t)(x[1] < 0 ? -(int32_t)x[1] : x[1]);
                out->beat.ovr[i] = magnitude_i >= level || magnitude_q >= level;
                ovr_bits += out->beat.ovr[i];
                for (int rail = 0; rail < 2; rail++) {
                    int32_t value = x[rail];
                    ingest->group_sum[rail] += x[rail];
                    if (enable) {
                        value -= ingest->applied[rail];
                        if (value > 32767) {
                            value = 32767;
                            out->sat++;
                        } else if (value < -32768) {
                            value = -32768;
                            out->sat++;
                        }
                    }
                    y[rail] = (int16_t)value;
                    power += (uint64_t)((int64_t)value * value);
                }
                out->beat.smp[i].re = y[0];
                out->beat.smp[i].im = y[1];
            }

            ingest->power_waiting = 1;
            ingest->power_sample = power;
        }
        ingest->previous_valid = (uint8_t)beat_valid;

        /* dc loop once a group */
        if (c % 4 == 3) {
            int shift = cfg_at(ingest, c + 3)->dc_shift;
            for (int rail = 0; rail < 2; rail++) {
                int64_t difference = ingest->group_sum[rail] * 8192 - ingest->estimate[rail];
                if (ingest->group_complete)
                    ingest->estimate[rail] += floor_shift(difference, shift);
                ingest->applied[rail] = (int32_t)floor_shift(ingest->estimate[rail] + 32768, 16);
                ingest->applied_history[(group + 1) % HISTORY][rail] = ingest->applied[rail];
                ingest->group_sum[rail] = 0;
            }
            ingest->group_complete = 1;
        }
    }

    /* status of this cycle */
    {
        uint64_t j = t < 6 ? 0 : (t - 6) / 4;
        out->dc_re = ingest->applied_history[j % HISTORY][0];
        out->dc_im = ingest->applied_history[j % HISTORY][1];
        for (int i = 0; i < HISTORY && i < ingest->power_pending; i++) {
            int slot = (ingest->power_pending - 1 - i) % HISTORY;
            if (ingest->power_due[slot] == t)
                ingest->power = ingest->power_value[slot];
        }
        out->power = ingest->power;
        out->ovr_count = ingest->ovr_count;
        out->gap_count = ingest->gap_count;
        out->gap_start = gap_start;
        ingest->ovr_count = add_saturated(clear ? 0 : ingest->ovr_count, ovr_bits);
        ingest->gap_count = add_saturated(clear ? 0 : ingest->gap_count, (uint32_t)gap_start);
    }
    ingest->cycle++;
}

#include <stdio.h>
#include <string.h>

#include "nzc_model.h"

static nzc_tuner_taps_t taps;

static const int output_latency[9] = {0, 24, 34, 46, 54, 70, 102, 166, 294};

/* cycles from the presentation of the sample that completes a filter output to the change of power and los */
#define LOS_DELAY 16

/* arithmetic shift right, rounding toward minus infinity */
static int64_t asr(int64_t value, int shift)
{
    if (value >= 0)
        return value >> shift;
    return -((-value + ((1ll << shift) - 1)) >> shift);
}

static int64_t saturate(int64_t value, int bits, uint64_t *count)
{
    int64_t high = (1ll << (bits - 1)) - 1;
    int64_t low = -(1ll << (bits - 1));
    if (value > high) {
        (*count)++;
        return high;
    }
    if (value < low) {
        (*count)++;
        return low;
    }
    return value;
}

/* sine, fir and halfband tables from the coefficient generator, one table a line */
int nzc_model_tuner_load_taps(const char *path)
{
    FILE *file = fopen(path, "r");
    char name[16];
    int ok = 0;
    if (!file)
        return 0;
    while (fscanf(file, "%15s", name) == 1) {
        int32_t *table = 0;
        int count = 0;
        if (!strcmp(name, "sine")) {
            table = taps.sine;
            count = 65;
        } else if (!strcmp(name, "fir")) {
            table = taps.fir;
            count = NZC_TUNER_FIR_TAPS;
        } else if (!strcmp(name, "hb")) {
            table = taps.hb;
            count = NZC_TUNER_HB_SIDE;
        } else {
            break;
        }
        for (int i = 0; i < count; i++) {
            if (fscanf(file, "%d", &table[i]) != 1) {
                fclose(file);
                return 0;
            }
        }
        ok++;
    }
    fclose(file);
    taps.loaded = ok == 3;
    return taps.loaded;
}

static int32_t quarter(int index)
{
    int quadrant = (index >> 6) & 3;
    int t = index & 63;
    switch (quadrant) {
    case 0:
        return taps.sine[t];
    case 1:
        return taps.sine[64 - t];
    case 2:
        return -taps.sine[t];
    default:
        return -taps.sine[64 - t];
    }
}

void nzc_model_tuner_sincos(uint32_t phase, int64_t *sine, int64_t *cosine)
{
    int index = (int)(((phase + (1u << 23)) & 0xffffffffu) >> 24);
    int32_t offset = (int32_t)(phase & 0xffffffu);
    int64_t f;
    int64_t g;
    int64_t s;
    int64_t c;
    if (offset & 0x800000)
        offset -= 1 << 24;
    f = asr(offset, 8);
    g = asr(f * 51472, 16);
    s = quarter(index);
    c = quarter((index + 64) & 255);
    *sine = s + asr(c * g + (1 << 20), 21);
    *cosine = c - asr(s * g + (1 << 20), 21);
}

static int64_t halfband(const int64_t *line)
{
    /* line[0] is the newest input u[2m+1] */
    int64_t sum = 32768ll * line[11];
    for (int t = 0; t < NZC_TUNER_HB_SIDE; t++)
        sum += (int64_t)taps.hb[t] * (line[2 * t] + line[22 - 2 * t]);
    return sum;
}

void nzc_model_tuner_reset(nzc_tuner_t *tuner)
{
    memset(tuner, 0, sizeof(*tuner));
}

void nzc_model_tuner_flush(nzc_tuner_t *tuner)
{
    uint64_t saturations = tuner->saturations;
    memset(tuner, 0, sizeof(*tuner));
    tuner->saturations = saturations;
}

static void queue_output(nzc_tuner_t *tuner, const nzc_tsmp_t *sample, int64_t re, int64_t im, uint64_t due)
{
    int slot = (tuner->pending_head + tuner->pending_count) % NZC_TUNER_PENDING;
    tuner->pending[slot].sample = *sample;
    tuner->pending[slot].raw_re = re;
    tuner->pending[slot].raw_im = im;
    tuner->pending[slot].due = due;
    tuner->pending_count++;
}

static int64_t gain_step(nzc_tuner_t *tuner, int gain_shift, int64_t value)
{
    return saturate(asr(value * (1ll << gain_shift) + 4, 3), 16, &tuner->saturations);
}

/* window and hysteresis of one filter output, queued for the cycle in which power and los change */
static void measure_los(nzc_tuner_t *tuner, const nzc_tuner_cfg_t *cfg, int64_t zr, int64_t zi)
{
    int window = cfg->los_window_log2 < 8 ? cfg->los_window_log2 : 8;
    nzc_tuner_los_t *entry = &tuner->los_queue[(tuner->los_head + tuner->los_count) % NZC_TUNER_PENDING];
    memset(entry, 0, sizeof(*entry));
    entry->due = tuner->run_cycle + LOS_DELAY;
    tuner->los_count++;
    tuner->los_sum += (uint64_t)(zr * zr + zi * zi);
    if (tuner->los_n + 1 >= (1u << window)) {
        uint64_t power = tuner->los_sum >> (window + 15);
        uint8_t level = tuner->los_pending;
        if (power > 65535)
            power = 65535;
        if (!level && power < cfg->los_assert)
            level = 1;
        else if (level && power >= cfg->los_release)
            level = 0;
        tuner->los_pending = level;
        entry->closes = 1;
        entry->power = (uint16_t)power;
        entry->level = level;
        tuner->los_n = 0;
        tuner->los_sum = 0;
    } else {
        tuner->los_n++;
    }
}

/* one presented sample into the loss-of-signal filter; every second sample completes a filter output */
static void los_input(nzc_tuner_t *tuner, const nzc_tuner_cfg_t *cfg, const nzc_tsmp_t *sample)
{
    int64_t sum_re;
    int64_t sum_im;
    int centre = NZC_TUNER_LOS_COEFS - 1;
    memmove(&tuner->los_line_re[1], &tuner->los_line_re[0], sizeof(tuner->los_line_re[0]) * (NZC_TUNER_LOS_TAPS - 1));
    memmove(&tuner->los_line_im[1], &tuner->los_line_im[0], sizeof(tuner->los_line_im[0]) * (NZC_TUNER_LOS_TAPS - 1));
    tuner->los_line_re[0] = sample->smp.re;
    tuner->los_line_im[0] = sample->smp.im;
    tuner->los_inputs++;
    if (tuner->los_inputs % 2 != 0)
        return;
    sum_re = (int64_t)cfg->los_coef[centre] * tuner->los_line_re[centre];
    sum_im = (int64_t)cfg->los_coef[centre] * tuner->los_line_im[centre];
    for (int t = 0; t < centre; t++) {
        int last = NZC_TUNER_LOS_TAPS - 1 - t;
        sum_re += (int64_t)cfg->los_coef[t] * (tuner->los_line_re[t] + tuner->los_line_re[last]);
        sum_im += (int64_t)cfg->los_coef[t] * (tuner->los_line_im[t] + tuner->los_line_im[last]);
    }
    measure_los(tuner, cfg, saturate(asr(sum_re + (1 << 13), 14), 16, &tuner->saturations),
                saturate(asr(sum_im + (1 << 13), 14), 16, &tuner->saturations));
}

/* input n of stage j (from 1); computes the stage output after every odd input */
static void stage_input(nzc_tuner_t *tuner, const nzc_tuner_cfg_t *cfg, int j, int64_t re, int64_t im,
                        uint8_t gap, uint8_t ovr)
{
    nzc_tuner_stage_t *stage = &tuner->stage[j - 1];
    int k = cfg->hb_count;
    memmove(&stage->re[1], &stage->re[0], sizeof(stage->re[0]) * (NZC_TUNER_HB_TAPS - 1));
    memmove(&stage->im[1], &stage->im[0], sizeof(stage->im[0]) * (NZC_TUNER_HB_TAPS - 1));
    stage->re[0] = re;
    stage->im[0] = im;
    stage->pair_gap |= gap;
    stage->pair_ovr |= ovr;
    stage->count++;
    if (stage->count % 2 == 0) {
        uint64_t m = stage->count / 2 - 1;
        int64_t vr = saturate(asr(halfband(stage->re) + (1 << 15), 16), 20, &tuner->saturations);
        int64_t vi = saturate(asr(halfband(stage->im) + (1 << 15), 16), 20, &tuner->saturations);
        uint8_t pair_gap = stage->pair_gap;
        uint8_t pair_ovr = stage->pair_ovr;
        stage->pair_gap = 0;
        stage->pair_ovr = 0;
        if (j == k) {
            nzc_tsmp_t sample;
            memset(&sample, 0, sizeof(sample));
            sample.gap = pair_gap;
            sample.ovr = pair_ovr;
            sample.epoch = tuner->outputs == 0;
            tuner->outputs++;
            queue_output(tuner, &sample, vr, vi, ((1ull << (k + 1)) * (m + 1) - 1) + (uint64_t)output_latency[k]);
        }
        if (j < k)
            stage_input(tuner, cfg, j + 1, vr, vi, pair_gap, pair_ovr);
    }
}

/* one cycle of the tuner seen at its registered inputs; epoch is the flush pulse */
static int tuner_cycle(nzc_tuner_t *tuner, const nzc_tuner_cfg_t *port_cfg, int epoch, const nzc_beat_t *beat,
                       nzc_tsmp_t *out)
{
    int presented = 0;
    nzc_tuner_cfg_t settings = *port_cfg;
    const nzc_tuner_cfg_t *cfg = &settings;

    if (settings.hb_count < 1)
        settings.hb_count = 1;
    if (settings.hb_count > 8)
        settings.hb_count = 8;

    /* the flush clears registers, so this cycle still shows the old power and level */
    if (epoch) {
        uint8_t los = tuner->los;
        uint16_t power = tuner->power;
        nzc_model_tuner_flush(tuner);
        tuner->report_los = los;
        tuner->report_power = power;
    } else {
        tuner->report_los = tuner->los;
        tuner->report_power = tuner->power;
    }
    if (!cfg->enable || !taps.loaded)
        return 0;

    /* nco and mixer */
    for (int i = 0; i < 2; i++) {
        uint32_t phase = tuner->phase + (i ? cfg->freq : 0u);
        int64_t sine;
        int64_t cosine;
        int64_t xr = beat->smp[i].re;
        int64_t xi = beat->smp[i].im;
        nzc_model_tuner_sincos(phase, &sine, &cosine);
        memmove(&tuner->mix_re[1], &tuner->mix_re[0], sizeof(tuner->mix_re[0]) * (NZC_TUNER_FIR_TAPS - 1));
        memmove(&tuner->mix_im[1], &tuner->mix_im[0], sizeof(tuner->mix_im[0]) * (NZC_TUNER_FIR_TAPS - 1));
        tuner->mix_re[0] = (int32_t)asr(xr * cosine + xi * sine + (1 << 13), 14);
        tuner->mix_im[0] = (int32_t)asr(xi * cosine - xr * sine + (1 << 13), 14);
    }
    tuner->phase += 2u * cfg->freq;
    tuner->fir_gap |= beat->gap;
    tuner->fir_ovr |= beat->ovr[0] | beat->ovr[1];

    /* decimate by 4 after every odd beat */
    if (tuner->beat % 2 == 1) {
        int64_t sum_re = 0;
        int64_t sum_im = 0;
        for (int t = 0; t < NZC_TUNER_FIR_TAPS; t++) {
            sum_re += (int64_t)taps.fir[t] * tuner->mix_re[t];
            sum_im += (int64_t)taps.fir[t] * tuner->mix_im[t];
        }
        stage_input(tuner, cfg, 1, asr(sum_re + (1 << 14), 15), asr(sum_im + (1 << 14), 15), tuner->fir_gap,
                    tuner->fir_ovr);
        tuner->fir_gap = 0;
        tuner->fir_ovr = 0;
    }
    tuner->beat++;

    /* gain step in the cycle before presentation */
    for (int i = 0; i < tuner->pending_count; i++) {
        nzc_tuner_out_t *entry = &tuner->pending[(tuner->pending_head + i) % NZC_TUNER_PENDING];
        if (entry->due == tuner->run_cycle + 1) {
            entry->sample.smp.re = (int16_t)gain_step(tuner, cfg->gain_shift, entry->raw_re);
            entry->sample.smp.im = (int16_t)gain_step(tuner, cfg->gain_shift, entry->raw_im);
        }
    }

    /* presentation */
    if (tuner->pending_count && tuner->pending[tuner->pending_head].due == tuner->run_cycle) {
        *out = tuner->pending[tuner->pending_head].sample;
        los_input(tuner, cfg, out);
        tuner->pending_head = (tuner->pending_head + 1) % NZC_TUNER_PENDING;
        tuner->pending_count--;
        presented = 1;
    }
    while (tuner->los_count && tuner->los_queue[tuner->los_head].due <= tuner->run_cycle) {
        nzc_tuner_los_t *entry = &tuner->los_queue[tuner->los_head];
        if (entry->closes) {
            tuner->los = entry->level;
            tuner->power = entry->power;
        }
        tuner->los_head = (tuner->los_head + 1) % NZC_TUNER_PENDING;
        tuner->los_count--;
    }
    if (!epoch) {
        tuner->report_los = tuner->los;
        tuner->report_power = tuner->power;
    }
    tuner->run_cycle++;
    return presented;
}

/* one cycle at the ports; every result of the registered inputs leaves one cycle later, so epoch
   flushes the tuner in the next cycle; returns 1 when a sample is presented */
int nzc_model_tuner(nzc_tuner_t *tuner, const nzc_tuner_cfg_t *cfg, int epoch, const nzc_beat_t *beat,
                    nzc_tsmp_t *out)
{
    int valid = tuner->held_valid;
    nzc_tsmp_t sample = tuner->held_out;
    uint8_t los = tuner->held_los;
    uint16_t power = tuner->held_power;
    nzc_tsmp_t next;

    memset(&next, 0, sizeof(next));
    tuner->held_valid = tuner_cycle(tuner, cfg, epoch, beat, &next);
    tuner->held_out = next;
    tuner->held_los = tuner->report_los;
    tuner->held_power = tuner->report_power;
    tuner->report_los = los;
    tuner->report_power = power;
    if (valid)
        *out = sample;
    return valid;
}

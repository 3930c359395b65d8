#ifndef NZC_CHAIN_FRONT_H
#define NZC_CHAIN_FRONT_H

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../../model/nzc_model.h"

int nzc_tb_cfg_los_coef(int carrier, int index);

#define INGEST_CFG_RESET 0x7fff1081u
#define TUNER_LOS_WINDOW 7
#define TUNER_LOS_COEF_WORDS 6

/* carrier 0 of a run's configuration file */
typedef struct {
    uint32_t nco_word;
    uint32_t tuner_los;
    int hb_count;
    int gain_shift;
    double sps;
    double symbol_rate;
    int payload_max;
    int bits_per_symbol;
} nzc_front_cfg_t;

static int nzc_front_read(const char *path, nzc_front_cfg_t *t)
{
    FILE *file = fopen(path, "r");
    char line[512];
    char key[64];
    char value[256];
    int index;
    if (!file)
        return 0;
    memset(t, 0, sizeof(*t));
    t->payload_max = 1024;
    t->bits_per_symbol = 2;
    while (fgets(line, sizeof(line), file)) {
        if (sscanf(line, "carrier %d %63s %255s", &index, key, value) != 3 || index != 0)
            continue;
        if (!strcmp(key, "nco_word"))
            t->nco_word = (uint32_t)strtoul(value, NULL, 16);
        else if (!strcmp(key, "hb_count"))
            t->hb_count = atoi(value);
        else if (!strcmp(key, "samples_per_symbol"))
            t->sps = atof(value);
        else if (!strcmp(key, "symbol_rate"))
            t->symbol_rate = atof(value);
        else if (!strcmp(key, "payload_max"))
            t->payload_max = atoi(value);
        else if (!strcmp(key, "bits_per_symbol"))
            t->bits_per_symbol = atoi(value);
        else if (!strcmp(key, "cfg_tuner_gain_shift"))
            t->gain_shift = atoi(value);
        else if (!strcmp(key, "cfg_tuner_los"))
            t->tuner_los = (uint32_t)strtoul(value, NULL, 16);
    }
    fclose(file);
    return t->hb_count > 0;
}

/* the ingest, tuner and buffer models of carrier 0 with their settings */
typedef struct {
    nzc_ingest_t ingest;
    nzc_tuner_t tuner;
    nzc_buf_t buffer;
    nzc_ingest_cfg_t ingest_cfg;
    nzc_tuner_cfg_t tuner_cfg;
    nzc_buf_cfg_t buf_cfg;
} nzc_front_t;

static void nzc_front_settings(nzc_front_t *front, const nzc_front_cfg_t *t, int with_los)
{
    nzc_ingest_cfg_t *ingest_cfg = &front->ingest_cfg;
    nzc_tuner_cfg_t *tuner_cfg = &front->tuner_cfg;
    nzc_buf_cfg_t *buf_cfg = &front->buf_cfg;

    ingest_cfg->dc_enable = (int)(INGEST_CFG_RESET & 1);
    ingest_cfg->dc_shift = (int)((INGEST_CFG_RESET >> 4) & 15);
    ingest_cfg->power_window_log2 = (int)((INGEST_CFG_RESET >> 8) & 31);
    ingest_cfg->ovr_level = (uint16_t)(INGEST_CFG_RESET >> 16);
    memset(tuner_cfg, 0, sizeof(*tuner_cfg));
    tuner_cfg->freq = t->nco_word;
    tuner_cfg->hb_count = t->hb_count;
    tuner_cfg->gain_shift = t->gain_shift;
    tuner_cfg->los_window_log2 = TUNER_LOS_WINDOW;
    if (with_los && t->tuner_los) {
        tuner_cfg->los_assert = (uint16_t)(t->tuner_los & 0xffffu);
        tuner_cfg->los_release = (uint16_t)(t->tuner_los >> 16);
        for (int word = 0; word < TUNER_LOS_COEF_WORDS; word++) {
            uint32_t pair = (uint32_t)nzc_tb_cfg_los_coef(0, word);
            tuner_cfg->los_coef[2 * word] = (int16_t)(pair & 0xffffu);
            tuner_cfg->los_coef[2 * word + 1] = (int16_t)(pair >> 16);
        }
    }
    buf_cfg->enable = 1;
    buf_cfg->hb_count = t->hb_count;
    buf_cfg->step = (uint32_t)llround(t->sps / 2.0 * 1073741824.0);
}

/* ingest at its reset settings, the tuner and the buffer of carrier 0 from reset; the loss-of-signal filter
   is set up only where the caller asks for it and the file gives it */
static void nzc_front_reset(nzc_front_t *front, const nzc_front_cfg_t *t, int with_los)
{
    nzc_front_settings(front, t, with_los);
    nzc_model_ingest_reset(&front->ingest);
    nzc_model_tuner_reset(&front->tuner);
    nzc_model_buf_reset(&front->buffer, 0);
}

/* one stream beat; the carrier starts with a new epoch at start_beat, and from then on its tuner samples
   go to the buffer */
static void nzc_front_beat(nzc_front_t *front, uint64_t raw, uint64_t cycle, uint64_t start_beat)
{
    nzc_ingest_out_t beat;
    nzc_tsmp_t sample;
    nzc_model_ingest(&front->ingest, &front->ingest_cfg, 0, 1, raw, &beat);
    if (cycle == start_beat) {
        nzc_model_buf_epoch(&front->buffer);
        nzc_model_buf_enable(&front->buffer, &front->buf_cfg, 1);
    }
    memset(&sample, 0, sizeof(sample));
    front->tuner_cfg.enable = cycle >= start_beat;
    if (nzc_model_tuner(&front->tuner, &front->tuner_cfg, cycle == start_beat, &beat.beat, &sample) &&
        front->tuner_cfg.enable)
        nzc_model_buf_sample(&front->buffer, &front->buf_cfg, &sample, front->tuner.report_los, beat.timestamp);
}

/* the samples of the job just granted */
static void nzc_front_image(nzc_front_t *front, nzc_cplx_t *image)
{
    for (int i = 0; i < NZC_BUF_SAMPLES; i++) {
        int valid;
        image[i] = nzc_model_buf_read(&front->buffer, (uint16_t)i, &valid);
    }
}

#endif

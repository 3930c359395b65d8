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
        else if (!strcmp(key, "cfg_tuner_los"))
            t->tuner_los = (uint32_t)strtoul(value, NULL, 16);
    }
    fclose(file);
    return t->hb_count > 0;
}

/* ingest at its reset settings, the tuner and the buffer of carrier 0; the loss-of-signal filter is set up
   only where the caller asks for it and the file gives it */
static void nzc_front_setup(const nzc_front_cfg_t *t, int with_los, nzc_ingest_cfg_t *ingest_cfg,
                            nzc_tuner_cfg_t *tuner_cfg, nzc_buf_cfg_t *buf_cfg)
{
    ingest_cfg->dc_enable = (int)(INGEST_CFG_RESET & 1);
    ingest_cfg->dc_shift = (int)((INGEST_CFG_RESET >> 4) & 15);
    ingest_cfg->power_window_log2 = (int)((INGEST_CFG_RESET >> 8) & 31);
    ingest_cfg->ovr_level = (uint16_t)(INGEST_CFG_RESET >> 16);
    memset(tuner_cfg, 0, sizeof(*tuner_cfg));
    tuner_cfg->freq = t->nco_word;
    tuner_cfg->hb_count = t->hb_count;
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

#endif

/* the block model of the tuner behind plain DPI-C arguments */
#include <string.h>

#include "../../model/nzc_model.h"

#ifdef __cplusplus
extern "C" {
#endif

static nzc_tuner_t tuner;

int nzc_tuner_model_load(const char *path)
{
    return nzc_model_tuner_load_taps(path);
}

void nzc_tuner_model_reset(void)
{
    nzc_model_tuner_reset(&tuner);
}

/* one cycle at the ports: settings, epoch and beat of the cycle in, the outputs of the same cycle out;
   los_coef_words[n] holds coefficient 2n in bits 15:0 and 2n + 1 in bits 31:16 */
int nzc_tuner_model_step(int enable, unsigned freq, int hb_count, int gain_shift, int los_window_log2,
                         int los_assert, int los_release, const int *los_coef_words, int epoch, int xr0, int xi0, int xr1, int xi1, int gap,
                         int ovr0, int ovr1, int *re, int *im, int *flag_epoch, int *flag_gap, int *flag_ovr, int *los,
                         int *power)
{
    nzc_tuner_cfg_t cfg;
    nzc_beat_t beat;
    nzc_tsmp_t out;
    int valid;

    cfg.enable = enable;
    cfg.freq = freq;
    cfg.hb_count = hb_count;
    cfg.gain_shift = gain_shift;
    cfg.los_window_log2 = los_window_log2;
    cfg.los_assert = (uint16_t)los_assert;
    cfg.los_release = (uint16_t)los_release;
    for (int word = 0; word < NZC_TUNER_LOS_COEFS / 2; word++) {
        cfg.los_coef[2 * word] = (int16_t)(los_coef_words[word] & 0xffff);
        cfg.los_coef[2 * word + 1] = (int16_t)((unsigned)los_coef_words[word] >> 16);
    }
    beat.smp[0].re = (int16_t)xr0;
    beat.smp[0].im = (int16_t)xi0;
    beat.smp[1].re = (int16_t)xr1;
    beat.smp[1].im = (int16_t)xi1;
    beat.ovr[0] = (uint8_t)ovr0;
    beat.ovr[1] = (uint8_t)ovr1;
    beat.gap = (uint8_t)gap;
    memset(&out, 0, sizeof(out));
    valid = nzc_model_tuner(&tuner, &cfg, epoch, &beat, &out);
    *re = out.smp.re;
    *im = out.smp.im;
    *flag_epoch = out.epoch;
    *flag_gap = out.gap;
    *flag_ovr = out.ovr;
    *los = tuner.report_los;
    *power = tuner.report_power;
    return valid;
}

long long nzc_tuner_model_saturations(void)
{
    return (long long)tuner.saturations;
}

void nzc_tuner_model_sincos(unsigned phase, int *cos_out, int *sin_out)
{
    int64_t sine;
    int64_t cosine;
    nzc_model_tuner_sincos(phase, &sine, &cosine);
    *cos_out = (int)cosine;
    *sin_out = (int)sine;
}

#ifdef __cplusplus
}
#endif

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>

void cm_carrier_job_start(int modulation, int fresh, uint64_t cfg0, uint64_t cfg1, uint64_t st0, uint64_t st1,
                          int st0_dbe, int st1_dbe);
void cm_carrier_feedback(int n, int rotation);
uint32_t cm_carrier_sample(int p, int re, int im, int sym);
void cm_carrier_job_end(int last, uint64_t *st0, uint64_t *st1);
int cm_carrier_lock(void);
int cm_carrier_nu(void);
void fm_job_start(int carrier, int seq, int modulation, int fresh, int close, int disc, int ctx_lost,
                  int timing_lock, int los, int ovr, int overflow, long long unsigned base_ts,
                  int unsigned sample_number, int hb, const long long unsigned *cfg_words,
                  const long long unsigned *state_words, int cfg_dbe, int state_dbe);
void fm_sample(int p, int re, int im);
void fm_job_end(void);
int fm_fb_count(void);
int fm_fb_pos(int i);
int fm_fb_rot(int i);
long long unsigned fm_state_word(int i);
int fm_state(void);
void fs_config(int id, int seed, int modulation, int n, int p, int lp, int sp, int after_last,
               long long unsigned uw0, long long unsigned uw1, long long unsigned pw, double amp, double esn0_db,
               int lead);
void fs_phase_step(int id, long at_symbol, double degrees);
unsigned fs_sample(int id, int sym);

/* frame lock of a fresh QPSK carrier through the carrier and frame models, one trial per seed:
   acq_trials <trials> <esn0 dB> <offset, fraction of the symbol rate> [symbols] [first seed] */
int main(int argc, char **argv) {
  int trials = argc > 1 ? atoi(argv[1]) : 100;
  double esn0 = argc > 2 ? atof(argv[2]) : 6.0;
  double offset = argc > 3 ? atof(argv[3]) : 0.05;
  int limit = argc > 4 ? atoi(argv[4]) : 4096;
  int first = argc > 5 ? atoi(argv[5]) : 1;
  const int uw_len = 64, payload_len = 1024, frame_len = uw_len + payload_len;
  const uint64_t uw_lo = 0xb6d3a4f10e5c9a37ull, uw_hi = 0x5f21c3e87d940b6aull, pilot = 0x3c5a96e1d24b7f08ull;
  /* loop settings of the carrier stage section, with the block estimate (BLK_EN 1, KB 1, FLL_EN 0) */
  uint64_t carrier_cfg0 = 6ull | (13ull << 8) | (9ull << 16) | (1ull << 24) | (1ull << 26) | (64ull << 32) |
                          (16ull << 40) | (1ull << 48);
  const char *env = getenv("NZC_ACQ_CFG0");
  if (env) carrier_cfg0 = strtoull(env, NULL, 0);
  long long unsigned frame_cfg[6] = {
      uw_lo, uw_hi, pilot, (uint64_t)uw_len | ((uint64_t)payload_len << 8) | (256ull << 32),
      (uint64_t)(uw_len * 13 / 16) | ((uint64_t)(uw_len * 5 / 8) << 8) | (3ull << 24) | (2ull << 28) |
          (0x0a00ull << 48),
      0x55555555ull | (0xffecull << 32)};
  int locked = 0, symbols_total = 0, worst = 0;
  for (int t = first; t < first + trials; t++) {
    double f = (t & 1) ? offset : -offset;
    int lead = (t * 389) % frame_len;
    uint64_t cst0 = 0, cst1 = 0;
    long long unsigned fst[8] = {0};
    int lock_at = -1;
    fs_config(0, t, 1, uw_len, payload_len, 0, 256, 0, uw_lo, uw_hi, pilot, 8000.0, esn0, lead);
    double phase = (t * 0.137) - floor(t * 0.137);
    for (int job = 0; job * 256 < limit && lock_at < 0; job++) {
      int fresh = job == 0;
      cm_carrier_job_start(1, fresh, carrier_cfg0, 0, cst0, cst1, 0, 0);
      fm_job_start(0, job & 255, 1, fresh, 0, 0, 0, 1, 0, 0, 0, 0, 0, 2, frame_cfg, fst, 0, 0);
      int fb_done = 0;
      for (int p = 0; p < 512; p++) {
        unsigned s = fs_sample(0, p & 1);
        double re = (int16_t)(s >> 16), im = (int16_t)(s & 0xffff);
        double c = cos(2.0 * M_PI * phase), sn = sin(2.0 * M_PI * phase);
        int yr = (int)lround(re * c - im * sn), yi = (int)lround(re * sn + im * c);
        yr = yr > 32767 ? 32767 : (yr < -32768 ? -32768 : yr);
        yi = yi > 32767 ? 32767 : (yi < -32768 ? -32768 : yi);
        phase += f / 2.0;
        phase -= floor(phase);
        uint32_t z = cm_carrier_sample(p, yr, yi, p & 1);
        fm_sample(p, (int16_t)(z >> 16), (int16_t)(z & 0xffff));
        for (; fb_done < fm_fb_count(); fb_done++) cm_carrier_feedback(fm_fb_pos(fb_done), fm_fb_rot(fb_done));
        if (lock_at < 0 && (p & 1) && fm_state() == 2) lock_at = job * 256 + p / 2 + 1;
      }
      fm_job_end();
      cm_carrier_job_end(511, &cst0, &cst1);
      for (int i = 0; i < 8; i++) fst[i] = fm_state_word(i);
    }
    if (lock_at > 0 && lock_at <= limit) {
      locked++;
      symbols_total += lock_at;
      if (lock_at > worst) worst = lock_at;
    } else {
      printf("miss: seed %d offset %+.4f uw lead %d, carrier lock %d, frequency %+.5f of the symbol rate\n", t, f,
             lead, cm_carrier_lock(), 2.0 * cm_carrier_nu() / 4294967296.0);
    }
  }
  printf("QPSK Es/N0 %.1f dB, offset +-%.4f: frame lock within %d symbols in %d of %d trials", esn0, offset, limit,
         locked, trials);
  if (locked) printf(", mean %d, worst %d symbols", symbols_total / locked, worst);
  printf("\n");
  return 0;
}

#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define LOOP_DELAY 22
#define FB_DELAY 17
#define POSITIONS 512
#define PENDING (POSITIONS + 64)
#define BLOCK_LAST 479
#define BLOCK_DELAY 37

typedef struct {
  int kp, ki, kf, pll_en, fll_en, lock_on, lock_off, blk_en, kb;
  int32_t nu_init;
} cfg_t;

static cfg_t cfg;
static int mod_m;
static uint16_t mod_off;
static uint32_t theta;
static int32_t nu;
static uint16_t phi_prev;
static int prev_valid;
static int score;
static int lock_flag;
static int32_t block_re, block_im;
static int gear;
static uint16_t phi_hist[8];
static int sym_index;
static int block_used;
static int64_t land_phase[PENDING];
static int64_t land_freq[PENDING][2];
static int land_freq_count[PENDING];
static uint32_t land_rot[PENDING];
static int sat_count;
static int16_t sin_table[257];
static int table_ready;

static const uint16_t atan_table[11] = {8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10};

static void make_table(void) {
  if (table_ready) return;
  for (int j = 0; j <= 256; j++) sin_table[j] = (int16_t)lround(32767.0 * sin(2.0 * M_PI * j / 1024.0));
  table_ready = 1;
}

static int32_t table_sin(int idx) {
  int q = (idx >> 8) & 3, j = idx & 255;
  int32_t v = (q & 1) ? sin_table[256 - j] : sin_table[j];
  return (q & 2) ? -v : v;
}

static int32_t sat16(int64_t v, int *sat) {
  if (v > 32767) { (*sat)++; return 32767; }
  if (v < -32768) { (*sat)++; return -32768; }
  return (int32_t)v;
}

static int32_t asr32(int64_t v, int s) { return (int32_t)(v >> s); }

static uint16_t cordic(int32_t re, int32_t im) {
  int32_t x, y;
  uint16_t a;
  if (re < 0) { x = -re; y = -im; a = 32768; } else { x = re; y = im; a = 0; }
  for (int i = 0; i < 11; i++) {
    int32_t xs = x >> i, ys = y >> i;
    if (y >= 0) { x = x + ys; y = y - xs; a = (uint16_t)(a + atan_table[i]); }
    else { x = x - ys; y = y + xs; a = (uint16_t)(a - atan_table[i]); }
  }
  return a;
}

static int32_t sat32_add(int64_t v) {
  if (v > INT32_MAX) { sat_count++; return INT32_MAX; }
  if (v < INT32_MIN) { sat_count++; return INT32_MIN; }
  return (int32_t)v;
}

void cm_carrier_job_start(int modulation, int fresh, uint64_t cfg0, uint64_t cfg1, uint64_t st0, uint64_t st1,
                          int st0_dbe, int st1_dbe) {
  make_table();
  cfg.kp = cfg0 & 31;
  cfg.ki = (cfg0 >> 8) & 31;
  cfg.kf = (cfg0 >> 16) & 31;
  cfg.pll_en = (cfg0 >> 24) & 1;
  cfg.fll_en = (cfg0 >> 25) & 1;
  cfg.lock_on = (cfg0 >> 32) & 255;
  cfg.lock_off = (cfg0 >> 40) & 255;
  cfg.blk_en = (cfg0 >> 26) & 1;
  cfg.kb = (cfg0 >> 48) & 31;
  block_re = block_im = 0;
  sym_index = 0;
  block_used = 0;
  cfg.nu_init = (int32_t)(uint32_t)cfg1;
  switch (modulation) {
    case 0: mod_m = 1; mod_off = 0; break;
    case 3: mod_m = 3; mod_off = 0; break;
    default: mod_m = 2; mod_off = 8192; break;
  }
  if (fresh || st0_dbe) { theta = 0; nu = cfg.nu_init; }
  else { theta = (uint32_t)st0; nu = (int32_t)(uint32_t)(st0 >> 32); }
  if (fresh || st1_dbe) { phi_prev = 0; prev_valid = 0; score = 0; lock_flag = 0; }
  else {
    phi_prev = st1 & 0xffff;
    prev_valid = (st1 >> 16) & 1;
    score = (st1 >> 24) & 255;
    lock_flag = (st1 >> 32) & 1;
  }
  gear = (fresh || st1_dbe) ? 0 : (int)((st1 >> 33) & 7);
  if (gear > 4) gear = 4;
  memset(land_phase, 0, sizeof land_phase);
  memset(land_freq_count, 0, sizeof land_freq_count);
  memset(land_rot, 0, sizeof land_rot);
  sat_count = 0;
}

void cm_carrier_feedback(int n, int rotation) { land_rot[n + FB_DELAY] += (uint32_t)rotation << 29; }

static void land(int q) {
  theta += (uint32_t)land_phase[q] + land_rot[q];
  for (int i = 0; i < land_freq_count[q]; i++) nu = sat32_add((int64_t)nu + land_freq[q][i]);
}

/* returns the derotated sample packed as {re, im} */
uint32_t cm_carrier_sample(int p, int re, int im, int sym) {
  if (p > 0) {
    theta += (uint32_t)nu;
    land(p);
  }
  int idx = ((theta >> 22) + ((theta >> 21) & 1)) & 1023;
  int64_t c = table_sin((idx + 256) & 1023), s = table_sin(idx);
  int64_t sre = (int64_t)re * c + (int64_t)im * s + 16384;
  int64_t sim = (int64_t)im * c - (int64_t)re * s + 16384;
  int32_t zr = sat16(sre >> 15, &sat_count), zi = sat16(sim >> 15, &sat_count);
  if (sym) {
    uint16_t phi = cordic(zr, zi);
    uint16_t rho = (uint16_t)(phi - mod_off);
    int w = 1 << (16 - mod_m), half = 1 << (15 - mod_m);
    int e = ((rho + half) & (w - 1)) - half;
    int fd = 0;
    if (prev_valid) {
      uint16_t du = (uint16_t)((uint16_t)(phi - phi_prev) << mod_m);
      int16_t d = (int16_t)du;
      fd = d >> mod_m;
    }
    {
      int lag_shift = gear > 0 ? gear - 1 : 0, lag = 1 << lag_shift;
      if (p <= BLOCK_LAST && sym_index >= lag) {
        uint16_t du = (uint16_t)((uint16_t)(phi - phi_hist[lag - 1]) << mod_m);
        int bi = ((du >> 6) + ((du >> 5) & 1)) & 1023;
        block_re += table_sin((bi + 256) & 1023);
        block_im += table_sin(bi);
      }
      for (int i = 7; i > 0; i--) phi_hist[i] = phi_hist[i - 1];
      phi_hist[0] = phi;
      sym_index++;
    }
    int block_lock = lock_flag;
    phi_prev = phi;
    prev_valid = 1;
    int good = abs(e) < (1 << (14 - mod_m));
    int32_t dp = cfg.pll_en ? asr32((int64_t)e * 65536, cfg.kp) : 0;
    int32_t di = cfg.pll_en ? asr32((int64_t)e * 65536, cfg.ki) : 0;
    int32_t df = (cfg.fll_en && !lock_flag) ? asr32((int64_t)fd * 65536, cfg.kf) : 0;
    int ns = good ? (score + 1 > 255 ? 255 : score + 1) : (score - 2 < 0 ? 0 : score - 2);
    score = ns;
    if (!lock_flag && ns >= cfg.lock_on) lock_flag = 1;
    else if (lock_flag && ns < cfg.lock_off) lock_flag = 0;
    int q = p + LOOP_DELAY;
    land_phase[q] += (uint32_t)dp;
    land_freq[q][land_freq_count[q]++] = (int64_t)di + df;
    if (p == BLOCK_LAST) {
      int32_t bre = block_re >> 8, bim = block_im >> 8;
      if (cfg.blk_en && !block_lock && (bre != 0 || bim != 0)) {
        int16_t a = (int16_t)cordic(bre, bim);
        land_freq[p + BLOCK_DELAY][land_freq_count[p + BLOCK_DELAY]++] =
            asr32((int64_t)a * 65536, mod_m + (gear > 0 ? gear - 1 : 0) + cfg.kb);
        block_used = 1;
      }
    }
  }
  return ((uint32_t)(uint16_t)zr << 16) | (uint16_t)zi;
}

/* the state saved after position last */
void cm_carrier_job_end(int last, uint64_t *st0, uint64_t *st1) {
  theta += (uint32_t)nu;
  for (int q = last + 1; q < PENDING; q++) land(q);
  *st0 = ((uint64_t)(uint32_t)nu << 32) | theta;
  if (block_used && gear < 4) gear++;
  *st1 = ((uint64_t)gear << 33) | ((uint64_t)lock_flag << 32) | ((uint64_t)score << 24) | ((uint64_t)prev_valid << 16) | phi_prev;
}

int cm_carrier_sat(void) {
  int v = sat_count;
  sat_count = 0;
  return v;
}

int cm_carrier_lock(void) { return lock_flag; }
int cm_carrier_nu(void) { return nu; }

#ifdef __cplusplus
}
#endif

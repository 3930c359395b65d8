/* reference model of the tuner, written from its specification */
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define FIR_TAPS 24
#define HB_TAPS 23
#define STAGES 9
#define QUEUE 65536

static const int32_t sine_q[65] = {
    0,     804,   1608,  2410,  3212,  4011,  4808,  5602,  6393,  7179,  7962,  8739,  9512,
    10278, 11039, 11793, 12539, 13279, 14010, 14732, 15446, 16151, 16846, 17530, 18204, 18868,
    19519, 20159, 20787, 21403, 22005, 22594, 23170, 23731, 24279, 24811, 25329, 25832, 26319,
    26790, 27245, 27683, 28105, 28510, 28898, 29268, 29621, 29956, 30273, 30571, 30852, 31113,
    31356, 31580, 31785, 31971, 32137, 32285, 32412, 32521, 32609, 32678, 32728, 32757, 32767};

static const int64_t fir_taps[FIR_TAPS] = {
    220,  443,   480,   137,   -1354, -3042, -3550, -1557, 4875,  14452, 23987, 30445,
    30445, 23987, 14452, 4875,  -1557, -3550, -3042, -1354, 137,   480,   443,   220};

static const int64_t hb_side[6] = {-106, 411, -1120, 2584, -5877, 20479};

static const int lat_out[9] = {0, 25, 35, 47, 55, 71, 103, 167, 295};
static const int lat_los[9] = {0, 40, 52, 60, 76, 108, 172, 300, 556};

typedef struct {
  int64_t re, im;
  int gap, ovr;
} item_t;

typedef struct {
  int64_t cycle;
  int re, im, epoch, gap, ovr;
} out_t;

typedef struct {
  int64_t cycle;
  int los, power;
} los_t;

static struct {
  int k, gain, wlog, las, lrel;
  uint32_t freq, phase;
  int64_t beat;
  int64_t mix_re[FIR_TAPS], mix_im[FIR_TAPS];
  int beat_gap[2], beat_ovr[2];
  int64_t fir_count;
  item_t hist[STAGES][HB_TAPS];
  int64_t count[STAGES];
  int pend_gap[STAGES], pend_ovr[STAGES];
  int64_t outputs;
  int64_t los_samples;
  int win_count;
  uint64_t win_sum;
  int los, power;
  int64_t sat_total;
  out_t outq[QUEUE];
  int out_head, out_tail;
  los_t losq[QUEUE];
  int los_head, los_tail;
  int los_now, power_now;
  int64_t last_cycle;
  int last_ran, beat_taken;
  int stale, stale_los, stale_power;
} m;

static int64_t asr(int64_t value, int shift) {
  /* arithmetic shift, rounds toward minus infinity */
  if (value >= 0) return value >> shift;
  return -((-value + ((int64_t)1 << shift) - 1) >> shift);
}

static int64_t sat(int64_t value, int bits, int *count) {
  int64_t hi = ((int64_t)1 << (bits - 1)) - 1;
  int64_t lo = -((int64_t)1 << (bits - 1));
  if (value > hi) {
    (*count)++;
    return hi;
  }
  if (value < lo) {
    (*count)++;
    return lo;
  }
  return value;
}

static int32_t table(int index) {
  int q = (index >> 6) & 3;
  int t = index & 63;
  switch (q) {
    case 0: return sine_q[t];
    case 1: return sine_q[64 - t];
    case 2: return -sine_q[t];
    default: return -sine_q[64 - t];
  }
}

void nzc_tuner_ref_sincos(unsigned phase, int *cos_out, int *sin_out) {
  uint32_t p = phase;
  int index = (int)(((p + (1u << 23)) >> 24) & 255u);
  int32_t d = (int32_t)(p & 0xFFFFFFu);
  if (d & 0x800000) d -= 0x1000000;
  int64_t f = asr(d, 8);
  int64_t g = asr(f * 51472, 16);
  int64_t s = table(index);
  int64_t c = table((index + 64) & 255);
  *sin_out = (int)(s + asr(c * g + (1 << 20), 21));
  *cos_out = (int)(c - asr(s * g + (1 << 20), 21));
}

static int gain_step(int64_t value, int *count) {
  int64_t shifted = value * ((int64_t)1 << m.gain);
  return (int)sat(asr(shifted + 4, 3), 16, count);
}

static void los_sample(item_t z) {
  int sats = 0;
  int64_t re = gain_step(z.re, &sats);
  int64_t im = gain_step(z.im, &sats);
  m.sat_total += sats;
  uint64_t e = (uint64_t)(re * re + im * im);
  int w = m.wlog > 8 ? 8 : m.wlog;
  int64_t index = m.los_samples++;
  m.win_sum += e;
  if (m.win_count + 1 >= (1 << w)) {
    uint64_t level = m.win_sum >> (w + 15);
    int power = level > 65535 ? 65535 : (int)level;
    if (!m.los && power < m.las) {
      m.los = 1;
    } else if (m.los && power >= m.lrel) {
      m.los = 0;
    }
    m.power = power;
    m.win_sum = 0;
    m.win_count = 0;
    los_t *u = &m.losq[m.los_tail];
    int64_t newest = ((int64_t)1 << (m.k + 2)) * (index + 1) - 1;
    u->cycle = newest + lat_los[m.k];
    u->los = m.los;
    u->power = m.power;
    m.los_tail = (m.los_tail + 1) % QUEUE;
  } else {
    m.win_count++;
  }
}

static void output_sample(item_t y) {
  int sats = 0;
  out_t *o = &m.outq[m.out_tail];
  o->re = gain_step(y.re, &sats);
  o->im = gain_step(y.im, &sats);
  m.sat_total += sats;
  o->epoch = m.outputs == 0;
  o->gap = y.gap;
  o->ovr = y.ovr;
  o->cycle = ((int64_t)1 << (m.k + 1)) * (m.outputs + 1) - 1 + lat_out[m.k];
  m.outputs++;
  m.out_tail = (m.out_tail + 1) % QUEUE;
}

static void stage_input(int j, item_t u) {
  /* j is 0-based: stage j+1 of the cascade */
  memmove(&m.hist[j][1], &m.hist[j][0], sizeof(item_t) * (HB_TAPS - 1));
  m.hist[j][0] = u;
  int64_t n = m.count[j]++;
  if ((n & 1) == 0) {
    m.pend_gap[j] = u.gap;
    m.pend_ovr[j] = u.ovr;
    return;
  }
  int64_t acc_re = 0, acc_im = 0;
  for (int t = 0; t < HB_TAPS; t++) {
    int64_t h;
    if (t == 11)
      h = 32768;
    else if (t & 1)
      h = 0;
    else
      h = hb_side[t <= 10 ? t / 2 : (22 - t) / 2];
    acc_re += h * m.hist[j][t].re;
    acc_im += h * m.hist[j][t].im;
  }
  int sats = 0;
  item_t v;
  v.re = sat(asr(acc_re + (1 << 15), 16), 20, &sats);
  v.im = sat(asr(acc_im + (1 << 15), 16), 20, &sats);
  m.sat_total += sats;
  v.gap = m.pend_gap[j] | u.gap;
  v.ovr = m.pend_ovr[j] | u.ovr;
  if (j + 1 == m.k) output_sample(v);
  if (j == m.k) {
    los_sample(v);
    return;
  }
  stage_input(j + 1, v);
}

static void los_advance(long long cycle) {
  while (m.los_head != m.los_tail && m.losq[m.los_head].cycle <= cycle) {
    m.los_now = m.losq[m.los_head].los;
    m.power_now = m.losq[m.los_head].power;
    m.los_head = (m.los_head + 1) % QUEUE;
  }
}

void nzc_tuner_ref_reset(int k, unsigned freq, int gain, int wlog, int las, int lrel) {
  /* the flush takes effect one cycle after the epoch pulse, so the output due in the epoch cycle
     still leaves and los and power keep their old value for one more cycle */
  int carry = 0;
  out_t carried;
  int64_t epoch_cycle = m.last_cycle + m.last_ran;
  if (m.last_ran && m.out_head != m.out_tail && m.outq[m.out_head].cycle == epoch_cycle) {
    carried = m.outq[m.out_head];
    carried.cycle = 0;
    carry = 1;
  }
  los_advance(epoch_cycle);
  int stale_los = m.los_now;
  int stale_power = m.power_now;
  memset(&m, 0, sizeof(m));
  m.stale = 1;
  m.stale_los = stale_los;
  m.stale_power = stale_power;
  if (carry) {
    m.outq[0] = carried;
    m.out_tail = 1;
  }
  if (k < 1) k = 1;
  if (k > 8) k = 8;
  m.k = k;
  m.freq = freq;
  m.gain = gain;
  m.wlog = wlog;
  m.las = las;
  m.lrel = lrel;
}

void nzc_tuner_ref_settings(int gain, int wlog, int las, int lrel) {
  m.gain = gain;
  m.wlog = wlog;
  m.las = las;
  m.lrel = lrel;
}

void nzc_tuner_ref_beat(int xr0, int xi0, int xr1, int xi1, int gap, int ovr) {
  int xr[2] = {xr0, xr1}, xi[2] = {xi0, xi1};
  m.beat_taken = 1;
  uint32_t phase[2] = {m.phase, m.phase + m.freq};
  m.phase += 2u * m.freq;
  for (int lane = 0; lane < 2; lane++) {
    int c, s;
    nzc_tuner_ref_sincos(phase[lane], &c, &s);
    memmove(&m.mix_re[1], &m.mix_re[0], sizeof(int64_t) * (FIR_TAPS - 1));
    memmove(&m.mix_im[1], &m.mix_im[0], sizeof(int64_t) * (FIR_TAPS - 1));
    m.mix_re[0] = asr((int64_t)xr[lane] * c + (int64_t)xi[lane] * s + (1 << 13), 14);
    m.mix_im[0] = asr((int64_t)xi[lane] * c - (int64_t)xr[lane] * s + (1 << 13), 14);
  }
  int odd = (int)(m.beat & 1);
  m.beat_gap[odd] = gap;
  m.beat_ovr[odd] = ovr;
  m.beat++;
  if (!odd) return;
  int64_t acc_re = 0, acc_im = 0;
  for (int t = 0; t < FIR_TAPS; t++) {
    acc_re += fir_taps[t] * m.mix_re[t];
    acc_im += fir_taps[t] * m.mix_im[t];
  }
  item_t w;
  w.re = asr(acc_re + (1 << 14), 15);
  w.im = asr(acc_im + (1 << 14), 15);
  w.gap = m.beat_gap[0] | m.beat_gap[1];
  w.ovr = m.beat_ovr[0] | m.beat_ovr[1];
  stage_input(0, w);
}

int nzc_tuner_ref_pop(long long *cycle, int *re, int *im, int *epoch, int *gap, int *ovr) {
  if (m.out_head == m.out_tail) return 0;
  out_t *o = &m.outq[m.out_head];
  *cycle = o->cycle;
  *re = o->re;
  *im = o->im;
  *epoch = o->epoch;
  *gap = o->gap;
  *ovr = o->ovr;
  m.out_head = (m.out_head + 1) % QUEUE;
  return 1;
}

long long nzc_tuner_ref_next_cycle(void) {
  if (m.out_head == m.out_tail) return -1;
  return m.outq[m.out_head].cycle;
}

void nzc_tuner_ref_los_at(long long cycle, int *los, int *power) {
  m.last_cycle = cycle;
  m.last_ran = m.beat_taken;
  m.beat_taken = 0;
  if (m.stale) {
    m.stale = 0;
    *los = m.stale_los;
    *power = m.stale_power;
    return;
  }
  los_advance(cycle);
  *los = m.los_now;
  *power = m.power_now;
}

long long nzc_tuner_ref_sat_total(void) { return m.sat_total; }

#ifdef __cplusplus
}
#endif

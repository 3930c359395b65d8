/* timing stage reference: interpolator control, cubic farrow, gardner, pi loop, lock */
#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#ifndef M_PI
#define M_PI 3.14159265358979323846
#endif

#ifdef __cplusplus
extern "C" {
#endif

#define OUTPUTS 512
#define LATENCY 24
#define OQPSK_LATENCY 37
#define MAX_CARRIERS 4
#define MU_MASK 0x3fffffffu

typedef struct {
  uint32_t step;
  uint32_t kp;
  uint32_t ki;
  int kp_shift;
  int ki_shift;
  int lock_shift;
  int unlock_shift;
  int loop_enable;
  int latency;
} tm_cfg_t;

typedef struct {
  uint32_t mu;
  int lock;
  int32_t integ;
  int32_t v;
  int32_t cp_re;
  int32_t cp_im;
} tm_state_t;

typedef struct {
  int16_t *re;
  int16_t *im;
  long length;
} tm_stream_t;

static tm_cfg_t cfg[MAX_CARRIERS];
static tm_state_t state[MAX_CARRIERS];
static tm_stream_t stream[MAX_CARRIERS];
static int32_t out_re[OUTPUTS];
static int32_t out_im[OUTPUTS];
static int out_adv[OUTPUTS];
static long out_n[OUTPUTS];
static uint32_t out_mu[OUTPUTS];
static long job_advance;

static int32_t sat16(int64_t value) {
  if (value > 32767) return 32767;
  if (value < -32768) return -32768;
  return (int32_t)value;
}

/* arithmetic shift right, rounding toward minus infinity */
static int64_t asr(int64_t value, int shift) {
  if (value >= 0) return value >> shift;
  return -((-value + ((int64_t)1 << shift) - 1) >> shift);
}

static int32_t clamp(int64_t value, int32_t limit) {
  if (value > limit) return limit;
  if (value < -limit) return -limit;
  return (int32_t)value;
}

static int32_t sample(int carrier, long index, int rail) {
  const tm_stream_t *s = &stream[carrier];
  if (index < 0 || index >= s->length) return 0;
  return rail ? s->im[index] : s->re[index];
}

static int32_t interpolate(int32_t ym1, int32_t y0, int32_t y1, int32_t y2, uint32_t mu) {
  int64_t u = mu >> 14;
  int64_t b1 = y1 - ym1;
  int64_t b2 = 2 * (int64_t)ym1 - 5 * (int64_t)y0 + 4 * (int64_t)y1 - y2;
  int64_t b3 = -(int64_t)ym1 + 3 * (int64_t)y0 - 3 * (int64_t)y1 + y2;
  int64_t p3 = asr(b3 * u + 32768, 16);
  int64_t s2 = b2 + p3;
  int64_t p2 = asr(s2 * u + 32768, 16);
  int64_t s1 = b1 + p2;
  int64_t p1 = asr(s1 * u + 32768, 16);
  return sat16(y0 + asr(p1 + 1, 1));
}

/* oqpsk: the same error arrives from the carrier stage, with the longer loop latency */
void tm_model_config(int carrier, int step, int kp, int ki, int kp_shift, int ki_shift,
                     int lock_shift, int unlock_shift, int loop_enable, int oqpsk) {
  tm_cfg_t *c = &cfg[carrier];
  c->step = (uint32_t)step;
  c->kp = (uint32_t)kp & 0xffff;
  c->ki = (uint32_t)ki & 0xffff;
  c->kp_shift = kp_shift;
  c->ki_shift = ki_shift;
  c->lock_shift = lock_shift;
  c->unlock_shift = unlock_shift;
  c->loop_enable = loop_enable;
  c->latency = oqpsk ? OQPSK_LATENCY : LATENCY;
}

void tm_model_reset_state(int carrier) { memset(&state[carrier], 0, sizeof(tm_state_t)); }

/* one job of 512 outputs from filtered sample base - 1 on; base is the resume index */
void tm_model_job(int carrier, long long base) {
  const tm_cfg_t *c = &cfg[carrier];
  tm_state_t *st = &state[carrier];
  int32_t lim = (int32_t)(c->step >> 6);
  int32_t integ = clamp(st->integ, lim);
  int32_t v = clamp(st->v, lim);
  int32_t v_used = v;
  int32_t pending_v[OUTPUTS];
  int pending_k[OUTPUTS];
  int pending_head = 0;
  int pending_tail = 0;
  uint32_t mu = st->mu;
  long n = 0;
  int32_t cp_re = st->cp_re;
  int32_t cp_im = st->cp_im;
  int64_t sum_all = 0;
  int64_t diff = 0;

  for (int k = 0; k < OUTPUTS; k++) {
    while (pending_head < pending_tail && pending_k[pending_head] <= k - c->latency) {
      v_used = pending_v[pending_head];
      pending_head++;
    }

    /* window y[n-1] .. y[n+2], stream index of y[base - 1 + i] is base - 1 + i */
    long w = base - 1 + n;
    out_n[k] = n;
    out_mu[k] = mu;
    for (int rail = 0; rail < 2; rail++) {
      int32_t z = interpolate(sample(carrier, w, rail), sample(carrier, w + 1, rail),
                              sample(carrier, w + 2, rail), sample(carrier, w + 3, rail), mu);
      if (rail) out_im[k] = z;
      else out_re[k] = z;
    }

    int32_t a = abs(out_re[k]) + abs(out_im[k]);
    sum_all += a;
    diff += (k & 1) ? a : -a;

    if (k & 1) {
      int64_t e_raw = (int64_t)(cp_re - out_re[k]) * out_re[k - 1] +
                      (int64_t)(cp_im - out_im[k]) * out_im[k - 1];
      int64_t e = sat16(asr(e_raw + 32768, 16));
      cp_re = out_re[k];
      cp_im = out_im[k];
      if (c->loop_enable) {
        int64_t tp = asr(e * (int64_t)c->kp, c->kp_shift);
        int64_t ti = asr(e * (int64_t)c->ki, c->ki_shift);
        integ = clamp((int64_t)integ + ti, lim);
        v = clamp((int64_t)integ + tp, lim);
        pending_k[pending_tail] = k;
        pending_v[pending_tail] = v;
        pending_tail++;
      }
    }

    uint64_t pos = (uint64_t)mu + (uint64_t)(uint32_t)(c->step + (uint32_t)v_used);
    out_adv[k] = (int)((pos >> 30) & 3);
    mu = (uint32_t)(pos & MU_MASK);
    n += out_adv[k];
  }

  if (st->lock) st->lock = diff > (sum_all >> c->unlock_shift);
  else st->lock = diff > (sum_all >> c->lock_shift);
  st->mu = mu;
  st->integ = integ;
  st->v = v;
  st->cp_re = cp_re;
  st->cp_im = cp_im;
  job_advance = n;
}

int tm_model_out_re(int k) { return out_re[k]; }
int tm_model_out_im(int k) { return out_im[k]; }
int tm_model_out_adv(int k) { return out_adv[k]; }
int tm_model_out_n(int k) { return (int)out_n[k]; }
int tm_model_out_mu(int k) { return (int)out_mu[k]; }
int tm_model_advance(void) { return (int)job_advance; }
int tm_model_mu(int carrier) { return (int)state[carrier].mu; }
int tm_model_lock(int carrier) { return state[carrier].lock; }
int tm_model_integ(int carrier) { return state[carrier].integ; }
int tm_model_v(int carrier) { return state[carrier].v; }
int tm_model_cp_re(int carrier) { return state[carrier].cp_re; }
int tm_model_cp_im(int carrier) { return state[carrier].cp_im; }

/* gardner error as the carrier stage forms it in the test */
int tm_model_error(int cp_re, int cp_im, int d_re, int d_im, int c_re, int c_im) {
  int64_t e_raw = (int64_t)(cp_re - c_re) * d_re + (int64_t)(cp_im - c_im) * d_im;
  return sat16(asr(e_raw + 32768, 16));
}

/* test signal: raised-cosine shaped qpsk as seen after the matched filter */
static uint64_t rng_state;

static double uniform(void) {
  rng_state = rng_state * 6364136223846793005ull + 1442695040888963407ull;
  return ((rng_state >> 11) + 0.5) / 9007199254740992.0;
}

static double gauss(void) {
  double u1 = uniform();
  double u2 = uniform();
  return sqrt(-2.0 * log(u1)) * cos(2.0 * M_PI * u2);
}

static double raised_cosine(double t, double beta) {
  double x = M_PI * t;
  double sinc = fabs(t) < 1e-9 ? 1.0 : sin(x) / x;
  double d = 1.0 - 4.0 * beta * beta * t * t;
  if (fabs(d) < 1e-9) return M_PI / 4.0 * sinc;
  return sinc * cos(beta * x) / d;
}

static double gen_period[MAX_CARRIERS];
static double gen_phase[MAX_CARRIERS];
static int checked_jobs[MAX_CARRIERS];
static int8_t *symbols_re[MAX_CARRIERS];
static int8_t *symbols_im[MAX_CARRIERS];
static long symbol_count[MAX_CARRIERS];

/* sps filtered samples per symbol nominal, symbol clock off by ppm, Es/N0 in dB (>= 99 for none) */
void tm_gen_stream(int carrier, double sps, double ppm, double amplitude, double esn0_db,
                   double phase, int symbols, int seed) {
  const int span = 16;
  const double beta = 0.25;
  double period = sps / (1.0 + ppm * 1e-6);
  long length = (long)(symbols * period);
  double sigma = esn0_db >= 99.0 ? 0.0 : amplitude * sqrt(0.5 * pow(10.0, -esn0_db / 10.0));

  gen_period[carrier] = period;
  gen_phase[carrier] = phase;
  checked_jobs[carrier] = 0;
  rng_state = 0x9e3779b97f4a7c15ull ^ (uint64_t)seed * 0x100000001b3ull;
  free(stream[carrier].re);
  free(stream[carrier].im);
  free(symbols_re[carrier]);
  free(symbols_im[carrier]);
  stream[carrier].re = (int16_t *)malloc(sizeof(int16_t) * length);
  stream[carrier].im = (int16_t *)malloc(sizeof(int16_t) * length);
  stream[carrier].length = length;
  symbols_re[carrier] = (int8_t *)malloc(symbols);
  symbols_im[carrier] = (int8_t *)malloc(symbols);
  symbol_count[carrier] = symbols;
  for (int m = 0; m < symbols; m++) {
    symbols_re[carrier][m] = uniform() < 0.5 ? -1 : 1;
    symbols_im[carrier][m] = uniform() < 0.5 ? -1 : 1;
  }
  for (long i = 0; i < length; i++) {
    double t = i / period - phase;
    long centre = (long)floor(t);
    double re = 0.0;
    double im = 0.0;
    for (long m = centre - span; m <= centre + span; m++) {
      if (m < 0 || m >= symbols) continue;
      double h = raised_cosine(t - m, beta);
      re += h * symbols_re[carrier][m];
      im += h * symbols_im[carrier][m];
    }
    re = re * amplitude / sqrt(2.0) + sigma * gauss();
    im = im * amplitude / sqrt(2.0) + sigma * gauss();
    stream[carrier].re[i] = (int16_t)sat16(llround(re));
    stream[carrier].im[i] = (int16_t)sat16(llround(im));
  }
}

int tm_gen_length(int carrier) { return (int)stream[carrier].length; }
int tm_gen_re(int carrier, int index) { return sample(carrier, index, 0); }
int tm_gen_im(int carrier, int index) { return sample(carrier, index, 1); }
int tm_gen_symbol_re(int carrier, int m) {
  return m >= 0 && m < symbol_count[carrier] ? symbols_re[carrier][m] : 0;
}
int tm_gen_symbol_im(int carrier, int m) {
  return m >= 0 && m < symbol_count[carrier] ? symbols_im[carrier][m] : 0;
}

/* symbol decisions of the last job's centres against the transmitted symbols, after 10 jobs */
int tm_check_job(int carrier, long long base) {
  int errors = 0;
  if (checked_jobs[carrier]++ < 10) return 0;
  for (int k = 1; k < OUTPUTS; k += 2) {
    double g = (double)(base + out_n[k]) + out_mu[k] / 1073741824.0;
    long m = lround(g / gen_period[carrier] - gen_phase[carrier]);
    int re = out_re[k] > 0 ? 1 : -1;
    int im = out_im[k] > 0 ? 1 : -1;
    if (re != tm_gen_symbol_re(carrier, m) || im != tm_gen_symbol_im(carrier, m)) errors++;
  }
  return errors;
}

#ifdef __cplusplus
}
#endif

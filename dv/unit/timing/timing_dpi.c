#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "../../model/nzc_model_engine.h"

#ifndef M_PI
#define M_PI 3.14159265358979323846
#endif

#ifdef __cplusplus
extern "C" {
#endif

#define MAX_CARRIERS 4

typedef struct {
  int16_t *re;
  int16_t *im;
  long length;
} tm_stream_t;

/* block model context per carrier, and the outputs of the last job */
static nzc_eng_ctx_t ctx[MAX_CARRIERS];
static int modulation[MAX_CARRIERS];
static tm_stream_t stream[MAX_CARRIERS];
static nzc_mf_out_t mf_in;
static nzc_timing_out_t job_out;
static nzc_timing_t timing;
static int out_adv[NZC_JOB_OUTPUTS];
static long out_n[NZC_JOB_OUTPUTS];
static uint32_t out_mu[NZC_JOB_OUTPUTS];
static int fb_valid[NZC_JOB_OUTPUTS];
static int fb_err[NZC_JOB_OUTPUTS];
static int fb_metric[NZC_JOB_OUTPUTS];
static long job_advance;

static int32_t sat16(int64_t value) {
  if (value > 32767) return 32767;
  if (value < -32768) return -32768;
  return (int32_t)value;
}

static int32_t sample(int carrier, long index, int rail) {
  const tm_stream_t *s = &stream[carrier];
  if (index < 0 || index >= s->length) return 0;
  return rail ? s->im[index] : s->re[index];
}

void tm_model_config(int carrier, int step, int kp, int ki, int kp_shift, int ki_shift,
                     int lock_shift, int unlock_shift, int loop_enable, int oqpsk, int kp_track, int ki_track) {
  uint64_t *cfg = ctx[carrier].cfg[NZC_BANK_TIMING];
  nzc_ctx_timing_cfg_loop_t loop = {.step = (uint32_t)step, .kp = (uint32_t)kp, .ki = (uint32_t)ki};
  nzc_ctx_timing_cfg_shift_t shift = {.kp_shift = (uint32_t)kp_shift,
                                      .ki_shift = (uint32_t)ki_shift,
                                      .lock_shift = (uint32_t)lock_shift,
                                      .unlock_shift = (uint32_t)unlock_shift,
                                      .loop_enable = (uint32_t)loop_enable,
                                      .kp_track = (uint32_t)kp_track,
                                      .ki_track = (uint32_t)ki_track};
  cfg[0] = nzc_ctx_timing_cfg_loop_pack(&loop);
  cfg[1] = nzc_ctx_timing_cfg_shift_pack(&shift);
  modulation[carrier] = oqpsk ? NZC_MOD_OQPSK : NZC_MOD_QPSK;
  nzc_eng_build.has_eq = 0;
  nzc_eng_build.has_oqpsk = 1;
}

void tm_model_reset_state(int carrier) { memset(ctx[carrier].state[NZC_BANK_TIMING], 0, 3 * sizeof(uint64_t)); }

static nzc_cplx_t job_d(int k) {
  nzc_cplx_t cp;
  if (k >= 0) return job_out.z[k];
  cp.re = (int16_t)timing.cp.re;
  cp.im = (int16_t)timing.cp.im;
  return cp;
}

static int32_t magnitude(int32_t value) { return value < 0 ? -value : value; }

/* one job of 512 outputs from filtered sample base - 1 on. On offset qpsk the testbench stands in for
   nzc_carrier: the error and metric of the symbol output at odd p are formed from the outputs p - 4 to
   p - 1 without derotation and returned for the I centre p - 2 */
void tm_model_job(int carrier, long long base) {
  nzc_token_t token;
  uint64_t state_out[3];
  memset(&token, 0, sizeof(token));
  token.modulation = modulation[carrier];
  mf_in.count = NZC_MF_OUTPUTS;
  for (int i = 0; i < NZC_MF_OUTPUTS; i++) {
    mf_in.z[i].re = (int16_t)sample(carrier, (long)(base - 1 + i), 0);
    mf_in.z[i].im = (int16_t)sample(carrier, (long)(base - 1 + i), 1);
  }
  nzc_timing_begin(&timing, &ctx[carrier], &token, &mf_in, &job_out);
  for (int k = 0; k < NZC_JOB_OUTPUTS; k++) {
    uint32_t n_before = timing.n;
    out_n[k] = n_before;
    out_mu[k] = timing.mu;
    nzc_timing_step(&timing, k);
    out_adv[k] = (int)(timing.n - n_before);
    fb_valid[k] = 0;
    if (modulation[carrier] == NZC_MOD_OQPSK && (k & 1) && k >= NZC_OQPSK_FIRST_ERROR &&
        k <= NZC_OQPSK_LAST_ERROR) {
      nzc_cplx_t d4 = job_d(k - 4), d3 = job_d(k - 3), d2 = job_d(k - 2), d1 = job_d(k - 1);
      int64_t ei = (int64_t)(d4.re - d2.re) * d3.re;
      int64_t eq = (int64_t)(d3.im - d1.im) * d2.im;
      int err = sat16(nzc_eng_asr(ei + eq + (1 << 15), 16));
      int metric = magnitude(d2.re) - magnitude(d3.re) + magnitude(d1.im) - magnitude(d2.im);
      fb_valid[k - 2] = 1;
      fb_err[k - 2] = err;
      fb_metric[k - 2] = metric;
      nzc_timing_feedback(&timing, k - 2, (int16_t)err, metric);
    }
  }
  nzc_timing_end(&timing, state_out);
  for (int w = 0; w < 3; w++) ctx[carrier].state[NZC_BANK_TIMING][w] = state_out[w];
  job_advance = timing.n;
}

int tm_model_out_re(int k) { return job_out.z[k].re; }
int tm_model_out_im(int k) { return job_out.z[k].im; }
int tm_model_out_adv(int k) { return out_adv[k]; }
int tm_model_advance(void) { return (int)job_advance; }
int tm_model_fb(int k, int *err, int *metric) {
  *err = fb_err[k];
  *metric = fb_metric[k];
  return fb_valid[k];
}
static nzc_ctx_timing_state_phase_t phase(int carrier) {
  return nzc_ctx_timing_state_phase_unpack(ctx[carrier].state[NZC_BANK_TIMING][0]);
}
static nzc_ctx_timing_state_filter_t filter(int carrier) {
  return nzc_ctx_timing_state_filter_unpack(ctx[carrier].state[NZC_BANK_TIMING][1]);
}
static nzc_ctx_timing_state_centre_t centre(int carrier) {
  return nzc_ctx_timing_state_centre_unpack(ctx[carrier].state[NZC_BANK_TIMING][2]);
}
int tm_model_mu(int carrier) { return (int)phase(carrier).mu; }
int tm_model_lock(int carrier) { return (int)phase(carrier).lock; }
int tm_model_integ(int carrier) { return (int)(uint32_t)filter(carrier).integral; }
int tm_model_v(int carrier) { return (int)(uint32_t)filter(carrier).v; }
int tm_model_cp_re(int carrier) { return (int16_t)centre(carrier).centre_re; }
int tm_model_cp_im(int carrier) { return (int16_t)centre(carrier).centre_im; }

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

static double gen_rotation[MAX_CARRIERS];

/* sps filtered samples per symbol nominal, symbol clock off by ppm, Es/N0 in dB (>= 99 for none); offset
   delays the Q rail by half a symbol (OQPSK); the signal is turned by a static carrier phase of rotation
   degrees, where 0 puts the QPSK points on the diagonals */
void tm_gen_stream(int carrier, double sps, double ppm, double amplitude, double esn0_db,
                   double phase, double rotation, int symbols, int seed, int offset) {
  const int span = 16;
  const double beta = 0.25;
  double period = sps / (1.0 + ppm * 1e-6);
  long length = (long)(symbols * period);
  double sigma = esn0_db >= 99.0 ? 0.0 : amplitude * sqrt(0.5 * pow(10.0, -esn0_db / 10.0));

  double turn_re = cos(rotation * M_PI / 180.0);
  double turn_im = sin(rotation * M_PI / 180.0);

  gen_period[carrier] = period;
  gen_phase[carrier] = phase;
  gen_rotation[carrier] = rotation;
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
      im += (offset ? raised_cosine(t - m - 0.5, beta) : h) * symbols_im[carrier][m];
    }
    double turned_re = re * turn_re - im * turn_im;
    double turned_im = re * turn_im + im * turn_re;
    re = turned_re * amplitude / sqrt(2.0) + sigma * gauss();
    im = turned_im * amplitude / sqrt(2.0) + sigma * gauss();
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

/* symbol decisions of the last job's centres, turned back by the carrier phase, against the transmitted
   symbols, after 10 jobs */
int tm_check_job(int carrier, long long base) {
  int errors = 0;
  if (checked_jobs[carrier]++ < 10) return 0;
  int oqpsk = modulation[carrier] == NZC_MOD_OQPSK;
  double back_re = cos(gen_rotation[carrier] * M_PI / 180.0);
  double back_im = -sin(gen_rotation[carrier] * M_PI / 180.0);
  /* on offset qpsk the Q centre is the output after the I centre */
  for (int k = 1; k < NZC_JOB_OUTPUTS - oqpsk; k += 2) {
    double g = (double)(base + out_n[k]) + out_mu[k] / 1073741824.0;
    long m = lround(g / gen_period[carrier] - gen_phase[carrier]);
    double z_re = job_out.z[k].re;
    double z_im = job_out.z[k + oqpsk].im;
    int re = z_re * back_re - z_im * back_im > 0.0 ? 1 : -1;
    int im = z_re * back_im + z_im * back_re > 0.0 ? 1 : -1;
    if (re != tm_gen_symbol_re(carrier, m) || im != tm_gen_symbol_im(carrier, m)) errors++;
  }
  return errors;
}

#ifdef __cplusplus
}
#endif

#include <math.h>
#include <stdint.h>
#include <string.h>

#include "../../model/nzc_model_engine.h"

#ifndef M_PI
#define M_PI 3.14159265358979323846
#endif

#ifdef __cplusplus
extern "C" {
#endif

#define COEFS 21
#define TAPS 41
#define MAX_CARRIERS 4

static int16_t coef[MAX_CARRIERS][COEFS];
static nzc_cplx_t buffer[MAX_CARRIERS][NZC_BUF_SAMPLES];
static nzc_eng_ctx_t ctx[MAX_CARRIERS];
static nzc_mf_out_t job_out;
static uint32_t final_gain;

/* rrc taps for 2 samples a symbol, Q1.15, unit gain at dc */
void mf_model_rrc(int carrier, double beta, double scale) {
  double h[TAPS];
  double sum = 0.0;
  for (int j = 0; j < TAPS; j++) {
    double t = (j - 20) / 2.0;
    double v;
    if (fabs(t) < 1e-9) {
      v = 1.0 - beta + 4.0 * beta / M_PI;
    } else if (fabs(fabs(4.0 * beta * t) - 1.0) < 1e-9) {
      v = beta / sqrt(2.0) *
          ((1 + 2 / M_PI) * sin(M_PI / (4 * beta)) + (1 - 2 / M_PI) * cos(M_PI / (4 * beta)));
    } else {
      v = (sin(M_PI * t * (1 - beta)) + 4 * beta * t * cos(M_PI * t * (1 + beta))) /
          (M_PI * t * (1 - 16 * beta * beta * t * t));
    }
    h[j] = v;
    sum += v;
  }
  for (int j = 0; j < COEFS; j++) {
    long value = lround(h[j] / sum * scale * 32768.0);
    coef[carrier][j] = (int16_t)(value > 32767 ? 32767 : value);
  }
}

int mf_model_coef_value(int carrier, int j) { return coef[carrier][j]; }

/* lowpass noise with a slow amplitude swing */
void mf_model_fill(int carrier, double amplitude, int seed) {
  uint64_t state = 0x2545f4914f6cdd1dull ^ ((uint64_t)seed << 17);
  double acc_re = 0.0;
  double acc_im = 0.0;
  for (int n = 0; n < NZC_BUF_SAMPLES; n++) {
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    double u1 = ((state >> 11) & 0xfffff) / 1048576.0 - 0.5;
    double u2 = ((state >> 33) & 0xfffff) / 1048576.0 - 0.5;
    double swing = 1.0 + 0.5 * sin(2.0 * M_PI * n / 1500.0);
    acc_re = 0.6 * acc_re + u1;
    acc_im = 0.6 * acc_im + u2;
    double re = acc_re * amplitude * swing;
    double im = acc_im * amplitude * swing;
    buffer[carrier][n].re = (int16_t)(re > 32767 ? 32767 : re < -32768 ? -32768 : re);
    buffer[carrier][n].im = (int16_t)(im > 32767 ? 32767 : im < -32768 ? -32768 : im);
  }
}

int mf_model_buffer_re(int carrier, int index) { return buffer[carrier][index & (NZC_BUF_SAMPLES - 1)].re; }
int mf_model_buffer_im(int carrier, int index) { return buffer[carrier][index & (NZC_BUF_SAMPLES - 1)].im; }

/* mean power of the filter output at unit gain over y[r - 1 + i] for i = first .. first + count - 1, in
   floating point from the buffer and the taps */
double mf_model_unit_power(int carrier, int resume, int first, int count) {
  double sum = 0.0;
  for (int i = first; i < first + count; i++) {
    double re = 0.0;
    double im = 0.0;
    for (int j = 0; j < TAPS; j++) {
      double c = coef[carrier][j < COEFS ? j : TAPS - 1 - j] / 32768.0;
      nzc_cplx_t x = buffer[carrier][(resume - 1 + i - j) & (NZC_BUF_SAMPLES - 1)];
      re += c * x.re;
      im += c * x.im;
    }
    sum += re * re + im * im;
  }
  return sum / count;
}

/* the configuration words the bank returns to the filter stage */
void mf_model_cfg(int carrier, int word, uint64_t value) { ctx[carrier].cfg[NZC_BANK_MF][word] = value; }

/* one job of the block model; the saved gain becomes the carrier's state for its next job */
int mf_model_job(int carrier, int resume, int fresh, int lost, int los) {
  nzc_token_t token;
  uint64_t saved;

  memset(&token, 0, sizeof(token));
  token.job.carrier = carrier;
  token.job.resume = (uint16_t)resume;
  token.modulation = carrier % 4;
  token.fresh = fresh;
  token.ctx_lost = lost;
  token.job.flags.los = (uint8_t)(los != 0);
  nzc_mf(&ctx[carrier], &token, buffer[carrier], &saved, &job_out);
  ctx[carrier].state[NZC_BANK_MF][0] = saved;
  final_gain = (uint32_t)saved & 0xffff;
  return job_out.count;
}

int mf_model_re(int i) { return i < job_out.count ? job_out.z[i].re : 0; }
int mf_model_im(int i) { return i < job_out.count ? job_out.z[i].im : 0; }
int mf_model_gain(void) { return (int)final_gain; }

#ifdef __cplusplus
}
#endif

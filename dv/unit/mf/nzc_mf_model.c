/* filter stage reference: symmetric 41-tap matched filter and block agc */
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

#define COEFS 21
#define TAPS 41
#define MAX_INPUT 1200
#define MAX_OUTPUT 1200
#define BUFFER 4096
#define MAX_CARRIERS 4

static int32_t coef[MAX_CARRIERS][COEFS];
static uint32_t agc_target[MAX_CARRIERS];
static uint32_t agc_init_gain[MAX_CARRIERS];
static int agc_step_shift[MAX_CARRIERS];
static int agc_tol_shift[MAX_CARRIERS];
static int agc_enable[MAX_CARRIERS];
static int16_t buffer_re[MAX_CARRIERS][BUFFER];
static int16_t buffer_im[MAX_CARRIERS][BUFFER];
static int32_t y_re[MAX_OUTPUT];
static int32_t y_im[MAX_OUTPUT];
static int y_count;
static uint32_t final_gain;
static int saturations;

static int32_t sat16(int64_t value) {
  if (value > 32767) {
    saturations++;
    return 32767;
  }
  if (value < -32768) {
    saturations++;
    return -32768;
  }
  return (int32_t)value;
}

static int64_t asr(int64_t value, int shift) {
  if (value >= 0) return value >> shift;
  return -((-value + ((int64_t)1 << shift) - 1) >> shift);
}

void mf_model_coef(int carrier, int j, int value) { coef[carrier][j] = (int16_t)value; }

void mf_model_agc(int carrier, int target, int init_gain, int step_shift, int tol_shift, int enable) {
  agc_target[carrier] = (uint32_t)target;
  agc_init_gain[carrier] = (uint32_t)init_gain & 0xffff;
  agc_step_shift[carrier] = step_shift;
  agc_tol_shift[carrier] = tol_shift;
  agc_enable[carrier] = enable;
}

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
    coef[carrier][j] = (int32_t)lround(h[j] / sum * scale * 32768.0);
    if (coef[carrier][j] > 32767) coef[carrier][j] = 32767;
  }
}

int mf_model_coef_value(int carrier, int j) { return coef[carrier][j]; }

/* lowpass noise with a slow amplitude swing */
void mf_model_fill(int carrier, double amplitude, int seed) {
  uint64_t state = 0x2545f4914f6cdd1dull ^ ((uint64_t)seed << 17);
  double acc_re = 0.0;
  double acc_im = 0.0;
  for (int n = 0; n < BUFFER; n++) {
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
    buffer_re[carrier][n] = (int16_t)(re > 32767 ? 32767 : re < -32768 ? -32768 : re);
    buffer_im[carrier][n] = (int16_t)(im > 32767 ? 32767 : im < -32768 ? -32768 : im);
  }
}

int mf_model_buffer_re(int carrier, int index) { return buffer_re[carrier][index & (BUFFER - 1)]; }
int mf_model_buffer_im(int carrier, int index) { return buffer_im[carrier][index & (BUFFER - 1)]; }

/* one job from resume index r; returns the number of filtered samples computed */
int mf_model_job(int carrier, int resume, int gain, int words) {
  int start = ((resume - 48) & (BUFFER - 1)) & ~7;
  int offset = (resume - 1 - start) & (BUFFER - 1);
  int inputs = words * 8;
  int32_t x_re[MAX_INPUT];
  int32_t x_im[MAX_INPUT];
  uint32_t g_apply = agc_enable[carrier] ? (uint32_t)gain : agc_init_gain[carrier];
  uint32_t g_latest = g_apply;
  int switch_at = -1;
  uint64_t block = 0;

  saturations = 0;
  for (int q = 0; q < inputs && q < MAX_INPUT; q++) {
    x_re[q] = buffer_re[carrier][(start + q) & (BUFFER - 1)];
    x_im[q] = buffer_im[carrier][(start + q) & (BUFFER - 1)];
  }
  y_count = 0;
  for (int i = 0; offset + i < inputs && i < MAX_OUTPUT; i++) {
    int q = offset + i;
    int64_t acc_re = (int64_t)coef[carrier][20] * x_re[q - 20];
    int64_t acc_im = (int64_t)coef[carrier][20] * x_im[q - 20];
    for (int j = 0; j < 20; j++) {
      acc_re += (int64_t)coef[carrier][j] * (x_re[q - j] + x_re[q - 40 + j]);
      acc_im += (int64_t)coef[carrier][j] * (x_im[q - j] + x_im[q - 40 + j]);
    }
    int64_t m_re = sat16(asr(acc_re + (1 << 14), 15));
    int64_t m_im = sat16(asr(acc_im + (1 << 14), 15));

    if (i == switch_at) g_apply = g_latest;
    y_re[i] = sat16(asr(m_re * (int64_t)g_apply + 512, 10));
    y_im[i] = sat16(asr(m_im * (int64_t)g_apply + 512, 10));
    y_count = i + 1;

    if (i < 512) {
      block += (uint64_t)((int64_t)y_re[i] * y_re[i]) + (uint64_t)((int64_t)y_im[i] * y_im[i]);
      if ((i & 63) == 63) {
        uint32_t mean = (uint32_t)(block >> 6);
        uint64_t target = agc_target[carrier];
        uint64_t tol = target >> agc_tol_shift[carrier];
        uint32_t d = g_latest >> agc_step_shift[carrier];
        if (d == 0) d = 1;
        if (agc_enable[carrier]) {
          if ((uint64_t)mean > target + tol) g_latest = g_latest > d ? g_latest - d : 1;
          else if ((uint64_t)mean < target - tol) g_latest = g_latest + d > 65535 ? 65535 : g_latest + d;
          switch_at = i + 33;
        }
        block = 0;
      }
    }
  }
  final_gain = g_latest;
  return y_count;
}

int mf_model_re(int i) { return i < y_count ? y_re[i] : 0; }
int mf_model_im(int i) { return i < y_count ? y_im[i] : 0; }
int mf_model_gain(void) { return (int)final_gain; }
int mf_model_saturations(void) { return saturations; }

#ifdef __cplusplus
}
#endif

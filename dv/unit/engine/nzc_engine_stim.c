/* engine test stimulus (framed psk at the tuner output) and a record store for comparing runs */
#include <math.h>
#include <stdio.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#ifndef M_PI
#define M_PI 3.14159265358979323846
#endif

#ifdef __cplusplus
extern "C" {
#endif

#define MAX_CARRIERS 4
#define MAX_ENVS 4
#define STREAMS 3
#define UW_LENGTH 64
#define PAYLOAD 1024

static int16_t *stim_re[MAX_CARRIERS];
static int16_t *stim_im[MAX_CARRIERS];
static long stim_length[MAX_CARRIERS];
static uint64_t uw_bits;

static uint64_t rng;

static double uniform(void) {
  rng = rng * 6364136223846793005ull + 1442695040888963407ull;
  return ((rng >> 11) + 0.5) / 9007199254740992.0;
}

static double gauss(void) {
  return sqrt(-2.0 * log(uniform())) * cos(2.0 * M_PI * uniform());
}

static double rrc(double t, double beta) {
  if (fabs(t) < 1e-9) return 1.0 - beta + 4.0 * beta / M_PI;
  if (fabs(fabs(4.0 * beta * t) - 1.0) < 1e-9)
    return beta / sqrt(2.0) *
           ((1 + 2 / M_PI) * sin(M_PI / (4 * beta)) + (1 - 2 / M_PI) * cos(M_PI / (4 * beta)));
  return (sin(M_PI * t * (1 - beta)) + 4 * beta * t * cos(M_PI * t * (1 + beta))) /
         (M_PI * t * (1 - 16 * beta * beta * t * t));
}

/* matched filter taps for sps samples a symbol, Q1.15 at unit dc gain */
int eng_coef(double sps, double beta, int j) {
  double sum = 0.0;
  for (int k = 0; k < 41; k++) sum += rrc((k - 20) / sps, beta);
  return (int)lround(rrc((j - 20) / sps, beta) / sum * 32768.0);
}

long long eng_uw_bits(void) { return (long long)uw_bits; }

/* qpsk frames (unique word of 64 bpsk symbols, 1024 payload symbols), rrc 0.25, symbol clock off by
   ppm, carrier offset freq in cycles a sample, awgn */
void eng_stim(int carrier, double sps, double ppm, double freq, double esn0_db, double amplitude,
              int samples, int seed) {
  const int span = 8;
  const double beta = 0.25;
  double period = sps / (1.0 + ppm * 1e-6);
  int symbols = (int)(samples / period) + 2 * span + 2;
  double *sym_re = (double *)malloc(sizeof(double) * symbols);
  double *sym_im = (double *)malloc(sizeof(double) * symbols);
  double sigma = amplitude * sqrt(0.5 * pow(10.0, -esn0_db / 10.0));

  rng = 0x853c49e6748fea9bull ^ ((uint64_t)seed << 29);
  uw_bits = 0x8d3f5a6c92b1e4d7ull;
  for (int m = 0; m < symbols; m++) {
    int frame_pos = m % (UW_LENGTH + PAYLOAD);
    if (frame_pos < UW_LENGTH) {
      int bit = (int)((uw_bits >> (UW_LENGTH - 1 - frame_pos)) & 1);
      sym_re[m] = bit ? -1.0 : 1.0;
      sym_im[m] = 0.0;
    } else {
      sym_re[m] = (uniform() < 0.5 ? -1.0 : 1.0) / sqrt(2.0);
      sym_im[m] = (uniform() < 0.5 ? -1.0 : 1.0) / sqrt(2.0);
    }
  }
  free(stim_re[carrier]);
  free(stim_im[carrier]);
  stim_re[carrier] = (int16_t *)malloc(sizeof(int16_t) * samples);
  stim_im[carrier] = (int16_t *)malloc(sizeof(int16_t) * samples);
  stim_length[carrier] = samples;
  for (long n = 0; n < samples; n++) {
    double t = n / period;
    long centre = (long)floor(t);
    double re = 0.0;
    double im = 0.0;
    for (long m = centre - span; m <= centre + span; m++) {
      if (m < 0 || m >= symbols) continue;
      double h = rrc(t - m, beta);
      re += h * sym_re[m];
      im += h * sym_im[m];
    }
    double phase = 2.0 * M_PI * freq * n;
    double c = cos(phase);
    double s = sin(phase);
    double out_re = amplitude * (re * c - im * s) + sigma * gauss();
    double out_im = amplitude * (re * s + im * c) + sigma * gauss();
    stim_re[carrier][n] = (int16_t)(out_re > 32767 ? 32767 : out_re < -32768 ? -32768 : out_re);
    stim_im[carrier][n] = (int16_t)(out_im > 32767 ? 32767 : out_im < -32768 ? -32768 : out_im);
  }
  free(sym_re);
  free(sym_im);
}

int eng_stim_re(int carrier, long long index) {
  return index >= 0 && index < stim_length[carrier] ? stim_re[carrier][index] : 0;
}

int eng_stim_im(int carrier, long long index) {
  return index >= 0 && index < stim_length[carrier] ? stim_im[carrier][index] : 0;
}

/* records of one environment, carrier and stream */
typedef struct {
  uint64_t *low;
  uint64_t *high;
  long count;
  long size;
} record_t;

static record_t records[MAX_ENVS][MAX_CARRIERS][STREAMS];

void eng_record(int env, int carrier, int stream, long long low, long long high) {
  record_t *r = &records[env][carrier][stream];
  if (r->count == r->size) {
    r->size = r->size ? 2 * r->size : 4096;
    r->low = (uint64_t *)realloc(r->low, sizeof(uint64_t) * r->size);
    r->high = (uint64_t *)realloc(r->high, sizeof(uint64_t) * r->size);
  }
  r->low[r->count] = (uint64_t)low;
  r->high[r->count] = (uint64_t)high;
  r->count++;
}

int eng_record_count(int env, int carrier, int stream) {
  return (int)records[env][carrier][stream].count;
}

/* index of the first difference, or -1 when both records are equal */
int eng_compare(int env_a, int env_b, int carrier, int stream) {
  const record_t *a = &records[env_a][carrier][stream];
  const record_t *b = &records[env_b][carrier][stream];
  long n = a->count < b->count ? a->count : b->count;
  for (long i = 0; i < n; i++) {
    if (a->low[i] != b->low[i] || a->high[i] != b->high[i]) return (int)i;
  }
  if (a->count != b->count) return (int)n;
  return -1;
}

void eng_dump(int env, int carrier, int stream, int count) {
  const record_t *r = &records[env][carrier][stream];
  for (long i = 0; i < r->count && i < count; i++) {
    printf("env %d carrier %d entry %ld: %016llx %016llx\n", env, carrier, i,
           (unsigned long long)r->high[i], (unsigned long long)r->low[i]);
  }
}

#ifdef __cplusplus
}
#endif

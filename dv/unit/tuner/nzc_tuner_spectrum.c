/* windowed dft of captured tuner output for the tone checks */
#include <math.h>

#ifdef __cplusplus
extern "C" {
#endif

#define CAPTURE_MAX 4096
#define TONES_MAX 8
#define GUARD 5

static double capture_re[CAPTURE_MAX];
static double capture_im[CAPTURE_MAX];
static int capture_count;
static double bin_power[CAPTURE_MAX];
static double window[CAPTURE_MAX];
static int tone_bins[TONES_MAX];
static int tone_count;

void nzc_spec_clear(void) {
  capture_count = 0;
  tone_count = 0;
}

void nzc_spec_push(int re, int im) {
  if (capture_count < CAPTURE_MAX) {
    capture_re[capture_count] = re;
    capture_im[capture_count] = im;
    capture_count++;
  }
}

/* tone at a signed bin, its level is read back with nzc_spec_level */
void nzc_spec_tone(int bin) {
  if (tone_count < TONES_MAX) tone_bins[tone_count++] = bin;
}

void nzc_spec_run(void) {
  int n = capture_count;
  const double pi = 3.14159265358979323846;
  double gain = 0.0;
  for (int i = 0; i < n; i++) {
    double x = 2.0 * pi * i / n;
    window[i] = 0.35875 - 0.48829 * cos(x) + 0.14128 * cos(2 * x) - 0.01168 * cos(3 * x);
    gain += window[i];
  }
  for (int b = 0; b < n; b++) {
    double sr = 0.0, si = 0.0;
    for (int i = 0; i < n; i++) {
      double a = -2.0 * pi * (double)((long long)b * i % n) / n;
      double c = cos(a), s = sin(a);
      double xr = capture_re[i] * window[i], xi = capture_im[i] * window[i];
      sr += xr * c - xi * s;
      si += xr * s + xi * c;
    }
    bin_power[b] = (sr * sr + si * si) / (gain * gain);
  }
}

static int wrap(int bin) { return ((bin % capture_count) + capture_count) % capture_count; }

/* tone level in dB relative to a complex amplitude of 32768 */
double nzc_spec_level(int bin) {
  double sum = 0.0;
  for (int d = -GUARD; d <= GUARD; d++) sum += bin_power[wrap(bin + d)];
  /* four-term blackman-harris equivalent noise bandwidth is 2.0044 bins */
  return 10.0 * log10(sum / 2.0044 / (32768.0 * 32768.0) + 1e-30);
}

/* strongest bin of the spectrum */
int nzc_spec_peak(void) {
  int best = 0;
  for (int b = 1; b < capture_count; b++) {
    if (bin_power[b] > bin_power[best]) best = b;
  }
  return best;
}

/* strongest bin outside every registered tone, dB relative to 32768 */
double nzc_spec_spur(void) {
  double worst = 0.0;
  for (int b = 0; b < capture_count; b++) {
    int near = 0;
    for (int t = 0; t < tone_count; t++) {
      int d = wrap(b - tone_bins[t]);
      if (d <= GUARD || d >= capture_count - GUARD) near = 1;
    }
    if (!near && bin_power[b] > worst) worst = bin_power[b];
  }
  return 10.0 * log10(worst / (32768.0 * 32768.0) + 1e-30);
}

#ifdef __cplusplus
}
#endif

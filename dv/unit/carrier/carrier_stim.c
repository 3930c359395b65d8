#include <math.h>
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

static uint64_t rng_state;
static int stim_mod;
static double stim_amp, stim_sigma, stim_freq, stim_phase;
static double next_re, next_im, prev_re, prev_im;
static double stim_noise_deg;
static double stim_on;
static double stim_ramp_step;
static int stim_ramp_left;
static double stim_skew, last_re, last_im;

static uint64_t next_random(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return rng_state;
}

static double uniform(void) { return ((next_random() >> 11) + 0.5) / 9007199254740992.0; }

static double gauss(void) { return sqrt(-2.0 * log(uniform())) * cos(2.0 * M_PI * uniform()); }

static void draw_symbol(void) {
  int m = stim_mod == 0 ? 2 : (stim_mod == 3 ? 8 : 4);
  int k = (int)(next_random() % (uint64_t)m);
  double angle = 2.0 * M_PI * k / m + (m == 4 ? M_PI / 4 : 0.0);
  prev_re = next_re;
  prev_im = next_im;
  next_re = cos(angle);
  next_im = sin(angle);
}

void cs_init(int seed, int modulation, double amplitude, double esn0_db, double freq, double phase) {
  rng_state = 0x9e3779b97f4a7c15ull ^ ((uint64_t)(unsigned)seed * 0x2545f4914f6cdd1dull);
  if (!rng_state) rng_state = 1;
  stim_mod = modulation;
  stim_amp = amplitude;
  stim_sigma = amplitude * sqrt(0.5 * pow(10.0, -esn0_db / 10.0));
  stim_freq = freq;
  stim_phase = phase;
  next_re = next_im = prev_re = prev_im = 0.0;
  stim_noise_deg = 0.0;
  stim_on = 1.0;
  stim_ramp_left = 0;
  stim_skew = 0.0;
  last_re = last_im = 0.0;
  draw_symbol();
}

void cs_phase_step(double degrees) { stim_phase += degrees / 360.0; }

/* a phase change spread evenly over the next T/2 samples */
void cs_phase_ramp(double degrees, int samples) {
  stim_ramp_step = degrees / 360.0 / samples;
  stim_ramp_left = samples;
}

/* signal on or off (loss of signal), the noise stays */
void cs_signal(int on) { stim_on = on ? 1.0 : 0.0; }

/* carrier frequency in cycles per symbol */
void cs_frequency(double freq) { stim_freq = freq; }

/* phase noise: a random walk of the carrier phase, rms degrees per T/2 sample */
void cs_phase_noise(double rms_degrees) { stim_noise_deg = rms_degrees; }

/* timing offset: every sample is taken the given fraction of a T/2 sample early, between the noiseless
   sample before it and its own */
void cs_skew(double fraction) { stim_skew = fraction; }

/* transmitted symbol of the last centre */
double cs_symbol_re(void) { return next_re; }
double cs_symbol_im(void) { return next_im; }

static int clip16(double v) {
  long r = lround(v);
  return r > 32767 ? 32767 : (r < -32768 ? -32768 : (int)r);
}

/* one T/2 sample, sym = 1 for a symbol centre; packed {re, im}. On OQPSK the Q rail is half a symbol
   late, so its centre is the mid sample after the I centre */
uint32_t cs_sample(int sym) {
  double re, im;
  if (!sym) {
    draw_symbol();
    re = 0.5 * (prev_re + next_re);
    im = stim_mod == 2 ? prev_im : 0.5 * (prev_im + next_im);
  } else {
    re = next_re;
    im = stim_mod == 2 ? 0.5 * (prev_im + next_im) : next_im;
  }
  double c = cos(2.0 * M_PI * stim_phase), s = sin(2.0 * M_PI * stim_phase);
  double xr = stim_on * stim_amp * (re * c - im * s);
  double xi = stim_on * stim_amp * (re * s + im * c);
  double yr = (1.0 - stim_skew) * xr + stim_skew * last_re + stim_sigma * gauss();
  double yi = (1.0 - stim_skew) * xi + stim_skew * last_im + stim_sigma * gauss();
  last_re = xr;
  last_im = xi;
  stim_phase += stim_freq / 2.0 + (stim_noise_deg > 0.0 ? stim_noise_deg / 360.0 * gauss() : 0.0);
  if (stim_ramp_left > 0) {
    stim_phase += stim_ramp_step;
    stim_ramp_left--;
  }
  stim_phase -= floor(stim_phase);
  return ((uint32_t)(uint16_t)clip16(yr) << 16) | (uint16_t)clip16(yi);
}

#ifdef __cplusplus
}
#endif

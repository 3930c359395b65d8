#include <math.h>
#include <stdint.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define CARRIERS 4
#define MAX_FRAMES 64
#define MAX_PAYLOAD 4096
#define MAX_EVENTS 16

typedef struct {
  uint64_t rng;
  int mod, n, p, lp, sp, after_last;
  uint64_t uw[2], pw;
  double amp, sigma;
  double phase;      /* channel phase, turns */
  double correction; /* carrier correction, turns */
  long symbol;       /* symbols sent */
  long frame_symbol; /* position within the frame, negative before the first unique word */
  int frame;
  int pay_index;
  int seg, seg_pos, chunk;
  int label;
  double next_re, next_im, prev_re, prev_im;
  uint8_t labels[MAX_FRAMES][MAX_PAYLOAD];
  long step_at[MAX_EVENTS];
  double step_deg[MAX_EVENTS];
  int steps;
  int uw_break[MAX_EVENTS];
  int breaks;
  int break_random;
  long uw_start[MAX_FRAMES];
  long shift_at[MAX_EVENTS];
  int shift_dir[MAX_EVENTS];
  int shifts;
} carrier_t;

static carrier_t car[CARRIERS];

static uint64_t next_random(carrier_t *c) {
  c->rng ^= c->rng << 13;
  c->rng ^= c->rng >> 7;
  c->rng ^= c->rng << 17;
  return c->rng;
}

static double uniform(carrier_t *c) { return ((next_random(c) >> 11) + 0.5) / 9007199254740992.0; }

static double gauss(carrier_t *c) { return sqrt(-2.0 * log(uniform(c))) * cos(2.0 * M_PI * uniform(c)); }

void fs_config(int id, int seed, int modulation, int n, int p, int lp, int sp, int after_last,
               long long unsigned uw0, long long unsigned uw1, long long unsigned pw, double amp, double esn0_db,
               int lead) {
  carrier_t *c = &car[id];
  memset(c, 0, sizeof *c);
  c->rng = 0x9e3779b97f4a7c15ull ^ ((uint64_t)(unsigned)(seed + 77 * id) * 0x2545f4914f6cdd1dull);
  if (!c->rng) c->rng = 1;
  c->mod = modulation;
  c->n = n;
  c->p = p;
  c->lp = lp;
  c->sp = sp;
  c->after_last = after_last;
  c->uw[0] = uw0;
  c->uw[1] = uw1;
  c->pw = pw;
  c->amp = amp;
  c->sigma = amp * sqrt(0.5 * pow(10.0, -esn0_db / 10.0));
  c->frame_symbol = -lead;
  /* without a lead the first unique word starts at once, so frame 0 starts here */
  c->frame = lead > 0 ? -1 : 0;
  for (int f = 0; f < MAX_FRAMES; f++) c->uw_start[f] = -1;
}

void fs_phase_step(int id, long at_symbol, double degrees) {
  carrier_t *c = &car[id];
  if (c->steps < MAX_EVENTS) {
    c->step_at[c->steps] = at_symbol;
    c->step_deg[c->steps] = degrees;
    c->steps++;
  }
}

/* unique word of this frame index sent inverted, so it is missed */
void fs_break_uw(int id, int frame) {
  carrier_t *c = &car[id];
  if (c->breaks < MAX_EVENTS) c->uw_break[c->breaks++] = frame;
}

/* broken unique words sent as random symbols of the modulation instead */
void fs_break_random(int id) { car[id].break_random = 1; }

/* from symbol at on, the stream one symbol later (a symbol sent twice, dir 1) or earlier (a symbol left
   out, dir -1), as an OQPSK rail swap leaves it */
void fs_shift(int id, long at_symbol, int dir) {
  carrier_t *c = &car[id];
  if (c->shifts < MAX_EVENTS) {
    c->shift_at[c->shifts] = at_symbol;
    c->shift_dir[c->shifts] = dir;
    c->shifts++;
  }
}

void fs_correct(int id, int rotation) { car[id].correction += rotation / 8.0; }

static int bit_of(uint64_t lo, uint64_t hi, int j) { return j < 64 ? (int)((lo >> j) & 1) : (int)((hi >> (j - 64)) & 1); }

static void point(carrier_t *c, int label, double *re, double *im) {
  if (c->mod == 0) {
    *re = label ? -1.0 : 1.0;
    *im = 0.0;
  } else if (c->mod == 3) {
    int k = 0;
    /* the label is k xor (k >> 1) */
    for (int t = 0; t < 8; t++)
      if ((t ^ (t >> 1)) == label) k = t;
    *re = cos(2.0 * M_PI * k / 8.0);
    *im = sin(2.0 * M_PI * k / 8.0);
  } else {
    *re = ((label >> 1) & 1 ? -1.0 : 1.0) / sqrt(2.0);
    *im = (label & 1 ? -1.0 : 1.0) / sqrt(2.0);
  }
}

static int broken(carrier_t *c, int frame) {
  for (int i = 0; i < c->breaks; i++)
    if (c->uw_break[i] == frame) return 1;
  return 0;
}

/* next symbol of the frame structure */
static void frame_symbol(carrier_t *c, double *out_re, double *out_im) {
  int m = c->mod == 0 ? 2 : (c->mod == 3 ? 8 : 4);
  double re, im;
  if (c->frame_symbol < 0) {
    point(c, (int)(next_random(c) % (uint64_t)m), &re, &im);
    c->frame_symbol++;
    if (c->frame_symbol == 0) {
      c->frame = 0;
      c->seg = 0;
      c->seg_pos = 0;
    }
  } else if (c->seg == 0) {
    int j = c->n - 1 - c->seg_pos;
    int b = bit_of(c->uw[0], c->uw[1], j) ^ (broken(c, c->frame) & j);
    if (c->seg_pos == 0 && c->frame >= 0 && c->frame < MAX_FRAMES) c->uw_start[c->frame] = c->symbol;
    if (c->break_random && broken(c, c->frame)) {
      point(c, (int)(next_random(c) % (uint64_t)m), &re, &im);
    } else {
      re = b ? -1.0 : 1.0;
      im = 0.0;
    }
    if (++c->seg_pos == c->n) {
      c->seg = 1;
      c->seg_pos = 0;
      c->chunk = 0;
      c->pay_index = 0;
    }
  } else if (c->seg == 1) {
    int label = (int)(next_random(c) % (uint64_t)m);
    if (c->frame < MAX_FRAMES && c->pay_index < MAX_PAYLOAD) c->labels[c->frame][c->pay_index] = (uint8_t)label;
    point(c, label, &re, &im);
    c->pay_index++;
    c->chunk++;
    if (c->pay_index == c->p) {
      if (c->lp > 0 && c->after_last) {
        c->seg = 2;
      } else {
        c->seg = 0;
        c->frame++;
      }
      c->seg_pos = 0;
    } else if (c->lp > 0 && c->chunk == c->sp) {
      c->seg = 2;
      c->seg_pos = 0;
      c->chunk = 0;
    }
  } else {
    int j = c->lp - 1 - c->seg_pos;
    int b = (int)((c->pw >> j) & 1);
    re = b ? -1.0 : 1.0;
    im = 0.0;
    if (++c->seg_pos == c->lp) {
      c->seg_pos = 0;
      c->chunk = 0;
      if (c->pay_index == c->p) {
        c->seg = 0;
        c->frame++;
      } else {
        c->seg = 1;
      }
    }
  }
  *out_re = re;
  *out_im = im;
}

/* next transmitted symbol */
static void draw_symbol(carrier_t *c) {
  double re = c->next_re, im = c->next_im;
  int repeat = 0;
  for (int i = 0; i < c->shifts; i++) {
    if (c->shift_at[i] != c->symbol) continue;
    if (c->shift_dir[i] > 0) repeat = 1;
    else frame_symbol(c, &re, &im);
  }
  if (!repeat) frame_symbol(c, &re, &im);
  for (int i = 0; i < c->steps; i++)
    if (c->step_at[i] == c->symbol) c->phase += c->step_deg[i] / 360.0;
  c->symbol++;
  c->prev_re = c->next_re;
  c->prev_im = c->next_im;
  c->next_re = re;
  c->next_im = im;
}

static int clip16(double v) {
  long r = lround(v);
  return r > 32767 ? 32767 : (r < -32768 ? -32768 : (int)r);
}

/* one T/2 sample, the centre sample when sym is 1; packed {re, im} */
int unsigned fs_sample(int id, int sym) {
  carrier_t *c = &car[id];
  double re, im;
  if (!sym) {
    draw_symbol(c);
    re = 0.5 * (c->prev_re + c->next_re);
    im = 0.5 * (c->prev_im + c->next_im);
  } else {
    re = c->next_re;
    im = c->next_im;
  }
  double turn = c->phase - c->correction;
  double cs = cos(2.0 * M_PI * turn), sn = sin(2.0 * M_PI * turn);
  double yr = c->amp * (re * cs - im * sn) + c->sigma * gauss(c);
  double yi = c->amp * (re * sn + im * cs) + c->sigma * gauss(c);
  return ((uint32_t)(uint16_t)clip16(yr) << 16) | (uint16_t)clip16(yi);
}

/* transmitted bit b (0 = first) of payload symbol k of frame f, -1 when unknown */
int fs_payload_bit(int id, int f, int k, int b) {
  carrier_t *c = &car[id];
  int bps = c->mod == 0 ? 1 : (c->mod == 3 ? 3 : 2);
  if (f < 0 || f >= MAX_FRAMES || k >= MAX_PAYLOAD || f > c->frame) return -1;
  return (c->labels[f][k] >> (bps - 1 - b)) & 1;
}

long fs_symbols(int id) { return car[id].symbol; }

/* symbol at which the unique word of frame f was sent, -1 when not yet sent */
long fs_uw_start(int id, int f) {
  return f < 0 || f >= MAX_FRAMES ? -1 : car[id].uw_start[f];
}

#ifdef __cplusplus
}
#endif

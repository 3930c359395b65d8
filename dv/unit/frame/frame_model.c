#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

enum { SEARCH = 0, VERIFY = 1, LOCK = 2, FLYWHEEL = 3 };
enum { SEG_UW = 0, SEG_DATA = 1, SEG_PILOT = 2 };
enum { KIND_LLR = 0, KIND_REC_LO = 1, KIND_REC_HI = 2, KIND_JOB_END = 3 };
enum {
  FLAG_DISC = 0, FLAG_OVR = 1, FLAG_SLIP = 2, FLAG_UNCHECKED = 3, FLAG_TRUNCATED = 4, FLAG_CTX_ERROR = 5,
  FLAG_LOS = 6, FLAG_TIMING_UNLOCK = 7, FLAG_FLYWHEEL = 9, FLAG_OVERFLOW = 10, FLAG_SATURATION = 11
};

#define MAX_OUT 600
#define MAX_FB 16

typedef struct {
  uint64_t uw[2], pw;
  int n, p, lp, sp, after_last, search_thr, check_thr, pilot_thr, max_miss, est_shift, llr_frac;
  int16_t lock_snr;
  uint32_t step;
  int16_t ts_offset;
} cfg_t;

typedef struct {
  uint64_t hi[2], hq[2];
  uint32_t a_est, p_est;
  int est_valid;
  int state, seg, pos, ch, pay, miss, hc, prev_tl;
  uint32_t next_seq;
  uint16_t flags;
  uint64_t ts;
} state_t;

typedef struct {
  int kind;
  uint32_t d[4];
} entry_t;

static cfg_t cfg;
static state_t st;
static int job_carrier, job_seq, job_mod, job_close, job_suppress, job_bps, job_tl;
static uint16_t job_flag_bits;
static uint64_t job_base;
static int job_hb;
static int rot_active, rot_r, rot_first, rot_last;
static uint32_t km;
static int ks;
static int16_t snr;
static uint16_t noise_var;
static int sat_count;
static uint32_t sum_a, sum_p;
static entry_t out[MAX_OUT];
static int out_count;
static int fb_pos[MAX_FB], fb_rot[MAX_FB], fb_count;
static int evt_slip, evt_frame_loss, evt_ctx, evt_los, evt_tu;
static int llr_errors;

static const uint16_t g_mul = 23170;

static int msb(uint64_t x) {
  int e = 0;
  while (x >> 1) { x >>= 1; e++; }
  return e;
}

static int popcount128(const uint64_t a[2]) { return __builtin_popcountll(a[0]) + __builtin_popcountll(a[1]); }

static void hist_bits(const uint64_t h[2], int len, uint64_t out_bits[2]) {
  out_bits[0] = len >= 64 ? h[0] : (h[0] & ((1ull << len) - 1));
  int rest = len - 64;
  out_bits[1] = rest <= 0 ? 0 : (rest >= 64 ? h[1] : (h[1] & ((1ull << rest) - 1)));
}

static int corr(const uint64_t h[2], const uint64_t pat[2], int len) {
  uint64_t x[2] = {h[0] ^ pat[0], h[1] ^ pat[1]}, m[2];
  hist_bits(x, len, m);
  return len - 2 * popcount128(m);
}

static void best_rotation(int x, int y, int all, int *best, long *metric) {
  static const int cx[8] = {1, 1, 0, -1, -1, -1, 0, 1}, cy[8] = {0, 1, 1, 1, 0, -1, -1, -1};
  long m[8];
  for (int r = 0; r < 8; r++) m[r] = (long)(r % 2 == 0 ? 181 : 128) * (cx[r] * x + cy[r] * y);
  int b = 0;
  for (int r = 1; r < 8; r++)
    if ((all || r % 2 == 0) && m[r] > m[b]) b = r;
  *best = b;
  *metric = m[b];
}

static void push(int kind, const uint32_t d[4]) {
  if (out_count >= MAX_OUT) return;
  out[out_count].kind = kind;
  memcpy(out[out_count].d, d, sizeof out[out_count].d);
  out_count++;
}

static void set_bits(uint32_t d[4], int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int b = lsb + i;
    if ((value >> i) & 1) d[b / 32] |= 1u << (b % 32);
  }
}

static void send_record(uint32_t seq, uint16_t flags, uint64_t ts, uint32_t llr_count) {
  uint32_t lo[4] = {0}, hi[4] = {0};
  /* rec_lo: {timestamp[111:48], frame_seq[47:16], flags[15:0]} */
  set_bits(lo, 0, 16, flags);
  set_bits(lo, 16, 32, seq);
  set_bits(lo, 48, 64, ts);
  /* rec_hi: {pad, llr_count[71:40], snr[39:24], noise_var[23:8], modulation[7:0]} */
  set_bits(hi, 0, 8, (uint64_t)job_mod);
  set_bits(hi, 8, 16, noise_var);
  set_bits(hi, 24, 16, (uint16_t)snr);
  set_bits(hi, 40, 32, llr_count);
  push(KIND_REC_LO, lo);
  push(KIND_REC_HI, hi);
}

static int16_t sat16(int64_t v) {
  if (v > 32767) { sat_count++; return 32767; }
  if (v < -32768) { sat_count++; return -32768; }
  return (int16_t)v;
}

static int32_t gmul(int32_t x) { return (int32_t)(((int64_t)x * g_mul + 16384) >> 15); }

static void per_job_scale(void) {
  static const int gain[4] = {32768, 23170, 23170, 16384};
  uint32_t a = st.a_est >> 8;
  if (a == 0) a = 1;
  uint64_t a2 = (uint64_t)a * a;
  uint64_t n2 = (uint64_t)st.p_est > a2 + 1 ? st.p_est - a2 : 2;
  int e = msb(n2);
  uint32_t m = e >= 15 ? (uint32_t)(n2 >> (e - 15)) : (uint32_t)(n2 << (15 - e));
  int idx = (m >> 9) & 63;
  uint32_t y0 = (uint32_t)lround(32768.0 / (1.0 + (idx + 0.5) / 64.0));
  uint32_t t = (uint32_t)(((uint64_t)m * y0) >> 15);
  uint32_t y1 = (uint32_t)(((uint64_t)y0 * (65536 - t)) >> 15);
  uint32_t g = (uint32_t)(((uint64_t)y1 * gain[job_mod]) >> 13);
  uint64_t q = (uint64_t)a * g;
  int b = msb(q);
  km = b > 15 ? (uint32_t)(q >> (b - 15)) : (uint32_t)q;
  ks = 15 + e - cfg.llr_frac - (b > 15 ? b - 15 : 0);
  if (ks < 0) ks = 0;
  if ((n2 >> 11) > 65535) { noise_var = 65535; sat_count++; }
  else noise_var = (uint16_t)(n2 >> 11);
  int la2 = 64 * msb(a2), ln2 = 64 * msb(n2);
  {
    int ea = msb(a2), en = msb(n2);
    int fa = (int)(((a2 << 6) >> ea) & 63), fn = (int)(((n2 << 6) >> en) & 63);
    la2 += (int)lround(64.0 * log2(1.0 + fa / 64.0));
    ln2 += (int)lround(64.0 * log2(1.0 + fn / 64.0));
  }
  long prod = (long)(la2 - ln2) * 3083 + 128;
  snr = (int16_t)(prod >> 8);
}

static uint64_t stamp(int n) {
  int64_t pos = (int64_t)n * cfg.step - (int64_t)(cfg.n - 1) * 2 * cfg.step;
  return job_base + (uint64_t)(pos >> (28 - job_hb));
}

static void open_frame(int n, int flywheel) {
  st.next_seq++;
  st.flags = job_flag_bits | (flywheel ? (1u << FLAG_FLYWHEEL) : 0);
  st.ts = stamp(n);
  st.pay = 0;
  st.ch = 0;
  st.pos = 0;
  st.seg = SEG_DATA;
}

static void release(uint16_t extra) {
  if (st.pay != 0) send_record(st.next_seq - 1, st.flags | extra, st.ts, (uint32_t)st.pay * job_bps);
}

static void feedback(int n, int r) {
  if (fb_count < MAX_FB) {
    fb_pos[fb_count] = n;
    fb_rot[fb_count] = r;
    fb_count++;
  }
  rot_active = 1;
  rot_r = r;
  rot_first = n + 1;
  rot_last = n + 16;
}

void fm_job_start(int carrier, int seq, int modulation, int fresh, int close, int disc, int ctx_lost,
                  int timing_lock, int los, int ovr, int overflow, long long unsigned base_ts,
                  int unsigned sample_number, int hb, const long long unsigned *cfg_words,
                  const long long unsigned *state_words, int cfg_dbe, int state_dbe) {
  const uint64_t *c = (const uint64_t *)cfg_words, *s = (const uint64_t *)state_words;
  job_carrier = carrier;
  job_seq = seq;
  job_mod = modulation;
  job_close = close;
  job_bps = modulation == 0 ? 1 : (modulation == 3 ? 3 : 2);
  job_tl = timing_lock;
  job_hb = hb;
  cfg.uw[0] = c[0];
  cfg.uw[1] = c[1];
  cfg.pw = c[2];
  cfg.n = c[3] & 255;
  cfg.p = (c[3] >> 8) & 0x1ffff;
  cfg.lp = (c[3] >> 25) & 127;
  cfg.sp = (c[3] >> 32) & 0x1fff;
  cfg.after_last = (c[3] >> 45) & 1;
  cfg.search_thr = c[4] & 255;
  cfg.check_thr = (c[4] >> 8) & 255;
  cfg.pilot_thr = (c[4] >> 16) & 255;
  cfg.max_miss = (c[4] >> 24) & 15;
  cfg.est_shift = (c[4] >> 28) & 7;
  cfg.llr_frac = (c[4] >> 32) & 15;
  cfg.lock_snr = (int16_t)(c[4] >> 48);
  cfg.step = (uint32_t)c[5];
  cfg.ts_offset = (int16_t)(c[5] >> 32);
  st.hi[0] = s[0];
  st.hi[1] = s[1];
  st.hq[0] = s[2];
  st.hq[1] = s[3];
  st.a_est = s[4] & 0xffffff;
  st.p_est = (uint32_t)(s[4] >> 24);
  st.est_valid = (s[4] >> 56) & 1;
  st.state = s[5] & 3;
  st.seg = (s[5] >> 2) & 3;
  st.pos = (s[5] >> 4) & 127;
  st.ch = (s[5] >> 11) & 0x1fff;
  st.pay = (s[5] >> 24) & 0x1ffff;
  st.miss = (s[5] >> 41) & 15;
  st.hc = (s[5] >> 45) & 255;
  st.prev_tl = (s[5] >> 53) & 1;
  st.next_seq = (uint32_t)s[6];
  st.flags = (uint16_t)(s[6] >> 32);
  st.ts = s[7];
  if (state_dbe & (1 << 4)) {
    st.a_est = 0;
    st.p_est = 0;
    st.est_valid = 0;
  }
  out_count = 0;
  fb_count = 0;
  sat_count = 0;
  sum_a = sum_p = 0;
  rot_active = 0;
  evt_slip = evt_frame_loss = 0;
  job_flag_bits = (uint16_t)((los << FLAG_LOS) | (ovr << FLAG_OVR) | (overflow << FLAG_OVERFLOW) |
                             ((!timing_lock) << FLAG_TIMING_UNLOCK));
  per_job_scale();
  {
    int64_t base = (int64_t)(uint64_t)sample_number + cfg.ts_offset;
    job_base = (uint64_t)base_ts + ((uint64_t)base << (hb + 2));
  }
  int lost = ctx_lost || cfg_dbe || state_dbe;
  evt_ctx = lost;
  evt_los = los;
  evt_tu = !timing_lock && st.prev_tl && !fresh && !state_dbe;
  if ((disc || lost) && st.state != SEARCH && !state_dbe) evt_frame_loss = 1;
  if ((close || fresh || lost || disc) && !state_dbe && st.state != SEARCH && st.pay != 0) {
    uint16_t f = st.flags;
    if (st.seg == SEG_UW) f |= 1u << FLAG_UNCHECKED;
    else {
      f |= 1u << FLAG_TRUNCATED;
      if (disc) f |= 1u << FLAG_DISC;
    }
    if (lost) f |= 1u << FLAG_CTX_ERROR;
    send_record(st.next_seq - 1, f, st.ts, (uint32_t)st.pay * job_bps);
  }
  if (fresh || lost) {
    memset(&st, 0, sizeof st);
  } else if (close) {
    st.state = SEARCH;
    st.miss = 0;
  } else if (disc) {
    st.state = SEARCH;
    st.miss = 0;
    st.hc = 0;
  } else if (st.state != SEARCH && st.seg != SEG_UW) {
    st.flags |= job_flag_bits;
  } else if (st.state != SEARCH) {
    st.flags |= (uint16_t)((!timing_lock) << FLAG_TIMING_UNLOCK);
  }
  st.prev_tl = timing_lock;
  job_suppress = lost;
}

static void symbol(int n, int re, int im) {
  /* correlator history */
  st.hi[1] = (st.hi[1] << 1) | (st.hi[0] >> 63);
  st.hi[0] = (st.hi[0] << 1) | (re < 0);
  st.hq[1] = (st.hq[1] << 1) | (st.hq[0] >> 63);
  st.hq[0] = (st.hq[0] << 1) | (im < 0);
  if (st.hc < 255) st.hc++;
  int ci = corr(st.hi, cfg.uw, cfg.n), cq = corr(st.hq, cfg.uw, cfg.n);
  uint64_t pw[2] = {cfg.pw, 0};
  uint64_t lo_i[2] = {st.hi[0], 0}, lo_q[2] = {st.hq[0], 0};
  int pi = corr(lo_i, pw, cfg.lp), pq = corr(lo_q, pw, cfg.lp);
  int all = job_mod == 3, uw_r, p_r;
  long uw_m, p_m;
  best_rotation(ci, cq, all, &uw_r, &uw_m);
  best_rotation(pi, pq, all, &p_r, &p_m);

  /* synchronizer */
  int payload = 0, frame_start = 0;
  if (st.state == SEARCH) {
    if (st.hc >= cfg.n && uw_m >= 181L * cfg.search_thr) {
      if (uw_r) feedback(n, uw_r);
      open_frame(n, 0);
      st.state = VERIFY;
    }
  } else if (st.seg == SEG_DATA) {
    payload = 1;
    frame_start = st.pay == 0;
    st.pay++;
    st.ch++;
    if (st.pay == cfg.p) {
      st.seg = (cfg.lp > 0 && cfg.after_last) ? SEG_PILOT : SEG_UW;
      st.pos = 0;
    } else if (cfg.lp > 0 && st.ch == cfg.sp) {
      st.seg = SEG_PILOT;
      st.pos = 0;
      st.ch = 0;
    }
  } else if (st.seg == SEG_PILOT) {
    if (st.pos + 1 < cfg.lp) st.pos++;
    else {
      if (p_m >= 181L * cfg.pilot_thr && p_r != 0) {
        st.flags |= 1u << FLAG_SLIP;
        feedback(n, p_r);
        evt_slip = 1;
      }
      st.pos = 0;
      st.ch = 0;
      st.seg = st.pay == cfg.p ? SEG_UW : SEG_DATA;
    }
  } else {
    if (st.pos + 1 < cfg.n) st.pos++;
    else {
      st.pos = 0;
      if (uw_m >= 181L * cfg.check_thr) {
        uint16_t extra = 0;
        if (uw_r) {
          extra = 1u << FLAG_SLIP;
          feedback(n, uw_r);
          evt_slip = 1;
        }
        release(extra);
        open_frame(n, 0);
        st.state = LOCK;
        st.miss = 0;
      } else {
        release(1u << FLAG_UNCHECKED);
        if (st.state == VERIFY || st.miss + 1 >= cfg.max_miss) {
          st.state = SEARCH;
          st.miss = 0;
          evt_frame_loss = 1;
        } else {
          st.miss++;
          open_frame(n, 1);
          st.state = FLYWHEEL;
        }
      }
    }
  }

  /* symbols in flight */
  int32_t zr = re, zi = im;
  if (rot_active && n >= rot_first && n <= rot_last) {
    int32_t wr = zr, wi = zi;
    for (int k = 0; k < (rot_r >> 1); k++) {
      int32_t t = wr;
      wr = wi;
      wi = -t;
    }
    int before = sat_count;
    if (rot_r & 1) {
      zr = sat16(gmul(wr + wi));
      zi = sat16(gmul(wi - wr));
    } else {
      zr = sat16(wr);
      zi = sat16(wi);
    }
    if (sat_count != before && st.state != SEARCH) st.flags |= 1u << FLAG_SATURATION;
  }

  /* metrics */
  int32_t c[8];
  c[0] = zr;
  c[2] = zi;
  c[4] = -zr;
  c[6] = -zi;
  c[1] = gmul(zr + zi);
  c[3] = gmul(zi - zr);
  c[5] = -c[1];
  c[7] = -c[3];
  int32_t d[3] = {0, 0, 0}, radial;
#define MAX4(a, b, e, f) (imax(imax(c[a], c[b]), imax(c[e], c[f])))
  int32_t imax(int32_t, int32_t);
  if (job_mod == 3) {
    d[0] = MAX4(0, 1, 2, 3) - MAX4(4, 5, 6, 7);
    d[1] = MAX4(0, 1, 6, 7) - MAX4(2, 3, 4, 5);
    d[2] = MAX4(0, 3, 4, 7) - MAX4(1, 2, 5, 6);
    radial = imax(MAX4(0, 1, 2, 3), MAX4(4, 5, 6, 7));
  } else if (job_mod == 0) {
    d[0] = zr;
    radial = zr < 0 ? -zr : zr;
  } else {
    d[0] = zr;
    d[1] = zi;
    radial = MAX4(1, 3, 5, 7);
  }
  sum_a += (uint32_t)radial;
  sum_p += (uint32_t)(((uint64_t)((int64_t)zr * zr) + (uint64_t)((int64_t)zi * zi)) >> 8);

  if (payload) {
    uint32_t e[4] = {0};
    for (int b = 0; b < job_bps; b++) {
      int64_t t = (int64_t)d[b] * km;
      int64_t v = ks == 0 ? t : (t + ((int64_t)1 << (ks - 1))) >> ks;
      if (v > 31) { v = 31; sat_count++; }
      else if (v < -31) { v = -31; sat_count++; }
      int llr = v == 0 ? (d[b] < 0 ? -1 : 1) : (int)v;
      if ((llr < 0) != (d[b] < 0)) llr_errors++;
      set_bits(e, 6 * b, 6, (uint64_t)(llr & 63));
    }
    /* {pad, frame_start[20], count[19:18], llr[17:0]} */
    set_bits(e, 18, 2, (uint64_t)job_bps);
    set_bits(e, 20, 1, (uint64_t)frame_start);
    push(KIND_LLR, e);
  }
}

int32_t imax(int32_t a, int32_t b) { return a > b ? a : b; }

void fm_sample(int p, int re, int im) {
  if (job_suppress || !(p & 1)) return;
  symbol(p, (int16_t)re, (int16_t)im);
}

void fm_job_end(void) {
  if (!job_close && !job_suppress) {
    if (!st.est_valid) {
      st.a_est = sum_a & 0xffffff;
      st.p_est = sum_p;
      st.est_valid = 1;
    } else {
      int64_t da = (int64_t)sum_a - st.a_est, dp = (int64_t)sum_p - st.p_est;
      st.a_est = (uint32_t)((int64_t)st.a_est + (da >> cfg.est_shift)) & 0xffffff;
      st.p_est = (uint32_t)((int64_t)st.p_est + (dp >> cfg.est_shift));
    }
  }
  uint32_t z[4] = {0};
  push(KIND_JOB_END, z);
}

int fm_out_count(void) { return out_count; }

void fm_out_get(int i, int *kind, int unsigned *d0, int unsigned *d1, int unsigned *d2, int unsigned *d3) {
  *kind = out[i].kind;
  *d0 = out[i].d[0];
  *d1 = out[i].d[1];
  *d2 = out[i].d[2];
  *d3 = out[i].d[3];
}

int fm_fb_count(void) { return fb_count; }
int fm_fb_pos(int i) { return fb_pos[i]; }
int fm_fb_rot(int i) { return fb_rot[i]; }

/* {carrier[28:25], timing_lock, carrier_lock, frame_lock, slip, timing_unlock, frame_loss, eq_reset,
   ctx_error, los, snr[15:0]} */
int unsigned fm_status(void) {
  uint32_t v = (uint32_t)(uint16_t)snr;
  v |= (uint32_t)evt_los << 16;
  v |= (uint32_t)evt_ctx << 17;
  v |= (uint32_t)evt_frame_loss << 19;
  v |= (uint32_t)evt_tu << 20;
  v |= (uint32_t)evt_slip << 21;
  v |= (uint32_t)(st.state == LOCK || st.state == FLYWHEEL) << 22;
  v |= (uint32_t)(snr >= cfg.lock_snr) << 23;
  v |= (uint32_t)job_tl << 24;
  v |= (uint32_t)job_carrier << 25;
  return v;
}

long long unsigned fm_state_word(int i) {
  switch (i) {
    case 0: return st.hi[0];
    case 1: return st.hi[1];
    case 2: return st.hq[0];
    case 3: return st.hq[1];
    case 4: return (uint64_t)st.a_est | ((uint64_t)st.p_est << 24) | ((uint64_t)st.est_valid << 56);
    case 5:
      return (uint64_t)st.state | ((uint64_t)st.seg << 2) | ((uint64_t)st.pos << 4) | ((uint64_t)st.ch << 11) |
             ((uint64_t)st.pay << 24) | ((uint64_t)st.miss << 41) | ((uint64_t)st.hc << 45) |
             ((uint64_t)st.prev_tl << 53);
    case 6: return (uint64_t)st.next_seq | ((uint64_t)st.flags << 32);
    default: return st.ts;
  }
}

int fm_sat(void) { return sat_count; }
int fm_llr_errors(void) { return llr_errors; }
int fm_state(void) { return st.state; }

#ifdef __cplusplus
}
#endif

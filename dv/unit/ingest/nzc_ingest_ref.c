/* cycle model of nzc_ingest written from the ingest specification; cycle 0 is
   the first cycle out of reset, outputs of cycle t depend on inputs before t */
#include <stdint.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define RING 256
#define LATENCY 7
#define POWER_DELAY 7
#define COUNT_MAX 0xffffffffull

typedef struct {
  int valid;
  int32_t value[4]; /* i0, q0, i1, q1 */
} beat_in_t;

typedef struct {
  int dc_enable;
  int dc_shift;
  int window_log2;
  uint32_t ovr_level;
} cfg_t;

typedef struct {
  int gap;
  int ovr;
  int32_t value[4];
  int gap_start;
  int sat;
} beat_out_t;

static int64_t cycle;
static beat_in_t beats[RING];
static cfg_t cfgs[RING];
static beat_out_t outs[RING];
static int64_t estimate[2][RING];
static int64_t groups_done;
static uint64_t ovr_count;
static uint64_t gap_count;
static int64_t power_done;
static uint64_t window_index;
static uint64_t window_sum;
static uint32_t power_value;
static uint32_t power_pending[RING];
static int power_pending_valid[RING];

static int64_t floor_shift(int64_t value, int shift) {
  int64_t divisor = (int64_t)1 << shift;
  if (value >= 0) {
    return value / divisor;
  }
  return -((-value + divisor - 1) / divisor);
}

static int32_t rounded(int64_t value) { return (int32_t)floor_shift(value + 32768, 16); }

void nzc_ingest_ref_reset(void) {
  cycle = 0;
  memset(beats, 0, sizeof(beats));
  memset(cfgs, 0, sizeof(cfgs));
  memset(outs, 0, sizeof(outs));
  memset(estimate, 0, sizeof(estimate));
  groups_done = 0;
  ovr_count = 0;
  gap_count = 0;
  power_done = 0;
  window_index = 0;
  window_sum = 0;
  power_value = 0;
  memset(power_pending, 0, sizeof(power_pending));
  memset(power_pending_valid, 0, sizeof(power_pending_valid));
}

void nzc_ingest_ref_set_counts(uint32_t ovr, uint32_t gap) {
  ovr_count = ovr;
  gap_count = gap;
}

/* group m updates with the shift presented in cycle 4m + 6 */
static void update_estimates(void) {
  while (4 * groups_done + 6 <= cycle - 1) {
    int64_t m = groups_done;
    int complete = 1;
    int shift = cfgs[(4 * m + 6) % RING].dc_shift;
    for (int rail = 0; rail < 2; rail++) {
      int64_t sum = 0;
      for (int64_t c = 4 * m; c < 4 * m + 4; c++) {
        sum += beats[c % RING].value[rail] + beats[c % RING].value[rail + 2];
      }
      int64_t current = estimate[rail][m % RING];
      int64_t next = current;
      for (int64_t c = 4 * m; c < 4 * m + 4; c++) {
        complete &= beats[c % RING].valid;
      }
      if (complete) {
        next = current + floor_shift(sum * 8192 - current, shift);
      }
      estimate[rail][(m + 1) % RING] = next;
    }
    groups_done++;
  }
}

static beat_out_t make_beat(int64_t c) {
  beat_out_t out;
  memset(&out, 0, sizeof(out));
  out.gap = 1;
  if (c < 0) {
    return out;
  }
  const beat_in_t *in = &beats[c % RING];
  if (!in->valid) {
    out.gap_start = c == 0 || beats[(c - 1) % RING].valid;
    return out;
  }
  out.gap = 0;
  uint32_t level = cfgs[(c + 1) % RING].ovr_level;
  int enable = cfgs[(c + 5) % RING].dc_enable;
  int64_t m = c / 4;
  for (int sample = 0; sample < 2; sample++) {
    int32_t i = in->value[2 * sample];
    int32_t q = in->value[2 * sample + 1];
    uint32_t mag_i = (uint32_t)(i < 0 ? -i : i);
    uint32_t mag_q = (uint32_t)(q < 0 ? -q : q);
    if (mag_i >= level || mag_q >= level) {
      out.ovr |= 1 << sample;
    }
  }
  for (int index = 0; index < 4; index++) {
    int32_t x = in->value[index];
    int rail = index % 2;
    if (!enable) {
      out.value[index] = x;
      continue;
    }
    int32_t y = x - rounded(estimate[rail][m % RING]);
    if (y > 32767) {
      y = 32767;
      out.sat++;
    } else if (y < -32768) {
      y = -32768;
      out.sat++;
    }
    out.value[index] = y;
  }
  return out;
}

/* the valid beat on the output in cycle t uses the window size presented in t + 1 */
static void update_power(void) {
  while (power_done <= cycle - 2) {
    int64_t t = power_done;
    const beat_out_t *out = &outs[t % RING];
    if (!out->gap) {
      int w = cfgs[(t + 1) % RING].window_log2;
      uint64_t p = 0;
      for (int index = 0; index < 4; index++) {
        p += (uint64_t)((int64_t)out->value[index] * out->value[index]);
      }
      window_sum = window_index == 0 ? p : window_sum + p;
      uint64_t mask = (w == 0) ? 0 : ((1ull << w) - 1);
      if ((window_index & mask) == mask) {
        power_pending[(t + POWER_DELAY) % RING] = (uint32_t)(window_sum >> (w + 1));
        power_pending_valid[(t + POWER_DELAY) % RING] = 1;
        window_index = 0;
      } else {
        window_index++;
      }
    }
    power_done++;
  }
  if (power_pending_valid[cycle % RING]) {
    power_value = power_pending[cycle % RING];
    power_pending_valid[cycle % RING] = 0;
  }
}

void nzc_ingest_ref_outputs(int *gap, int *ovr, int *i0, int *q0, int *i1, int *q1,
                            uint64_t *timestamp, int *dc_i, int *dc_q, uint32_t *power,
                            uint32_t *ovr_total, uint32_t *gap_total, int *gap_start, int *sat) {
  update_estimates();
  update_power();
  beat_out_t out = make_beat(cycle - LATENCY);
  outs[cycle % RING] = out;
  *gap = out.gap;
  *ovr = out.ovr;
  *i0 = out.value[0];
  *q0 = out.value[1];
  *i1 = out.value[2];
  *q1 = out.value[3];
  *timestamp = (uint64_t)cycle * 2;
  int64_t j = cycle >= 6 ? (cycle - 6) / 4 : 0;
  *dc_i = rounded(estimate[0][j % RING]);
  *dc_q = rounded(estimate[1][j % RING]);
  *power = power_value;
  *ovr_total = (uint32_t)ovr_count;
  *gap_total = (uint32_t)gap_count;
  *gap_start = out.gap_start;
  *sat = out.sat;
}

/* inputs of the current cycle, then advance */
void nzc_ingest_ref_inputs(int tvalid, uint64_t tdata, int dc_enable, int dc_shift,
                           int window_log2, int ovr_level, int clear) {
  beat_in_t *in = &beats[cycle % RING];
  in->valid = tvalid;
  for (int index = 0; index < 4; index++) {
    in->value[index] = tvalid ? (int16_t)((tdata >> (16 * index)) & 0xffff) : 0;
  }
  cfg_t *cfg = &cfgs[cycle % RING];
  cfg->dc_enable = dc_enable;
  cfg->dc_shift = dc_shift;
  cfg->window_log2 = window_log2;
  cfg->ovr_level = (uint32_t)ovr_level & 0xffff;

  const beat_out_t *out = &outs[cycle % RING];
  uint64_t ovr_base = clear ? 0 : ovr_count;
  uint64_t gap_base = clear ? 0 : gap_count;
  ovr_base += (uint64_t)((out->ovr & 1) + ((out->ovr >> 1) & 1));
  gap_base += (uint64_t)out->gap_start;
  ovr_count = ovr_base > COUNT_MAX ? COUNT_MAX : ovr_base;
  gap_count = gap_base > COUNT_MAX ? COUNT_MAX : gap_base;
  cycle++;
}

#ifdef __cplusplus
}
#endif

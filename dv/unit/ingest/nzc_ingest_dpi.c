#include <stdint.h>
#include <string.h>

#include "../../model/nzc_model.h"

#ifdef __cplusplus
extern "C" {
#endif

static nzc_ingest_t ingest;
static nzc_ingest_cfg_t last_cfg;

void nzc_ingest_dpi_reset(void) {
  nzc_model_ingest_reset(&ingest);
  memset(&last_cfg, 0, sizeof(last_cfg));
}

void nzc_ingest_dpi_set_counts(uint32_t ovr, uint32_t gap) {
  ingest.ovr_count = ovr;
  ingest.gap_count = gap;
}

/* the outputs of a cycle do not depend on its inputs, so a copy of the model is stepped with the last ones */
void nzc_ingest_dpi_outputs(int *gap, int *ovr, int *i0, int *q0, int *i1, int *q1, uint64_t *timestamp,
                            int *dc_i, int *dc_q, uint32_t *power, uint32_t *ovr_total, uint32_t *gap_total,
                            int *gap_start, int *sat) {
  nzc_ingest_t ahead = ingest;
  nzc_ingest_out_t out;

  nzc_model_ingest(&ahead, &last_cfg, 0, 0, 0, &out);
  *gap = out.beat.gap;
  *ovr = out.beat.ovr[0] | (out.beat.ovr[1] << 1);
  *i0 = out.beat.smp[0].re;
  *q0 = out.beat.smp[0].im;
  *i1 = out.beat.smp[1].re;
  *q1 = out.beat.smp[1].im;
  *timestamp = out.timestamp;
  *dc_i = out.dc_re;
  *dc_q = out.dc_im;
  *power = out.power;
  *ovr_total = out.ovr_count;
  *gap_total = out.gap_count;
  *gap_start = out.gap_start;
  *sat = out.sat;
}

/* inputs of the current cycle, then advance */
void nzc_ingest_dpi_inputs(int tvalid, uint64_t tdata, int dc_enable, int dc_shift, int window_log2, int ovr_level,
                           int clear) {
  nzc_ingest_out_t out;

  last_cfg.dc_enable = dc_enable;
  last_cfg.dc_shift = dc_shift;
  last_cfg.power_window_log2 = window_log2;
  last_cfg.ovr_level = (uint16_t)ovr_level;
  nzc_model_ingest(&ingest, &last_cfg, clear, tvalid, tvalid ? tdata : 0, &out);
}

#ifdef __cplusplus
}
#endif

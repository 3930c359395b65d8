#ifndef NZC_MODEL_CTX_H
#define NZC_MODEL_CTX_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Each list below names the fields of one context word as X(field, lsb, width). NZC_CTX_WORD turns a list
   into a struct with one uint64_t per field and the helpers <type>_unpack and <type>_pack. Packing writes
   zero to the bits that no field names, and unpacking returns a signed field as its raw bits. */

/* mf bank */
#define NZC_CTX_MF_CFG_JOB(X) X(modulation, 0, 3)
#define NZC_CTX_MF_CFG_AGC(X) \
    X(agc_target, 0, 32) X(agc_init_gain, 32, 16) X(agc_step_shift, 48, 4) X(agc_tol_shift, 52, 4) \
    X(agc_enable, 56, 1)
#define NZC_CTX_MF_CFG_COEF(X) X(coef0, 0, 16) X(coef1, 16, 16) X(coef2, 32, 16) X(coef3, 48, 16)
#define NZC_CTX_MF_CFG_CENTRE(X) X(coef, 0, 16)
#define NZC_CTX_MF_STATE_GAIN(X) X(gain, 0, 16)

/* timing bank */
#define NZC_CTX_TIMING_CFG_LOOP(X) X(step, 0, 32) X(kp, 32, 16) X(ki, 48, 16)
#define NZC_CTX_TIMING_CFG_SHIFT(X) \
    X(kp_shift, 0, 5) X(ki_shift, 8, 5) X(lock_shift, 16, 4) X(unlock_shift, 20, 4) X(loop_enable, 24, 1) \
    X(kp_track, 25, 3) X(ki_track, 28, 3)
#define NZC_CTX_TIMING_STATE_PHASE(X) X(mu, 0, 30) X(lock, 32, 1)
#define NZC_CTX_TIMING_STATE_FILTER(X) X(integral, 0, 32) X(v, 32, 32)
#define NZC_CTX_TIMING_STATE_CENTRE(X) X(centre_im, 0, 16) X(centre_re, 16, 16)

/* eq bank. Rail 3w + k of tap word w is field rail<k>, with even rails real and odd rails imaginary.
   Sample 0 of line word i is x[-(2i+1)] and sample 1 is x[-(2i+2)]. */
#define NZC_CTX_EQ_CFG_CMA(X) \
    X(cma_r2, 0, 32) X(mu_cma, 32, 5) X(cma_en, 37, 1) X(dd_gate, 38, 2) X(mu_dd, 40, 5) X(dd_en, 45, 1) X(div_en, 46, 1) \
    X(dd_on, 48, 8) X(dd_off, 56, 8)
#define NZC_CTX_EQ_CFG_LIMIT(X) X(tap_limit, 0, 32) X(err_limit, 32, 32)
#define NZC_CTX_EQ_CFG_LEAK(X) X(leak, 0, 4)
#define NZC_CTX_EQ_STATE_TAPS(X) X(rail0, 0, 21) X(rail1, 21, 21) X(rail2, 42, 21)
#define NZC_CTX_EQ_STATE_MODE(X) \
    X(rail, 0, 21) X(mode, 21, 1) X(acq, 22, 1) X(run_dd, 23, 8) X(run_nd, 31, 8) X(div_count, 39, 16) X(level, 55, 1)
#define NZC_CTX_EQ_STATE_LINE(X) X(sample0_im, 0, 16) X(sample0_re, 16, 16) X(sample1_im, 32, 16) X(sample1_re, 48, 16)

/* carrier bank */
#define NZC_CTX_CARRIER_CFG_LOOP(X) \
    X(kp, 0, 5) X(ki, 8, 5) X(kf, 16, 5) X(pll_en, 24, 1) X(fll_en, 25, 1) X(blk_en, 26, 1) X(pilot_en, 27, 1) \
    X(lock_on, 32, 8) X(lock_off, 40, 8) X(kb, 48, 5) X(kpil, 56, 5)
#define NZC_CTX_CARRIER_CFG_INIT(X) X(nu_init, 0, 32) X(ref_radius, 32, 15) X(drop_thr, 48, 7) \
    X(blk_min, 55, 8)
#define NZC_CTX_CARRIER_STATE_PHASE(X) X(theta, 0, 32) X(nu, 32, 32)
#define NZC_CTX_CARRIER_STATE_LOCK(X) \
    X(phi_prev, 0, 16) X(prev_valid, 16, 1) X(drop_count, 17, 4) X(recover, 21, 1) X(framed, 22, 1) X(held, 23, 1) \
    X(score, 24, 8) X(lock, 32, 1) X(gear, 33, 3) \
    X(low, 36, 1) X(timing, 37, 1) X(detect, 38, 1) X(known_gap, 39, 17) X(known_span, 56, 8)
#define NZC_CTX_CARRIER_STATE_HISTORY(X) X(d510_re, 0, 16) X(d511_re, 16, 16) X(d511_im, 32, 16) X(swap, 48, 1) \
    X(slip_carry, 49, 8) X(slip_locked, 57, 1) X(slip_pending, 58, 1) X(hold_count, 59, 2) \
    X(turn, 61, 1) X(turn_back, 62, 1)

/* frame bank */
#define NZC_CTX_FRAME_CFG_PATTERN(X) X(pattern, 0, 64)
#define NZC_CTX_FRAME_CFG_LENGTH(X) \
    X(uw_len, 0, 8) X(payload_len, 8, 17) X(pilot_len, 25, 7) X(pilot_spacing, 32, 13) X(pilot_after_last, 45, 1)
#define NZC_CTX_FRAME_CFG_THRESHOLD(X) \
    X(search_thr, 0, 8) X(check_thr, 8, 8) X(pilot_thr, 16, 8) X(max_miss, 24, 4) X(est_shift, 28, 3) \
    X(llr_frac, 32, 4) X(lock_snr, 48, 16)
#define NZC_CTX_FRAME_CFG_STAMP(X) X(step, 0, 32) X(ts_offset, 32, 16)
#define NZC_CTX_FRAME_STATE_HISTORY(X) X(signs, 0, 64)
#define NZC_CTX_FRAME_STATE_ESTIMATE(X) X(a_est, 0, 24) X(p_est, 24, 32) X(est_valid, 56, 1) X(block_im_high, 57, 7)
#define NZC_CTX_FRAME_STATE_SYNC(X) \
    X(state, 0, 2) X(seg, 2, 2) X(pos, 4, 7) X(ch, 11, 13) X(pay, 24, 17) X(miss, 41, 4) X(hist_count, 45, 8) \
    X(prev_timing_lock, 53, 1) X(early, 54, 1) X(early_rot, 55, 3) X(late, 58, 1) X(block_re_high, 59, 3)
#define NZC_CTX_FRAME_STATE_RECORD(X) X(next_seq, 0, 32) X(flags, 32, 16) X(block_im_low, 48, 16)
#define NZC_CTX_FRAME_STATE_STAMP(X) X(ts, 0, 64)
#define NZC_CTX_FRAME_STATE_CLOSING(X) X(flags, 0, 16) X(count, 16, 18) X(since, 34, 8) X(valid, 42, 1) X(newer, 43, 1) X(block_re_low, 44, 20)

static inline uint64_t nzc_ctx_mask(int width) { return width >= 64 ? ~UINT64_C(0) : (UINT64_C(1) << width) - 1; }

static inline uint64_t nzc_ctx_get(uint64_t word, int lsb, int width) { return (word >> lsb) & nzc_ctx_mask(width); }

static inline uint64_t nzc_ctx_put(uint64_t value, int lsb, int width) { return (value & nzc_ctx_mask(width)) << lsb; }

#define NZC_CTX_MEMBER(name, lsb, width) uint64_t name;
#define NZC_CTX_UNPACK(name, lsb, width) fields.name = nzc_ctx_get(word, lsb, width);
#define NZC_CTX_PACK(name, lsb, width) word |= nzc_ctx_put(fields->name, lsb, width);
#define NZC_CTX_WORD(type, LIST)                                     \
    typedef struct {                                                 \
        LIST(NZC_CTX_MEMBER)                                         \
    } type##_t;                                                      \
    static inline type##_t type##_unpack(uint64_t word)              \
    {                                                                \
        type##_t fields;                                             \
        LIST(NZC_CTX_UNPACK)                                         \
        return fields;                                               \
    }                                                                \
    static inline uint64_t type##_pack(const type##_t *fields)       \
    {                                                                \
        uint64_t word = 0;                                           \
        LIST(NZC_CTX_PACK)                                           \
        return word;                                                 \
    }

NZC_CTX_WORD(nzc_ctx_mf_cfg_job, NZC_CTX_MF_CFG_JOB)
NZC_CTX_WORD(nzc_ctx_mf_cfg_agc, NZC_CTX_MF_CFG_AGC)
NZC_CTX_WORD(nzc_ctx_mf_cfg_coef, NZC_CTX_MF_CFG_COEF)
NZC_CTX_WORD(nzc_ctx_mf_cfg_centre, NZC_CTX_MF_CFG_CENTRE)
NZC_CTX_WORD(nzc_ctx_mf_state_gain, NZC_CTX_MF_STATE_GAIN)
NZC_CTX_WORD(nzc_ctx_timing_cfg_loop, NZC_CTX_TIMING_CFG_LOOP)
NZC_CTX_WORD(nzc_ctx_timing_cfg_shift, NZC_CTX_TIMING_CFG_SHIFT)
NZC_CTX_WORD(nzc_ctx_timing_state_phase, NZC_CTX_TIMING_STATE_PHASE)
NZC_CTX_WORD(nzc_ctx_timing_state_filter, NZC_CTX_TIMING_STATE_FILTER)
NZC_CTX_WORD(nzc_ctx_timing_state_centre, NZC_CTX_TIMING_STATE_CENTRE)
NZC_CTX_WORD(nzc_ctx_eq_cfg_cma, NZC_CTX_EQ_CFG_CMA)
NZC_CTX_WORD(nzc_ctx_eq_cfg_limit, NZC_CTX_EQ_CFG_LIMIT)
NZC_CTX_WORD(nzc_ctx_eq_cfg_leak, NZC_CTX_EQ_CFG_LEAK)
NZC_CTX_WORD(nzc_ctx_eq_state_taps, NZC_CTX_EQ_STATE_TAPS)
NZC_CTX_WORD(nzc_ctx_eq_state_mode, NZC_CTX_EQ_STATE_MODE)
NZC_CTX_WORD(nzc_ctx_eq_state_line, NZC_CTX_EQ_STATE_LINE)
NZC_CTX_WORD(nzc_ctx_carrier_cfg_loop, NZC_CTX_CARRIER_CFG_LOOP)
NZC_CTX_WORD(nzc_ctx_carrier_cfg_init, NZC_CTX_CARRIER_CFG_INIT)
NZC_CTX_WORD(nzc_ctx_carrier_state_phase, NZC_CTX_CARRIER_STATE_PHASE)
NZC_CTX_WORD(nzc_ctx_carrier_state_lock, NZC_CTX_CARRIER_STATE_LOCK)
NZC_CTX_WORD(nzc_ctx_carrier_state_history, NZC_CTX_CARRIER_STATE_HISTORY)
NZC_CTX_WORD(nzc_ctx_frame_cfg_pattern, NZC_CTX_FRAME_CFG_PATTERN)
NZC_CTX_WORD(nzc_ctx_frame_cfg_length, NZC_CTX_FRAME_CFG_LENGTH)
NZC_CTX_WORD(nzc_ctx_frame_cfg_threshold, NZC_CTX_FRAME_CFG_THRESHOLD)
NZC_CTX_WORD(nzc_ctx_frame_cfg_stamp, NZC_CTX_FRAME_CFG_STAMP)
NZC_CTX_WORD(nzc_ctx_frame_state_history, NZC_CTX_FRAME_STATE_HISTORY)
NZC_CTX_WORD(nzc_ctx_frame_state_estimate, NZC_CTX_FRAME_STATE_ESTIMATE)
NZC_CTX_WORD(nzc_ctx_frame_state_sync, NZC_CTX_FRAME_STATE_SYNC)
NZC_CTX_WORD(nzc_ctx_frame_state_record, NZC_CTX_FRAME_STATE_RECORD)
NZC_CTX_WORD(nzc_ctx_frame_state_stamp, NZC_CTX_FRAME_STATE_STAMP)
NZC_CTX_WORD(nzc_ctx_frame_state_closing, NZC_CTX_FRAME_STATE_CLOSING)

#ifdef __cplusplus
}
#endif

#endif

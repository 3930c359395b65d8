#ifndef NZC_MODEL_ENGINE_H
#define NZC_MODEL_ENGINE_H

#include <stdint.h>

#include "nzc_model.h"
#include "nzc_model_ctx.h"

#ifdef __cplusplus
extern "C" {
#endif

enum { NZC_BANK_MF = 0, NZC_BANK_TIMING = 1, NZC_BANK_EQ = 2, NZC_BANK_CARRIER = 3, NZC_BANK_FRAME = 4 };
enum { NZC_MOD_BPSK = 0, NZC_MOD_QPSK = 1, NZC_MOD_OQPSK = 2, NZC_MOD_8PSK = 3 };

#define NZC_CTX_BANKS 5
#define NZC_CTX_CFG_WORDS 16
#define NZC_CTX_STATE_WORDS 32
#define NZC_JOB_OUTPUTS 512
#define NZC_JOB_OUT_MAX 264
#define NZC_MF_READ_WORDS 138
#define NZC_MF_OUTPUTS 1050
#define NZC_FRAME_STATE_WORDS 10
#define NZC_EVT_WINDOW 128

/* stage event bits of a sample (nzc_stage_evt_t) */
enum { NZC_EVT_CARRIER_DROP = 1, NZC_EVT_EQ_ACQ = 2, NZC_EVT_EQ_DIV = 4, NZC_EVT_CARRIER_SLIP = 8 };

enum {
    NZC_FLAG_DISC = 0,
    NZC_FLAG_OVR = 1,
    NZC_FLAG_SLIP = 2,
    NZC_FLAG_UNCHECKED = 3,
    NZC_FLAG_TRUNCATED = 4,
    NZC_FLAG_CTX_ERROR = 5,
    NZC_FLAG_LOS = 6,
    NZC_FLAG_TIMING_UNLOCK = 7,
    NZC_FLAG_EQ_RESET = 8,
    NZC_FLAG_FLYWHEEL = 9,
    NZC_FLAG_OVERFLOW = 10,
    NZC_FLAG_SATURATION = 11,
    NZC_FLAG_CARRIER_DROP = 12,
    NZC_FLAG_ACQUIRE = 13
};

/* per-carrier context words, as held by the context store (active configuration and state) */
typedef struct {
    uint64_t cfg[NZC_CTX_BANKS][NZC_CTX_CFG_WORDS];
    uint64_t state[NZC_CTX_BANKS][NZC_CTX_STATE_WORDS];
} nzc_eng_ctx_t;

/* job boundary token (nzc_token_t) */
typedef struct {
    nzc_job_t job;
    int modulation;
    int fresh;
    int ctx_lost;
    int timing_lock;
} nzc_token_t;

/* stage 1 to 2: filtered samples y[r - 1 + i] of a job */
typedef struct {
    nzc_cplx_t z[NZC_MF_OUTPUTS];
    int count;
    uint32_t saturations;
} nzc_mf_out_t;

/* stage 2 out: the 512 T/2 samples of a job and the resume index */
typedef struct {
    nzc_cplx_t z[NZC_JOB_OUTPUTS];
    uint16_t resume;
    int timing_lock_next;
    uint32_t saturations;
} nzc_timing_out_t;

/* timing stage, run one output at a time because of the offset-qpsk feedback from nzc_carrier */
#define NZC_TIMING_OQPSK_LATENCY 37
#define NZC_EQ_LATENCY 10
typedef struct {
    uint32_t step, kp, ki;
    int kp_shift, ki_shift, lock_shift, unlock_shift, loop_enable, kp_track, ki_track;
    int64_t lim;
    int oqpsk, latency, close;
    uint64_t state_loaded[3];
    uint32_t mu;
    int lock;
    int64_t integ, v, v_loaded;
    nzc_cplx_t cp;
    /* v' of the error at output k, by k */
    int64_t v_after[NZC_JOB_OUTPUTS];
    int has_error[NZC_JOB_OUTPUTS];
    uint32_t n;
    int64_t sum_all, sum_odd, sum_even, sum_metric;
    const nzc_mf_out_t *in;
    nzc_timing_out_t *out;
} nzc_timing_t;

/* frame to carrier feedback (nzc_frame_fb_t) */
typedef struct {
    int valid;
    int carrier;
    int rotation; /* r, 0 when rotate is 0 */
    int position; /* position of the last symbol of the check */
    int rotate;   /* rotation is not 0 */
    int pilot;    /* the check is a pilot block */
    int phase;    /* pilot block: angle of its correlation sum, 2^-16 turn */
    int gap;      /* payload symbols before the next known span, counted from the landing */
    int span;     /* known symbols of that span */
} nzc_frame_fb_t;

/* carrier stage, run one position at a time because of the feedback from nzc_frame */
#define NZC_CARRIER_LATENCY 22
#define NZC_FB_LATENCY 17
#define NZC_CARRIER_PENDING 64
#define NZC_BLOCK_SYMBOLS 240
#define NZC_BLOCK_LANDING 516
/* gears 4 to 7 run the longest lag at half the gain and count the estimates without lock or frame */
#define NZC_GEAR_SETTLED 4
#define NZC_GEAR_COUNT 8
/* jobs ending unlocked that end the frequency hold, 0 for no hold (a build option of the chain sweep) */
#ifndef NZC_HOLD_JOBS
#define NZC_HOLD_JOBS 2
#endif
#define NZC_GEAR_LAG_MAX 3
/* offset qpsk: the block takes the fourth-power angle of window j (positions 2j - 2 to 2j + 1) at symbol
   centre j + 4, the first window ending at pair 1 */
#define NZC_QUAD_DELAY 4
#define NZC_QUAD_FIRST 5
#define NZC_QUAD_LEFT 14
#define NZC_EQ_ERR_LOCK_LAG 9
#define NZC_OQPSK_FIRST_ERROR 3
#define NZC_OQPSK_LAST_ERROR 487
#define NZC_CARRIER_STATE_WORDS 3
#define NZC_DROP_WINDOW 64
#define NZC_DROP_WINDOW_END 55
#define NZC_DROP_DELAY 14
#define NZC_KNOWN_LANDING_SYMBOLS 8
#define NZC_SLIP_WINDOW 128
#define NZC_SLIP_MOVE_THR 36
#define NZC_SLIP_PAIR_THR 40
#define NZC_SLIP_DELAY 17
/* a feedback pulse meets the quarter-turn state of the symbol centres up to position n - 6 */
#define NZC_TURN_FB_LAG 5
typedef struct {
    int modulation;
    int kp, ki, kf, pll_en, fll_en, blk_en, kb, lock_on, lock_off, pilot_en, kpil;
    int32_t nu_init;
    int ref;
    int blk_min;
    uint32_t theta;
    int32_t nu;
    uint16_t phi_prev;
    int prev_valid;
    int score;
    int lock;
    /* offset qpsk locked under a held frame position: no FLL or block term until nzc_frame searches
       again or NZC_HOLD_JOBS jobs in a row end unlocked */
    int held;
    int hold_count;
    /* block frequency estimate, none in a fresh job; gear restarts where timing lock was lost */
    int fresh;
    int timing_lock;
    int timing_prev;
    /* offset qpsk: the frequency detector takes the detector vector (timing locked) */
    int fd_detect;
    int gear;
    int block_used;
    /* loss of signal: no block term in a job flagged LOS, nor, until the loop locks again, in a job that
       the equalizer marks as reacquiring */
    int los;
    int recover;
    int eq_event;
    int32_t block_sr, block_si;
    uint16_t block_phi[NZC_BLOCK_SYMBOLS];
    /* offset qpsk: fourth power of the last even position, the last pair's sum, and the angle of each
       window */
    int64_t quad_re, quad_im;
    int64_t pair_re, pair_im;
    uint16_t quad_angle[NZC_JOB_OUTPUTS / 2];
    /* corrections landing at position q (index q mod NZC_CARRIER_PENDING) */
    uint32_t land_dp[NZC_CARRIER_PENDING];
    int64_t land_di[NZC_CARRIER_PENDING];
    int64_t land_df[NZC_CARRIER_PENDING];
    uint8_t land_dn[NZC_CARRIER_PENDING];
    uint32_t land_r[NZC_CARRIER_PENDING];
    int position;
    uint32_t saturations;
    /* lock flag after the symbol updates up to each position, and as loaded */
    uint8_t lock_at[NZC_JOB_OUTPUTS];
    int lock_loaded;
    /* decision-directed error of the last position stepped (builds with the equalizer) */
    int eq_err_valid;
    int eq_err_dd;
    int eq_err_known;
    nzc_cplx_t eq_err;
    /* offset qpsk: derotated samples of the job, d_-2 and d_-1 from the state, and the timing error of
       the last position stepped */
    nzc_cplx_t d[NZC_JOB_OUTPUTS];
    nzc_cplx_t hist[2];
    /* offset qpsk: output pairing shifted by half a symbol and turned by -90 degrees, as applied and
       after every swap sent so far, and the swaps and half turns landing at position q */
    int swap;
    int swap_target;
    uint8_t land_swap[NZC_CARRIER_PENDING];
    uint8_t land_half[NZC_CARRIER_PENDING];
    /* offset qpsk: rail metric and phase error summed over the current window of 16 symbol centres, a
       quarter turn not yet followed by a lock score at its top and the direction of the last turn (1 for
       -90 degrees), both as loaded and after each position, the quarter turns of the job, and the kept
       samples turned by them at position q (1 for +90 degrees of theta, 2 for -90) */
    int32_t turn_sum;
    uint32_t turn_level;
    int32_t turn_err;
    int turn_block;
    int turn_back;
    int turn_block_loaded;
    int turn_back_loaded;
    uint8_t turn_block_at[NZC_JOB_OUTPUTS];
    uint8_t turn_back_at[NZC_JOB_OUTPUTS];
    int turns;
    uint8_t land_quarter[NZC_CARRIER_PENDING];
    int timing_fb_valid;
    int16_t timing_fb_err;
    int32_t timing_fb_metric;
    /* short-window lock metric: good count, low flag, drops by output position and the drop of the last
       position stepped */
    int drop_thr;
    int drop_count;
    int drop_low;
    uint8_t drop_at[NZC_JOB_OUTPUTS + NZC_DROP_DELAY];
    int carrier_drop;
    /* offset qpsk: the loop's own phase movement in the current window and its extremes, the movement of
       the previous window in 2^-8 turn, the lock at the start of both, and a slip found after the last
       position of the previous job */
    int32_t slip_freq;
    uint32_t slip_move;
    int slip_high;
    int slip_low;
    int slip_locked_now;
    int slip_carry;
    int slip_locked;
    int slip_pending;
    uint8_t slip_at[NZC_JOB_OUTPUTS + NZC_SLIP_DELAY];
    int carrier_slip;
    /* unique-word and pilot spans announced by nzc_frame: countdown, the flag of the last symbol
       centre, and the spans landing at position q */
    int known_gap;
    int known_span;
    int known_last;
    /* the last span landed announced a held frame position, and the flag of the last symbol centre */
    int framed;
    int framed_last;
    uint8_t land_known[NZC_CARRIER_PENDING];
    int land_gap[NZC_CARRIER_PENDING];
    int land_span[NZC_CARRIER_PENDING];
} nzc_carrier_t;

/* equalizer stage, run one position at a time because of the error returned by nzc_carrier */
#define NZC_EQ_TAPS 11
#define NZC_EQ_CENTRE 4
#define NZC_EQ_ERR_DELAY 12
#define NZC_EQ_STATE_WORDS 13
#define NZC_EQ_LAST_SLOT 499
#define NZC_EQ_UPDATE_LATENCY 29
#define NZC_EQ_SLOT_LAG 15
#define NZC_EQ_TAIL 528
#define NZC_EQ_QUARTERS 4
#define NZC_EQ_HISTORY (NZC_EQ_TAPS - 1)
typedef struct {
    /* configuration */
    uint32_t cma_r2;
    int mu_cma, cma_en, mu_dd, dd_en, div_en, dd_on, dd_off, dd_gate;
    uint32_t tap_limit, err_limit;
    int leak;
    int oqpsk;
    /* job flagged with loss of signal */
    int los;
    /* state */
    int32_t w[NZC_EQ_TAPS][2];
    /* taps of the two previous positions, the source of the leak */
    int32_t w_last[2][NZC_EQ_TAPS][2];
    int mode, acq, run_dd, run_nd, div_count;
    /* level of the previous job's last quarter, then of each quarter of this job: 1 when not too strong for cma */
    int level_ok[NZC_EQ_QUARTERS + 1];
    uint32_t level_sum;
    /* job */
    nzc_cplx_t x[NZC_EQ_HISTORY + NZC_JOB_OUTPUTS];
    nzc_cplx_t e_cma[NZC_JOB_OUTPUTS];
    nzc_cplx_t err[NZC_JOB_OUTPUTS];
    uint8_t err_valid[NZC_JOB_OUTPUTS];
    uint8_t err_dd[NZC_JOB_OUTPUTS];
    uint8_t err_known[NZC_JOB_OUTPUTS];
    int32_t delta[NZC_JOB_OUTPUTS][NZC_EQ_TAPS][2];
    uint8_t updated[NZC_JOB_OUTPUTS];
    int updates_cma, updates_dd, holds, level_holds;
    uint32_t power;
    int div_fired[2];
    int drop_low, drop_high;
    int time;
    uint32_t saturations;
} nzc_eq_t;

typedef struct {
    int eq_div;
    int eq_acq;
} nzc_eq_evt_t;

/* per-job status (nzc_eng_status_t) */
typedef struct {
    int carrier;
    int timing_lock;
    int carrier_lock;
    int frame_lock;
    int slip;
    int timing_unlock;
    int frame_loss;
    int eq_reset;
    int ctx_error;
    int los;
    uint16_t snr;
} nzc_eng_status_t;

/* frame stage; the soft sum of a detection in SEARCH spans the job's last symbols */
#define NZC_FRAME_SEARCH_WINDOW 8

typedef struct {
    /* configuration */
    uint64_t uw[2];
    uint64_t pw;
    int uw_len, pilot_len, pilot_spacing, pilot_after_last;
    uint32_t payload_len;
    int search_thr, check_thr, pilot_thr, max_miss, est_shift, llr_frac;
    int16_t lock_snr;
    uint32_t step;
    int16_t ts_offset;
    /* state */
    uint64_t hi[2], hq[2];
    uint32_t a_est, p_est;
    int est_valid;
    int state, seg, pos, ch, miss, hc, prev_timing_lock;
    /* offset qpsk: the word found one symbol before its expected end, and a check one symbol after it */
    int early, early_rot, late;
    uint32_t pay;
    uint32_t next_seq;
    uint16_t flags;
    uint64_t ts;
    /* record of the last checked frame, held until the event windows that can reach it have closed */
    int cl_valid, cl_d, cl_newer;
    uint16_t cl_flags;
    uint32_t cl_count;
    uint64_t cl_ts;
    /* job */
    nzc_token_t token;
    int suppressed;
    uint32_t km;
    int ks;
    uint16_t snr, noise_var;
    uint32_t sa, sp;
    int turn_rotation;
    int turn_until;
    int64_t pilot_re, pilot_im;
    int64_t uw_re, uw_im;
    nzc_cplx_t recent[NZC_FRAME_SEARCH_WINDOW];
    int recent_count;
    int mid_evt;
    nzc_eng_status_t status;
    uint32_t saturations;
    /* outputs of the job */
    nzc_entry_t *out;
    int out_count;
    int out_max;
} nzc_frame_t;

/* stage functions, each with the transfers of its unit */
void nzc_mf(const nzc_eng_ctx_t *ctx, const nzc_token_t *token, const nzc_cplx_t *buffer, uint64_t *mf_state_out,
            nzc_mf_out_t *out);
void nzc_timing(const nzc_eng_ctx_t *ctx, const nzc_token_t *token, const nzc_mf_out_t *in,
                uint64_t timing_state_out[3], nzc_timing_out_t *out);
void nzc_timing_begin(nzc_timing_t *t, const nzc_eng_ctx_t *ctx, const nzc_token_t *token, const nzc_mf_out_t *in,
                      nzc_timing_out_t *out);
nzc_cplx_t nzc_timing_step(nzc_timing_t *t, int k);
void nzc_timing_feedback(nzc_timing_t *t, int k, int16_t err, int32_t metric);
void nzc_timing_end(nzc_timing_t *t, uint64_t timing_state_out[3]);
void nzc_eq_begin(nzc_eq_t *eq, const nzc_eng_ctx_t *ctx, const nzc_token_t *token, int has_oqpsk, int lost);
nzc_cplx_t nzc_eq_step(nzc_eq_t *eq, int position, nzc_cplx_t sample, nzc_eq_evt_t *evt);
void nzc_eq_error(nzc_eq_t *eq, int position, nzc_cplx_t err, int dd, int known);
void nzc_eq_end(nzc_eq_t *eq, uint64_t eq_state_out[NZC_EQ_STATE_WORDS]);
void nzc_eq_taps(const nzc_eq_t *eq, int32_t taps[NZC_EQ_TAPS][2]);
void nzc_carrier_begin(nzc_carrier_t *carrier, const nzc_eng_ctx_t *ctx, const nzc_token_t *token);
void nzc_carrier_load(nzc_carrier_t *carrier, const nzc_token_t *token, const uint64_t cfg[2],
                      const uint64_t state[3], const int state_lost[3]);
void nzc_carrier_feedback(nzc_carrier_t *carrier, const nzc_frame_fb_t *fb);
nzc_cplx_t nzc_carrier_step(nzc_carrier_t *carrier, int position, nzc_cplx_t sample, const nzc_frame_fb_t *fb);
/* the eq_div and eq_acq bits of a sample of the job, before or after its step */
void nzc_carrier_eq_event(nzc_carrier_t *carrier, int eq_div, int eq_acq);
void nzc_carrier_end(nzc_carrier_t *carrier, uint64_t carrier_state_out[3]);
void nzc_frame_begin(nzc_frame_t *frame, const nzc_eng_ctx_t *ctx, const nzc_token_t *token, nzc_entry_t *out,
                     int out_max);
/* as nzc_frame_begin, with the FRAME words read with a double-bit error: cfg_dbe and state_dbe hold one bit
   per word */
void nzc_frame_begin_dbe(nzc_frame_t *frame, const nzc_eng_ctx_t *ctx, const nzc_token_t *token, nzc_entry_t *out,
                         int out_max, int cfg_dbe, int state_dbe);
void nzc_frame_step(nzc_frame_t *frame, int position, nzc_cplx_t z, nzc_frame_fb_t *fb);
/* as nzc_frame_step, with the sample's NZC_EVT_* bits */
void nzc_frame_step_evt(nzc_frame_t *frame, int position, nzc_cplx_t z, int evt, nzc_frame_fb_t *fb);
void nzc_frame_end(nzc_frame_t *frame, uint64_t frame_state_out[NZC_FRAME_STATE_WORDS], nzc_eng_status_t *status);

/* one job of one carrier: descriptor, the carrier's 4,096-sample buffer image and its context in, the job's
   entries, its resume index and the saved context out; returns the entry count */
typedef struct {
    nzc_entry_t entry[NZC_JOB_OUT_MAX];
    int count;
    uint16_t resume;
    nzc_eng_status_t status;
    nzc_token_t token;
    nzc_timing_out_t timing;
    nzc_cplx_t eq[NZC_JOB_OUTPUTS];
    nzc_eq_evt_t eq_evt[NZC_JOB_OUTPUTS];
    nzc_cplx_t symbols[NZC_JOB_OUTPUTS];
    uint32_t sat[NZC_CTX_BANKS]; /* saturations by stage, indexed like the banks */
} nzc_eng_job_out_t;

int nzc_model_engine_job(nzc_eng_ctx_t *ctx, const nzc_job_t *job, const nzc_cplx_t buffer[NZC_BUF_SAMPLES],
                         nzc_eng_job_out_t *out);

/* context words of one carrier that hold a double-bit error, and the bits in error of each configuration
   word, which is used as read; a state mark clears when a save writes the word */
typedef struct {
    uint8_t cfg[NZC_CTX_BANKS][NZC_CTX_CFG_WORDS];
    uint64_t cfg_error[NZC_CTX_BANKS][NZC_CTX_CFG_WORDS];
    uint8_t state[NZC_CTX_BANKS][NZC_CTX_STATE_WORDS];
} nzc_eng_dbe_t;

/* what a job read with a double-bit error */
typedef struct {
    int lost;      /* token ctx_lost or a FRAME word: the frame stage closes and suppresses the job */
    int state_dbe; /* any state word, so the store reports the job to the buffer */
    int cfg_dbe;   /* any active configuration word */
} nzc_eng_dbe_seen_t;

/* as nzc_model_engine_job, with the carrier's damaged words; dbe may be NULL */
int nzc_model_engine_job_dbe(nzc_eng_ctx_t *ctx, nzc_eng_dbe_t *dbe, const nzc_job_t *job,
                             const nzc_cplx_t buffer[NZC_BUF_SAMPLES], nzc_eng_job_out_t *out,
                             nzc_eng_dbe_seen_t *seen);

/* build options of the modelled engine (NZC_HAS_EQ, NZC_HAS_OQPSK) */
typedef struct {
    int has_eq;
    int has_oqpsk;
} nzc_eng_build_t;

extern nzc_eng_build_t nzc_eng_build;

/* helpers shared by the stage files */
int16_t nzc_eng_sat16(int64_t value, uint32_t *saturations);
int64_t nzc_eng_asr(int64_t value, int shift);
int64_t nzc_eng_sext(uint64_t value, int width);

#ifdef __cplusplus
}
#endif

#endif

#include <math.h>
#include <stdlib.h>

#include "nzc_model_engine.h"

#ifndef M_PI
#define M_PI 3.14159265358979323846
#endif

#define SINE_ENTRIES 257
#define CORDIC_STEPS 11
#define TURN_WINDOW 16
#define QUARTER_TURN (1u << 30)
#define TURN_SCORE 255
#define TURN_MARGIN 4

static const int32_t cordic_angle[CORDIC_STEPS] = {8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10};

static int16_t sine_table[SINE_ENTRIES];
static int sine_ready;

static void sine_init(void)
{
    if (sine_ready) return;
    for (int j = 0; j < SINE_ENTRIES; j++) sine_table[j] = (int16_t)lround(32767.0 * sin(2.0 * M_PI * j / 1024.0));
    sine_ready = 1;
}

static int32_t table_sin(uint32_t index)
{
    uint32_t q = (index >> 8) & 3;
    uint32_t j = index & 0xff;
    switch (q) {
    case 0: return sine_table[j];
    case 1: return sine_table[256 - j];
    case 2: return -sine_table[j];
    default: return -sine_table[256 - j];
    }
}

static uint16_t cordic_phase(nzc_cplx_t z)
{
    int32_t x, y, a;
    if (z.re < 0) {
        x = -z.re;
        y = -z.im;
        a = 32768;
    } else {
        x = z.re;
        y = z.im;
        a = 0;
    }
    for (int i = 0; i < CORDIC_STEPS; i++) {
        int32_t xs = x >> i, ys = y >> i;
        if (y >= 0) {
            x = x + ys;
            y = y - xs;
            a += cordic_angle[i];
        } else {
            x = x - ys;
            y = y + xs;
            a -= cordic_angle[i];
        }
    }
    return (uint16_t)a;
}

static int order_bits(int modulation)
{
    if (modulation == NZC_MOD_BPSK) return 1;
    if (modulation == NZC_MOD_8PSK) return 3;
    return 2;
}

static int32_t sat32(int64_t value, uint32_t *saturations)
{
    if (value > INT32_MAX) {
        (*saturations)++;
        return INT32_MAX;
    }
    if (value < INT32_MIN) {
        (*saturations)++;
        return INT32_MIN;
    }
    return (int32_t)value;
}

void nzc_carrier_load(nzc_carrier_t *carrier, const nzc_token_t *token, const uint64_t cfg[2],
                       const uint64_t state[3], const int state_lost[3])
{
    int state0_lost = state_lost[0], state1_lost = state_lost[1], state2_lost = state_lost[2];
    int fresh = token->fresh;
    nzc_ctx_carrier_cfg_loop_t loop = nzc_ctx_carrier_cfg_loop_unpack(cfg[0]);
    nzc_ctx_carrier_cfg_init_t init = nzc_ctx_carrier_cfg_init_unpack(cfg[1]);
    nzc_ctx_carrier_state_phase_t phase = nzc_ctx_carrier_state_phase_unpack(state[0]);
    nzc_ctx_carrier_state_lock_t lock = nzc_ctx_carrier_state_lock_unpack(state[1]);
    nzc_ctx_carrier_state_history_t history = nzc_ctx_carrier_state_history_unpack(state[2]);

    sine_init();
    carrier->modulation = token->modulation;
    if (!nzc_eng_build.has_oqpsk && carrier->modulation == NZC_MOD_OQPSK) carrier->modulation = NZC_MOD_QPSK;
    carrier->kp = (int)loop.kp;
    carrier->ki = (int)loop.ki;
    carrier->kf = (int)loop.kf;
    carrier->pll_en = (int)loop.pll_en;
    carrier->fll_en = (int)loop.fll_en;
    carrier->blk_en = (int)loop.blk_en;
    carrier->pilot_en = (int)loop.pilot_en;
    carrier->kpil = (int)loop.kpil;
    carrier->kb = (int)loop.kb;
    carrier->lock_on = (int)loop.lock_on;
    carrier->lock_off = (int)loop.lock_off;
    carrier->nu_init = (int32_t)(uint32_t)init.nu_init;
    carrier->ref = (int)init.ref_radius;
    carrier->drop_thr = (int)init.drop_thr;
    carrier->blk_min = (int)init.blk_min;
    if (fresh || state0_lost) {
        carrier->theta = 0;
        carrier->nu = carrier->nu_init;
    } else {
        carrier->theta = (uint32_t)phase.theta;
        carrier->nu = (int32_t)(uint32_t)phase.nu;
    }
    int prev_detect = 0;
    carrier->known_gap = carrier->known_span = carrier->known_last = 0;
    carrier->framed = carrier->framed_last = carrier->held = carrier->hold_count = 0;
    if (!fresh && !state1_lost && !token->job.flags.disc) {
        carrier->known_gap = (int)lock.known_gap;
        carrier->known_span = (int)lock.known_span;
    }
    /* nzc_frame searches again after a discontinuity and after a context error */
    if (!fresh && !state1_lost && !token->job.flags.disc && !token->ctx_lost) {
        carrier->framed = (int)lock.framed;
        carrier->held = (int)lock.held;
    }
    if (fresh || state1_lost) {
        carrier->drop_count = 0;
        carrier->drop_low = 1;
        carrier->phi_prev = 0;
        carrier->prev_valid = 0;
        carrier->score = 0;
        carrier->lock = 0;
        carrier->gear = 0;
        carrier->timing_prev = 0;
        carrier->recover = 0;
    } else {
        carrier->drop_count = (int)lock.drop_count;
        carrier->drop_low = (int)lock.low;
        carrier->phi_prev = (uint16_t)lock.phi_prev;
        carrier->prev_valid = (int)lock.prev_valid;
        carrier->score = (int)lock.score;
        carrier->lock = (int)lock.lock;
        carrier->gear = (int)lock.gear;
        carrier->timing_prev = (int)lock.timing;
        carrier->recover = (int)lock.recover;
        prev_detect = (int)lock.detect;
    }
    /* offset-qpsk history d_510 and d_511 of the previous job */
    carrier->hist[0].re = carrier->hist[0].im = carrier->hist[1].re = carrier->hist[1].im = 0;
    carrier->swap = 0;
    carrier->slip_carry = carrier->slip_locked = carrier->slip_pending = 0;
    carrier->turn_block = 0;
    carrier->turn_back = 0;
    if (nzc_eng_build.has_oqpsk && !fresh && !state2_lost) {
        carrier->hist[0].re = (int16_t)history.d510_re;
        carrier->hist[1].re = (int16_t)history.d511_re;
        carrier->hist[1].im = (int16_t)history.d511_im;
        carrier->swap = (int)history.swap;
        carrier->slip_carry = (int)(int8_t)(uint8_t)history.slip_carry;
        carrier->slip_locked = (int)history.slip_locked;
        carrier->slip_pending = (int)history.slip_pending;
        carrier->turn_block = (int)history.turn;
        carrier->turn_back = (int)history.turn_back;
        if (carrier->held) carrier->hold_count = (int)history.hold_count;
    }
    carrier->slip_freq = 0;
    carrier->slip_move = 0;
    carrier->slip_high = carrier->slip_low = 0;
    carrier->slip_locked_now = 0;
    for (int q = 0; q < NZC_JOB_OUTPUTS + NZC_SLIP_DELAY; q++) carrier->slip_at[q] = 0;
    carrier->carrier_slip = 0;
    /* a slip found after the previous job's last position marks the first symbol centre */
    carrier->slip_at[1] = (uint8_t)carrier->slip_pending;
    carrier->slip_pending = 0;
    carrier->swap_target = carrier->swap;
    carrier->timing_fb_valid = 0;
    for (int q = 0; q < NZC_JOB_OUTPUTS + NZC_DROP_DELAY; q++) carrier->drop_at[q] = 0;
    carrier->carrier_drop = 0;
    /* the gear restarts at a loss of timing lock, the job token's flag falling from the previous job's;
       the fourth-power estimate of offset qpsk does not depend on the timing */
    carrier->fresh = fresh;
    carrier->timing_lock = token->timing_lock;
    if (carrier->timing_prev && !carrier->timing_lock && carrier->modulation != NZC_MOD_OQPSK) carrier->gear = 0;
    /* an angle of the other offset-qpsk frequency detector is no previous angle */
    carrier->fd_detect = carrier->modulation == NZC_MOD_OQPSK && carrier->timing_lock;
    if (prev_detect != carrier->fd_detect) carrier->prev_valid = 0;
    carrier->los = token->job.flags.los;
    carrier->eq_event = 0;
    carrier->block_used = 0;
    carrier->block_sr = 0;
    carrier->block_si = 0;
    for (int q = 0; q < NZC_CARRIER_PENDING; q++) {
        carrier->land_dp[q] = 0;
        carrier->land_di[q] = 0;
        carrier->land_df[q] = 0;
        carrier->land_dn[q] = 0;
        carrier->land_r[q] = 0;
        carrier->land_swap[q] = 0;
        carrier->land_half[q] = 0;
        carrier->land_quarter[q] = 0;
        carrier->land_known[q] = 0;
    }
    carrier->turn_sum = 0;
    carrier->turn_level = 0;
    carrier->turn_err = 0;
    carrier->turn_block_loaded = carrier->turn_block;
    carrier->turn_back_loaded = carrier->turn_back;
    carrier->turns = 0;
    carrier->position = 0;
    carrier->saturations = 0;
    carrier->lock_loaded = carrier->lock;
    carrier->eq_err_valid = 0;
}

void nzc_carrier_begin(nzc_carrier_t *carrier, const nzc_eng_ctx_t *ctx, const nzc_token_t *token)
{
    static const int none_lost[3] = {0, 0, 0};
    nzc_carrier_load(carrier, token, ctx->cfg[NZC_BANK_CARRIER], ctx->state[NZC_BANK_CARRIER], none_lost);
}

void nzc_carrier_feedback(nzc_carrier_t *carrier, const nzc_frame_fb_t *fb)
{
    int slot = (fb->position + NZC_FB_LATENCY) % NZC_CARRIER_PENDING;
    carrier->land_known[slot] = 1;
    carrier->land_gap[slot] = fb->gap;
    carrier->land_span[slot] = fb->span;
    /* the turn state as the stage holds it when the pulse arrives, after the symbol centres up to
       position n - 6 */
    int before = fb->position - NZC_TURN_FB_LAG;
    int block = before >= 0 ? carrier->turn_block_at[before] : carrier->turn_block_loaded;
    int back = before >= 0 ? carrier->turn_back_at[before] : carrier->turn_back_loaded;
    if (carrier->modulation == NZC_MOD_OQPSK && (fb->rotation & 2) && block) {
        /* a quarter turn of the stage took the step already, so only a half turn can be left */
        uint32_t half = ((uint32_t)(fb->rotation >> 2) ^ (uint32_t)back) & 1;
        carrier->land_r[slot] += half << 31;
        carrier->land_half[slot] ^= (uint8_t)half;
    } else if (carrier->modulation == NZC_MOD_OQPSK && (fb->rotation & 2)) {
        /* a quarter turn of offset qpsk is a half-symbol shift with the rails swapped: toggle the
           pairing and turn theta by the half turn that is left */
        uint32_t half = ((uint32_t)(fb->rotation >> 2) ^ (uint32_t)carrier->swap_target) & 1;
        carrier->land_r[slot] += half << 31;
        carrier->land_swap[slot] ^= 1;
        carrier->land_half[slot] ^= (uint8_t)half;
        carrier->swap_target ^= 1;
    } else {
        carrier->land_r[slot] += (uint32_t)(fb->rotation & 7) << 29;
        if (carrier->modulation == NZC_MOD_OQPSK) carrier->land_half[slot] ^= (uint8_t)((fb->rotation >> 2) & 1);
    }
    if (fb->pilot && carrier->pilot_en) {
        /* residual around the rotation, within half the symmetry angle */
        uint32_t half = 1u << (15 - order_bits(carrier->modulation));
        uint32_t wrap = (uint32_t)(fb->phase - (fb->rotation & 7) * 8192 + (int)half) & (2 * half - 1);
        int32_t residual = (int32_t)wrap - (int32_t)half;
        carrier->land_r[slot] += (uint32_t)nzc_eng_asr((int64_t)residual * 65536, carrier->kpil);
    }
}

/* offset qpsk: a half or quarter turn landing at position q also turns the four kept samples from d_first
   on, so that no later pairing mixes the two phases. The one's complement is used, which never saturates,
   and the turns then commute. land_quarter is 1 for a turn of theta by +90 degrees, 2 for -90 */
static void carrier_kept_turn(nzc_carrier_t *carrier, int q, int first)
{
    int slot = q % NZC_CARRIER_PENDING;
    int half = carrier->land_half[slot];
    int quarter = carrier->land_quarter[slot];
    carrier->land_half[slot] = 0;
    carrier->land_quarter[slot] = 0;
    for (int p = first; p < first + 4; p++) {
        nzc_cplx_t d = carrier->d[p];
        if (half) {
            d.re = (int16_t)~d.re;
            d.im = (int16_t)~d.im;
        }
        if (quarter == 1) {
            int16_t re = d.re;
            d.re = d.im;
            d.im = (int16_t)~re;
        } else if (quarter == 2) {
            int16_t re = d.re;
            d.re = (int16_t)~d.im;
            d.im = re;
        }
        carrier->d[p] = d;
    }
}

/* a turn landing at position q (always 17 or later) turns d_(q-4) to d_(q-1) */
static void carrier_half(nzc_carrier_t *carrier, int q) { carrier_kept_turn(carrier, q, q - 4); }

/* a span announced by nzc_frame replaces the countdown from the next symbol centre on */
static void carrier_known_land(nzc_carrier_t *carrier, int q)
{
    int slot = q % NZC_CARRIER_PENDING;
    if (!carrier->land_known[slot]) return;
    carrier->land_known[slot] = 0;
    carrier->known_gap = carrier->land_gap[slot];
    carrier->known_span = carrier->land_span[slot];
    carrier->framed = carrier->known_gap != 0 || carrier->known_span != 0;
}

/* known flag of the sample at position p: a symbol centre takes one step of the countdown, a mid
   sample the flag of the symbol centre before it */
static int carrier_known(nzc_carrier_t *carrier, int p)
{
    if (!(p & 1)) return carrier->known_last;
    int known = carrier->known_gap == 0 && carrier->known_span != 0;
    if (carrier->known_gap)
        carrier->known_gap--;
    else if (carrier->known_span)
        carrier->known_span--;
    carrier->known_last = known;
    carrier->framed_last = carrier->framed;
    return known;
}

/* apply everything that lands at position q: theta_q = theta_(q-1) + nu_(q-1) + dP_q + R_q */
static void carrier_advance(nzc_carrier_t *carrier, int q)
{
    int slot = q % NZC_CARRIER_PENDING;
    carrier_half(carrier, q);
    carrier_known_land(carrier, q);
    carrier->theta += (uint32_t)carrier->nu + carrier->land_dp[slot] + carrier->land_r[slot];
    if (carrier->land_dn[slot]) {
        int64_t sum = (int64_t)carrier->nu + carrier->land_di[slot] + carrier->land_df[slot];
        carrier->nu = sat32(sum, &carrier->saturations);
    }
    carrier->swap ^= carrier->land_swap[slot];
    carrier->land_swap[slot] = 0;
    carrier->land_dp[slot] = 0;
    carrier->land_r[slot] = 0;
    carrier->land_di[slot] = 0;
    carrier->land_df[slot] = 0;
    carrier->land_dn[slot] = 0;
}

/* block frequency estimate over symbol centres 0 to 239, one term landing at position 516. offset qpsk
   takes the fourth-power angle of the window ending four symbols back, whose difference needs no
   multiplication by M, from symbol centre NZC_QUAD_FIRST on */
static void carrier_block(nzc_carrier_t *carrier, int symbol, uint16_t phi, int m, int quad, int lock_before,
                          int held_before)
{
    /* the settled gears keep the longest lag at half the gain */
    int shift = carrier->gear;
    int extra = 0;
    if (shift > NZC_GEAR_LAG_MAX) {
        extra = 1;
        shift = NZC_GEAR_LAG_MAX;
    }
    int lag = 1 << shift;
    int first = quad ? NZC_QUAD_FIRST : 0;
    int scale = quad ? 0 : m;
    if (symbol >= NZC_BLOCK_SYMBOLS) return;
    carrier->block_phi[symbol] = phi;
    if (symbol >= lag + first) {
        uint32_t d = ((uint32_t)(uint16_t)(phi - carrier->block_phi[symbol - lag]) << scale) & 0xffff;
        uint32_t k = ((d >> 6) + ((d >> 5) & 1)) & 1023;
        carrier->block_sr = (int32_t)nzc_eng_sext((uint64_t)(carrier->block_sr + table_sin((k + 256) & 1023)), 24);
        carrier->block_si = (int32_t)nzc_eng_sext((uint64_t)(carrier->block_si + table_sin(k)), 24);
    }
    if (symbol == NZC_BLOCK_SYMBOLS - 1) {
        int32_t xr = (int32_t)nzc_eng_asr(carrier->block_sr, 8);
        int32_t xi = (int32_t)nzc_eng_asr(carrier->block_si, 8);
        /* without timing lock the sum must be twice as long to count */
        uint32_t power = (uint32_t)(xr * xr) + (uint32_t)(xi * xi);
        uint32_t power_min = (uint32_t)carrier->blk_min << (carrier->timing_lock ? 16 : 18);
        if (carrier->blk_en && !carrier->fresh && !lock_before && !held_before && (xr != 0 || xi != 0) &&
            power >= power_min) {
            nzc_cplx_t x;
            x.re = (int16_t)xr;
            x.im = (int16_t)xi;
            int16_t a = (int16_t)cordic_phase(x);
            int64_t db = nzc_eng_asr((int64_t)(int32_t)((uint32_t)(int32_t)a << 16), m + shift + extra + carrier->kb);
            int slot = NZC_BLOCK_LANDING % NZC_CARRIER_PENDING;
            carrier->land_di[slot] = db;
            carrier->land_df[slot] = 0;
            carrier->land_dn[slot] = 1;
            carrier->block_used = 1;
        }
    }
}

/* offset qpsk: fourth power of the derotated sample of position p, summed over the pairs 2j, 2j + 1 and the
   pair before it, and normalized to 16 bits for the angle of window j */
static void carrier_quad(nzc_carrier_t *carrier, int position, nzc_cplx_t z)
{
    int64_t a = z.re, b = z.im;
    int64_t u = nzc_eng_asr(a * a - b * b + (1 << 14), 15);
    int64_t v = nzc_eng_asr(a * b + (1 << 13), 14);
    int64_t re = u * u - v * v;
    int64_t im = 2 * u * v;
    if (!(position & 1)) {
        carrier->quad_re = re;
        carrier->quad_im = im;
        return;
    }
    re += carrier->quad_re;
    im += carrier->quad_im;
    int64_t pair_re = carrier->pair_re, pair_im = carrier->pair_im;
    carrier->pair_re = re;
    carrier->pair_im = im;
    if (position < 3) return;
    re += pair_re;
    im += pair_im;
    /* top bit that differs from the sign, over both parts */
    uint64_t bits = (uint64_t)(re ^ (re >> 63)) | (uint64_t)(im ^ (im >> 63));
    int top = 0;
    for (int i = 0; i < 64; i++)
        if ((bits >> i) & 1) top = i;
    nzc_cplx_t s;
    s.re = (int16_t)nzc_eng_asr(re * (1 << NZC_QUAD_LEFT), top);
    s.im = (int16_t)nzc_eng_asr(im * (1 << NZC_QUAD_LEFT), top);
    carrier->quad_angle[position >> 1] = cordic_phase(s);
}

/* error to the equalizer for the sample at position p, turned back by the phase that derotated it */
static void carrier_eq_error(nzc_carrier_t *carrier, int position, nzc_cplx_t z, int64_t c, int64_t s, int known)
{
    int oqpsk = carrier->modulation == NZC_MOD_OQPSK;
    int32_t ref = carrier->ref;
    int32_t rc = (ref * 23170 + (1 << 14)) >> 15;
    int32_t sr = z.re >= 0 ? 1 : -1;
    int32_t si = z.im >= 0 ? 1 : -1;
    int64_t ax = z.re < 0 ? -(int64_t)z.re : z.re;
    int64_t ay = z.im < 0 ? -(int64_t)z.im : z.im;
    int64_t dr, di, er, ei;
    int lag = position - NZC_EQ_ERR_LOCK_LAG;

    carrier->eq_err_valid = nzc_eng_build.has_eq && (oqpsk || (position & 1));
    if (!carrier->eq_err_valid) return;
    if (carrier->modulation == NZC_MOD_BPSK) {
        dr = sr * ref;
        di = 0;
    } else if (carrier->modulation == NZC_MOD_8PSK && (ay << 16) < 27146 * ax) {
        dr = sr * ref;
        di = 0;
    } else if (carrier->modulation == NZC_MOD_8PSK && (ax << 16) < 27146 * ay) {
        dr = 0;
        di = si * ref;
    } else {
        dr = sr * rc;
        di = si * rc;
    }
    er = dr - z.re;
    ei = di - z.im;
    if (oqpsk) {
        if (position & 1)
            ei = 0;
        else
            er = 0;
    }
    carrier->eq_err.re = nzc_eng_sat16(nzc_eng_asr(er * c - ei * s + (1 << 14), 15), &carrier->saturations);
    carrier->eq_err.im = nzc_eng_sat16(nzc_eng_asr(ei * c + er * s + (1 << 14), 15), &carrier->saturations);
    carrier->eq_err_dd = lag >= 0 ? carrier->lock_at[lag] : carrier->lock_loaded;
    carrier->eq_err_known = known;
}

/* derotated sample of position p of the job, the saved history for p = -2 and -1 */
static nzc_cplx_t carrier_d(const nzc_carrier_t *carrier, int p)
{
    return p >= 0 ? carrier->d[p] : carrier->hist[p + 2];
}

static int32_t magnitude(int32_t value)
{
    return value < 0 ? -value : value;
}

/* offset-qpsk detector vector of the symbol output at odd position p: each rail at its own instant,
   turned onto the positive real axis by its own decision */
static nzc_cplx_t carrier_detector(const nzc_carrier_t *carrier, int p)
{
    nzc_cplx_t di = carrier_d(carrier, p - 2), dq = carrier_d(carrier, p - 1), w;
    int32_t i_re = di.re < 0 ? -(int32_t)di.re : di.re;
    int32_t i_im = di.re < 0 ? -(int32_t)di.im : di.im;
    int32_t q_re = dq.im < 0 ? -(int32_t)dq.re : dq.re;
    int32_t q_im = dq.im < 0 ? -(int32_t)dq.im : dq.im;
    /* a rail whose own sample is below half its quadrature sample carries no symbol (the q rail of a
       unique word or pilot block) and is left out */
    int use_i = 2 * (int32_t)(di.re < 0 ? -di.re : di.re) >= (di.im < 0 ? -(int32_t)di.im : di.im);
    int use_q = 2 * (int32_t)(dq.im < 0 ? -dq.im : dq.im) >= (dq.re < 0 ? -(int32_t)dq.re : dq.re);
    int locked = p - 15 >= 0 ? carrier->lock_at[p - 15] : carrier->lock_loaded;
    if (locked && !use_i) i_re = i_im = 0;
    if (locked && !use_q) q_re = q_im = 0;
    w.re = (int16_t)nzc_eng_asr(i_re + q_im, 2);
    w.im = (int16_t)nzc_eng_asr(i_im - q_re, 2);
    return w;
}

static int32_t phase_error(uint16_t phi, int m)
{
    uint32_t rho = (uint16_t)(phi - (m == 2 ? 8192u : 0u));
    int32_t half = 1 << (15 - m);
    return (int32_t)((rho + (uint32_t)half) % (1u << (16 - m))) - half;
}

/* offset-qpsk timing error and lock metric of the symbol output at odd position p, each rail at its
   own instants */
static void carrier_timing_error(nzc_carrier_t *carrier, int p)
{
    carrier->timing_fb_valid = (p & 1) && p >= NZC_OQPSK_FIRST_ERROR && p <= NZC_OQPSK_LAST_ERROR;
    if (!carrier->timing_fb_valid) return;
    nzc_cplx_t d4 = carrier_d(carrier, p - 4), d3 = carrier_d(carrier, p - 3);
    nzc_cplx_t d2 = carrier_d(carrier, p - 2), d1 = carrier_d(carrier, p - 1);
    int64_t ei = (int64_t)(d4.re - d2.re) * d3.re;
    int64_t eq = (int64_t)(d3.im - d1.im) * d2.im;
    carrier->timing_fb_err = nzc_eng_sat16(nzc_eng_asr(ei + eq + (1 << 15), 16), &carrier->saturations);
    carrier->timing_fb_metric = magnitude(d2.re) - magnitude(d3.re) + magnitude(d1.im) - magnitude(d2.im);
}

/* offset qpsk: the loop's own phase movement, from its phase and frequency terms, over windows of 128
   symbol centres, in 2^-8 turn. An excursion of the movement (its maximum less its minimum, the start
   counting as 0) of NZC_SLIP_MOVE_THR over a window that started locked, or of NZC_SLIP_PAIR_THR over it
   and the window before, which started locked, is a slip. The window before enters by its end value. */
static void carrier_slip(nzc_carrier_t *carrier, int position, int64_t dp, int64_t di, int64_t df, int lock_before)
{
    int symbol = position >> 1;
    if ((symbol & (NZC_SLIP_WINDOW - 1)) == 0) {
        carrier->slip_freq = 0;
        carrier->slip_move = 0;
        carrier->slip_high = 0;
        carrier->slip_low = 0;
        carrier->slip_locked_now = lock_before;
    }
    carrier->slip_freq = sat32((int64_t)carrier->slip_freq + di + df, &carrier->saturations);
    carrier->slip_move += (uint32_t)dp + 2u * (uint32_t)carrier->slip_freq;
    int move = (int8_t)(uint8_t)(carrier->slip_move >> 24);
    if (move > carrier->slip_high) carrier->slip_high = move;
    if (move < carrier->slip_low) carrier->slip_low = move;
    if ((symbol & (NZC_SLIP_WINDOW - 1)) != NZC_SLIP_WINDOW - 1) return;
    int carry = carrier->slip_carry;
    int pair_high = carry + carrier->slip_high > 0 ? carry + carrier->slip_high : 0;
    int pair_low = carry + carrier->slip_low < 0 ? carry + carrier->slip_low : 0;
    int slip = (carrier->slip_locked_now && carrier->slip_high - carrier->slip_low >= NZC_SLIP_MOVE_THR) ||
               (carrier->slip_locked && pair_high - pair_low >= NZC_SLIP_PAIR_THR);
    carrier->slip_carry = slip ? 0 : move;
    carrier->slip_locked = carrier->slip_locked_now;
    if (!slip) return;
    if (position + NZC_SLIP_DELAY < NZC_JOB_OUTPUTS)
        carrier->slip_at[position + NZC_SLIP_DELAY] = 1;
    else
        carrier->slip_pending = 1;
}

/* offset qpsk: a window whose rail metric sums clearly below zero has the rails at each other's instants,
   after a quarter step that the timing did not follow. A locked carrier under a held frame position then
   turns theta by a quarter turn, landing with the symbol terms, and reports a slip. A frequency step crosses
   the rails too, again and again, and turning after each crossing would keep the lock and with it the
   hold. So after a turn the carrier turns again only once its lock score has been back at the top,
   which clean tracking after a step reaches and a frequency step does not */
static void carrier_turn(nzc_carrier_t *carrier, int p, int32_t e, int lock_before, int held_before,
                         int score_before)
{
    int index = (p >> 1) & (TURN_WINDOW - 1);
    if (index == 0) {
        carrier->turn_sum = 0;
        carrier->turn_level = 0;
        carrier->turn_err = 0;
    }
    if (score_before == TURN_SCORE) carrier->turn_block = 0;
    carrier->turn_err += e;
    if (p >= NZC_OQPSK_FIRST_ERROR) {
        nzc_cplx_t d3 = carrier_d(carrier, p - 3), d2 = carrier_d(carrier, p - 2), d1 = carrier_d(carrier, p - 1);
        carrier->turn_sum += magnitude(d2.re) - magnitude(d3.re) + magnitude(d1.im) - magnitude(d2.im);
        carrier->turn_level += (uint32_t)(magnitude(d2.re) + magnitude(d3.re) + magnitude(d1.im) + magnitude(d2.im));
    }
    if (index != TURN_WINDOW - 1) return;
    /* rails clearly crossed, at a level that a fading carrier, which has no rails to cross, does not reach */
    int crossed = carrier->turn_sum < -(int32_t)(carrier->turn_level >> TURN_MARGIN);
    int turn = held_before && lock_before && crossed && carrier->turn_level >= (uint32_t)carrier->ref << 4 &&
               !carrier->turn_block;
    if (!turn) return;
    carrier->turn_block = 1;
    /* the turn goes the way that the phase error of the window pushes the loop */
    int back = carrier->turn_err < 0;
    carrier->turn_back = back;
    int slot = (p + NZC_CARRIER_LATENCY) % NZC_CARRIER_PENDING;
    carrier->land_r[slot] += back ? 0u - QUARTER_TURN : QUARTER_TURN;
    carrier->land_quarter[slot] = back ? 2 : 1;
    carrier->turns++;
    if (p + NZC_SLIP_DELAY < NZC_JOB_OUTPUTS)
        carrier->slip_at[p + NZC_SLIP_DELAY] = 1;
    else
        carrier->slip_pending = 1;
}

void nzc_carrier_eq_event(nzc_carrier_t *carrier, int eq_div, int eq_acq)
{
    if (eq_div || eq_acq) carrier->eq_event = 1;
}

nzc_cplx_t nzc_carrier_step(nzc_carrier_t *carrier, int position, nzc_cplx_t sample, const nzc_frame_fb_t *fb)
{
    nzc_cplx_t z, out;
    int m = order_bits(carrier->modulation);
    int known;

    /* feedback found at the check ending at position n lands at n + 17 */
    if (fb && fb->valid) nzc_carrier_feedback(carrier, fb);

    if (position > 0) carrier_advance(carrier, position);
    carrier->position = position;
    known = carrier_known(carrier, position);

    {
        uint32_t theta = carrier->theta;
        uint32_t idx = ((theta >> 22) + ((theta >> 21) & 1)) & 1023;
        int64_t c = table_sin((idx + 256) & 1023);
        int64_t s = table_sin(idx);
        z.re = nzc_eng_sat16(nzc_eng_asr(sample.re * c + sample.im * s + (1 << 14), 15), &carrier->saturations);
        z.im = nzc_eng_sat16(nzc_eng_asr(sample.im * c - sample.re * s + (1 << 14), 15), &carrier->saturations);
        carrier_eq_error(carrier, position, z, c, s, known);
    }
    carrier->d[position] = z;
    out = z;
    if (carrier->modulation == NZC_MOD_OQPSK) {
        carrier_quad(carrier, position, z);
        z.re = carrier_d(carrier, position - 2).re;
        z.im = carrier_d(carrier, position - 1).im;
        out = z;
        if (carrier->swap) {
            out.re = carrier_d(carrier, position - 1).im;
            out.im = nzc_eng_sat16(-(int64_t)carrier_d(carrier, position).re, &carrier->saturations);
        }
        carrier_timing_error(carrier, position);
    }

    if (position & 1) {
        /* offset qpsk: the phase error uses the detector vector with the binary rule, the lock detector
           the realigned symbol */
        int oqpsk = carrier->modulation == NZC_MOD_OQPSK;
        int ml = oqpsk ? 1 : m;
        uint16_t phi_sym = cordic_phase(z);
        uint16_t phi = oqpsk ? cordic_phase(carrier_detector(carrier, position)) : phi_sym;
        int32_t e = phase_error(phi, ml);
        int32_t e_sym = phase_error(phi_sym, m);
        /* offset qpsk: before timing lock the rails are not at their centres, and the frequency
           detector keeps the realigned symbol */
        uint16_t phi_fd = carrier->fd_detect ? phi : phi_sym;
        int mf = carrier->fd_detect ? ml : m;
        int32_t fd = 0;
        if (carrier->prev_valid) {
            uint16_t diff = (uint16_t)(((uint32_t)(uint16_t)(phi_fd - carrier->phi_prev)) << mf);
            fd = (int32_t)nzc_eng_asr((int16_t)diff, mf);
        }
        carrier->phi_prev = phi_fd;
        carrier->prev_valid = 1;

        int lock_before = carrier->lock;
        int score_before = carrier->score;
        int held_before = carrier->held;
        /* frequency hold of offset qpsk: locked under a held frame position */
        carrier->held = NZC_HOLD_JOBS > 0 && oqpsk && carrier->framed_last && (carrier->held || lock_before);

        int good = (e_sym < 0 ? -e_sym : e_sym) < (1 << (14 - m));
        /* a unique-word or pilot symbol is no payload decision: the score holds (offset qpsk excepted)
           and the window counts it as good */
        if (!known || oqpsk) {
            carrier->score = good ? (carrier->score + 1 > 255 ? 255 : carrier->score + 1)
                                  : (carrier->score - 2 < 0 ? 0 : carrier->score - 2);
            carrier->lock =
                carrier->lock ? (carrier->score >= carrier->lock_off) : (carrier->score >= carrier->lock_on);
        }

        /* windows of 64 symbol centres ending at positions 128 b + 111 */
        carrier->drop_count += good || known;
        if (((position >> 1) & (NZC_DROP_WINDOW - 1)) == NZC_DROP_WINDOW_END) {
            int low = carrier->drop_count < carrier->drop_thr;
            carrier->drop_at[position + NZC_DROP_DELAY] = low && !carrier->drop_low;
            carrier->drop_low = low;
            carrier->drop_count = 0;
        }

        int64_t dp = 0, di = 0, df = 0;
        /* offset qpsk keeps its update, the detector vector taking a known symbol by its I rail alone */
        if (carrier->pll_en && (!known || oqpsk)) {
            dp = nzc_eng_asr((int64_t)(int32_t)((uint32_t)e << 16), carrier->kp);
            di = nzc_eng_asr((int64_t)(int32_t)((uint32_t)e << 16), carrier->ki);
        }
        /* the frequency does not jump with the phase, so a carrier that has locked under a held frame
           position leaves nu to the PLL until nzc_frame searches again */
        if (carrier->fll_en && !lock_before && !held_before)
            df = nzc_eng_asr((int64_t)(int32_t)((uint32_t)fd << 16), carrier->kf);
        int slot = (position + NZC_CARRIER_LATENCY) % NZC_CARRIER_PENDING;
        carrier->land_dp[slot] += (uint32_t)dp;
        carrier->land_di[slot] = di;
        carrier->land_df[slot] = df;
        carrier->land_dn[slot] = 1;

        if (oqpsk) {
            int symbol = position >> 1;
            uint16_t quad = symbol >= NZC_QUAD_FIRST ? carrier->quad_angle[symbol - NZC_QUAD_DELAY] : 0;
            carrier_block(carrier, symbol, quad, 2, 1, lock_before, held_before);
        } else {
            carrier_block(carrier, position >> 1, phi, m, 0, lock_before, held_before);
        }
        if (oqpsk) {
            carrier_slip(carrier, position, dp, di, df, lock_before);
            carrier_turn(carrier, position, e, lock_before, held_before, score_before);
        }
    }
    carrier->lock_at[position] = (uint8_t)carrier->lock;
    carrier->turn_block_at[position] = (uint8_t)carrier->turn_block;
    carrier->turn_back_at[position] = (uint8_t)carrier->turn_back;
    carrier->carrier_drop = carrier->drop_at[position];
    carrier->carrier_slip = carrier->slip_at[position];
    return out;
}

/* a turn landing after the job's last position turns the saved history */
static void carrier_half_saved(nzc_carrier_t *carrier, int q)
{
    carrier_kept_turn(carrier, q, NZC_JOB_OUTPUTS - 4);
}

void nzc_carrier_end(nzc_carrier_t *carrier, uint64_t carrier_state_out[3])
{
    /* theta_save = theta_511 + nu_511 + late dP and R; nu_save = nu_511 with late dN applied in order */
    uint32_t theta = carrier->theta + (uint32_t)carrier->nu;
    int last = carrier->position;
    /* a job flagged LOS, or one of a recovering carrier that the equalizer marks, drops its block term
       and restarts the gear */
    int hold = carrier->los || (carrier->recover && carrier->eq_event);
    if (hold && carrier->block_used) {
        int slot = NZC_BLOCK_LANDING % NZC_CARRIER_PENDING;
        carrier->land_di[slot] = 0;
        carrier->land_dn[slot] = 0;
        carrier->block_used = 0;
    }
    for (int q = last + 1; q <= last + NZC_CARRIER_LATENCY + 1; q++) {
        int slot = q % NZC_CARRIER_PENDING;
        theta += carrier->land_dp[slot] + carrier->land_r[slot];
        if (carrier->land_dn[slot]) {
            int64_t sum = (int64_t)carrier->nu + carrier->land_di[slot] + carrier->land_df[slot];
            carrier->nu = sat32(sum, &carrier->saturations);
        }
        carrier->swap ^= carrier->land_swap[slot];
        carrier->land_swap[slot] = 0;
        carrier_half_saved(carrier, q);
        carrier_known_land(carrier, q);
        carrier->land_dp[slot] = 0;
        carrier->land_r[slot] = 0;
        carrier->land_dn[slot] = 0;
    }
    carrier->theta = theta;
    /* a carrier that is neither locked nor framed after four estimates at the settled gears sits on a
       false frequency that the lags of 4 and 8 symbols cannot see, so it starts again from NU_INIT */
    if (hold) {
        carrier->gear = 0;
    } else if (carrier->gear >= NZC_GEAR_SETTLED && (carrier->lock || carrier->framed)) {
        carrier->gear = NZC_GEAR_SETTLED;
    } else if (carrier->block_used) {
        if (carrier->gear == NZC_GEAR_COUNT - 1) carrier->nu = carrier->nu_init;
        carrier->gear = (carrier->gear + 1) % NZC_GEAR_COUNT;
    }
    carrier->recover = (carrier->recover || carrier->los) && !carrier->lock;
    /* a real frequency step keeps the lock flag down while nzc_frame holds on, so the hold ends after
       NZC_HOLD_JOBS jobs that end unlocked. A job flagged LOS neither counts nor restarts the count */
    if (!carrier->los) {
        carrier->hold_count = carrier->held && !carrier->lock ? carrier->hold_count + 1 : 0;
        if (carrier->hold_count == NZC_HOLD_JOBS) carrier->held = carrier->hold_count = 0;
    }
    {
        nzc_ctx_carrier_state_phase_t phase = {.theta = carrier->theta, .nu = (uint32_t)carrier->nu};
        nzc_ctx_carrier_state_lock_t lock = {.phi_prev = carrier->phi_prev,
                                             .prev_valid = (uint64_t)carrier->prev_valid,
                                             .drop_count = (uint64_t)carrier->drop_count,
                                             .recover = (uint64_t)carrier->recover,
                                             .framed = (uint64_t)carrier->framed,
                                             .held = (uint64_t)carrier->held,
                                             .score = (uint64_t)carrier->score,
                                             .lock = (uint64_t)carrier->lock,
                                             .gear = (uint64_t)carrier->gear,
                                             .low = (uint64_t)carrier->drop_low,
                                             .timing = (uint64_t)carrier->timing_lock,
                                             .detect = (uint64_t)carrier->fd_detect,
                                             .known_gap = (uint64_t)carrier->known_gap,
                                             .known_span = (uint64_t)carrier->known_span};
        carrier_state_out[0] = nzc_ctx_carrier_state_phase_pack(&phase);
        carrier_state_out[1] = nzc_ctx_carrier_state_lock_pack(&lock);
    }
    carrier_state_out[2] = 0;
    if (carrier->modulation == NZC_MOD_OQPSK) {
        nzc_cplx_t d510 = carrier_d(carrier, NZC_JOB_OUTPUTS - 2), d511 = carrier_d(carrier, NZC_JOB_OUTPUTS - 1);
        nzc_ctx_carrier_state_history_t history = {.d510_re = (uint16_t)d510.re,
                                                   .d511_re = (uint16_t)d511.re,
                                                   .d511_im = (uint16_t)d511.im,
                                                   .swap = (uint64_t)(carrier->swap & 1),
                                                   .slip_carry = (uint64_t)(uint8_t)carrier->slip_carry,
                                                   .slip_locked = (uint64_t)carrier->slip_locked,
                                                   .slip_pending = (uint64_t)carrier->slip_pending,
                                                   .hold_count = (uint64_t)carrier->hold_count,
                                                   .turn = (uint64_t)carrier->turn_block,
                                                   .turn_back = (uint64_t)carrier->turn_back};
        carrier_state_out[2] = nzc_ctx_carrier_state_history_pack(&history);
    }
}

#include <math.h>
#include <string.h>

#include "nzc_model_engine.h"

enum { SYNC_SEARCH = 0, SYNC_VERIFY = 1, SYNC_LOCK = 2, SYNC_FLYWHEEL = 3 };
enum { SEG_UW = 0, SEG_DATA = 1, SEG_PILOT = 2 };

#define TURN_SPAN 16
#define HALF_SQRT2 23170

static uint16_t recip_table[64];
static uint16_t log_table[64];
static int tables_ready;

static void tables_init(void)
{
    if (tables_ready) return;
    for (int i = 0; i < 64; i++) {
        recip_table[i] = (uint16_t)lround(32768.0 / (1.0 + (i + 0.5) / 64.0));
        log_table[i] = (uint16_t)lround(64.0 * log2(1.0 + i / 64.0));
    }
    tables_ready = 1;
}

static int floor_log2(uint64_t x)
{
    int e = -1;
    while (x) {
        x >>= 1;
        e++;
    }
    return e;
}

static int64_t log_q6(uint64_t x)
{
    int e = floor_log2(x);
    uint64_t f = (e >= 6) ? (x >> (e - 6)) & 63 : (x << (6 - e)) & 63;
    return 64 * (int64_t)e + log_table[f];
}

static int bits_per_symbol(int modulation)
{
    if (modulation == NZC_MOD_BPSK) return 1;
    if (modulation == NZC_MOD_8PSK) return 3;
    return 2;
}

static void put_bits(uint32_t data[4], int low, int width, uint64_t value)
{
    for (int b = 0; b < width; b++) {
        int bit = low + b;
        if ((value >> b) & 1)
            data[bit / 32] |= 1u << (bit % 32);
        else
            data[bit / 32] &= ~(1u << (bit % 32));
    }
}

static void emit(nzc_frame_t *frame, int kind, const uint32_t data[4])
{
    if (frame->out_count >= frame->out_max) return;
    nzc_entry_t *entry = &frame->out[frame->out_count++];
    entry->kind = kind;
    entry->carrier = frame->token.job.carrier;
    entry->seq = frame->token.job.seq;
    memcpy(entry->data, data, sizeof(entry->data));
}

static void emit_record(nzc_frame_t *frame, uint32_t seq, uint16_t flags, uint64_t ts, uint32_t count)
{
    uint32_t lo[4] = {0, 0, 0, 0};
    uint32_t hi[4] = {0, 0, 0, 0};
    put_bits(lo, 0, 16, flags);
    put_bits(lo, 16, 32, seq);
    put_bits(lo, 48, 64, ts);
    put_bits(hi, 0, 8, (uint64_t)frame->token.modulation);
    put_bits(hi, 8, 16, frame->noise_var);
    put_bits(hi, 24, 16, frame->snr);
    put_bits(hi, 40, 32, count);
    emit(frame, NZC_OUT_REC_LO, lo);
    emit(frame, NZC_OUT_REC_HI, hi);
}

static void send_record(nzc_frame_t *frame, uint32_t seq, uint16_t flags, uint64_t ts, uint32_t count)
{
    if (count != 0) emit_record(frame, seq, flags, ts, count);
}

static void release(nzc_frame_t *frame, uint16_t extra)
{
    uint32_t count = frame->pay * (uint32_t)bits_per_symbol(frame->token.modulation);
    send_record(frame, frame->next_seq - 1, (uint16_t)(frame->flags | extra), frame->ts, count);
}

static void send_closing(nzc_frame_t *frame)
{
    if (frame->cl_valid)
        send_record(frame, frame->next_seq - 1 - (uint32_t)frame->cl_newer, frame->cl_flags, frame->cl_ts,
                    frame->cl_count);
    frame->cl_valid = 0;
    frame->cl_d = 0;
    frame->cl_newer = 0;
    frame->cl_flags = 0;
    frame->cl_count = 0;
    frame->cl_ts = 0;
}

/* release at a unique-word check: the record waits in the closing slot until the symbol NZC_EVT_WINDOW
   after the frame's last one has been seen, and leaves at the end of that job */
static void release_checked(nzc_frame_t *frame, uint16_t extra)
{
    uint32_t count = frame->pay * (uint32_t)bits_per_symbol(frame->token.modulation);
    frame->cl_valid = count != 0;
    frame->cl_d = frame->uw_len;
    frame->cl_newer = 0;
    frame->cl_flags = (uint16_t)(frame->flags | extra);
    frame->cl_count = count;
    frame->cl_ts = frame->ts;
}

/* a damaged word may hide a frame that the DMA holds open, so its record is sent whatever the count, and
   the DMA discards a record that finds no open frame */
static void close_lost_state(nzc_frame_t *frame, int state_dbe, uint16_t closed_early)
{
    uint16_t lost = 1u << NZC_FLAG_CTX_ERROR;
    uint16_t truncated = (uint16_t)((1u << NZC_FLAG_TRUNCATED) | closed_early);
    uint32_t count = frame->pay * (uint32_t)bits_per_symbol(frame->token.modulation);
    uint32_t seq = frame->next_seq - 1;
    int closing_words = (1 << 6) | (1 << 8) | (1 << 9);

    if (frame->cl_valid || (state_dbe & (1 << 9)))
        emit_record(frame, seq - (uint32_t)frame->cl_newer,
                    (uint16_t)(frame->cl_flags | ((state_dbe & closing_words) ? lost : 0)), frame->cl_ts,
                    frame->cl_count);

    if (state_dbe & (1 << 5))
        emit_record(frame, seq, (uint16_t)(frame->flags | lost | truncated), frame->ts, 0);
    else if (frame->state != SYNC_SEARCH && frame->seg == SEG_UW)
        send_record(frame, seq, (uint16_t)(frame->flags | lost | (1u << NZC_FLAG_UNCHECKED) | closed_early),
                    frame->ts, count);
    else if (frame->state != SYNC_SEARCH)
        send_record(frame, seq, (uint16_t)(frame->flags | lost | truncated), frame->ts, count);
}

static uint16_t job_flags(const nzc_frame_t *frame)
{
    uint16_t f = 0;
    if (frame->token.job.flags.disc) f |= 1u << NZC_FLAG_DISC;
    if (frame->token.job.flags.los) f |= 1u << NZC_FLAG_LOS;
    if (frame->token.job.flags.ovr) f |= 1u << NZC_FLAG_OVR;
    if (frame->token.job.flags.overflow) f |= 1u << NZC_FLAG_OVERFLOW;
    if (!frame->token.timing_lock) f |= 1u << NZC_FLAG_TIMING_UNLOCK;
    if ((int16_t)frame->snr < frame->lock_snr) f |= 1u << NZC_FLAG_ACQUIRE;
    return f;
}

static uint64_t stamp(const nzc_frame_t *frame, int n)
{
    int k = frame->token.job.hb_count;
    uint64_t base = frame->token.job.base_ts +
                    (uint64_t)(((int64_t)frame->token.job.sample_number + frame->ts_offset) * ((int64_t)1 << (k + 2)));
    int64_t span = (int64_t)n * frame->step - 2 * (int64_t)(frame->uw_len - 1) * frame->step;
    return base + (uint64_t)nzc_eng_asr(span, 28 - k);
}

static void open_frame(nzc_frame_t *frame, uint16_t f, int n)
{
    if (frame->cl_valid) frame->cl_newer = 1;
    frame->next_seq++;
    frame->flags = f | job_flags(frame);
    frame->ts = stamp(frame, n);
    frame->pay = 0;
    frame->ch = 0;
    frame->pos = 0;
    frame->seg = SEG_DATA;
}

static void init_state(nzc_frame_t *frame)
{
    frame->hi[0] = frame->hi[1] = frame->hq[0] = frame->hq[1] = 0;
    frame->a_est = frame->p_est = 0;
    frame->est_valid = 0;
    frame->state = frame->seg = frame->pos = frame->ch = frame->miss = frame->hc = 0;
    frame->prev_timing_lock = 0;
    frame->early = frame->early_rot = frame->late = 0;
    frame->pay = 0;
    frame->next_seq = 0;
    frame->flags = 0;
    frame->ts = 0;
    frame->cl_valid = frame->cl_d = frame->cl_newer = 0;
    frame->cl_flags = 0;
    frame->cl_count = 0;
    frame->cl_ts = 0;
}

static void per_job(nzc_frame_t *frame)
{
    uint64_t a = frame->a_est >> 8;
    if (a < 1) a = 1;
    uint64_t a2 = a * a;
    uint64_t n2 = ((uint64_t)frame->p_est > a2 + 1) ? frame->p_est - a2 : 2;
    int e = floor_log2(n2);
    uint64_t m = (e >= 15) ? n2 >> (e - 15) : n2 << (15 - e);
    uint64_t y0 = recip_table[(m >> 9) & 63];
    uint64_t t = (m * y0) >> 15;
    uint64_t y1 = (y0 * (65536 - t)) >> 15;
    uint64_t gain = frame->token.modulation == NZC_MOD_BPSK   ? 32768
                    : frame->token.modulation == NZC_MOD_8PSK ? 16384
                                                              : 23170;
    uint64_t g = (y1 * gain) >> 13;
    uint64_t q = a * g;
    int b = floor_log2(q);
    int over = b > 15 ? b - 15 : 0;
    int ks = 15 + e - frame->llr_frac - over;
    frame->km = (uint32_t)(b > 15 ? q >> (b - 15) : q);
    frame->ks = ks < 0 ? 0 : ks;
    uint64_t noise = n2 >> 11;
    if (noise > 65535) {
        noise = 65535;
        frame->saturations++;
    }
    frame->noise_var = (uint16_t)noise;
    frame->snr = (uint16_t)nzc_eng_asr((log_q6(a2) - log_q6(n2)) * 3083 + 128, 8);
}

/* vectoring CORDIC of a known-block sum, as the phase detector of nzc_carrier */
static uint16_t pilot_angle(int64_t re, int64_t im)
{
    static const uint16_t step[11] = {8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10};
    int64_t x = re < 0 ? -re : re;
    int64_t y = re < 0 ? -im : im;
    uint32_t a = re < 0 ? 32768 : 0;
    for (int i = 0; i < 11; i++) {
        int64_t dx = nzc_eng_asr(y, i), dy = nzc_eng_asr(x, i);
        if (y >= 0) {
            x += dx;
            y -= dy;
            a += step[i];
        } else {
            x -= dx;
            y += dy;
            a -= step[i];
        }
    }
    return (uint16_t)a;
}

/* nearest allowed rotation to the angle of a known-block sum */
static int angle_rotation(const nzc_frame_t *frame, uint16_t angle)
{
    int sector = frame->token.modulation == NZC_MOD_8PSK ? 8192 : 16384;
    int u = (angle + sector / 2) & 0xffff;
    return (u / sector) * (sector / 8192);
}

static int popcount128(uint64_t lo, uint64_t hi)
{
    return __builtin_popcountll(lo) + __builtin_popcountll(hi);
}

static void mask128(int n, uint64_t *lo, uint64_t *hi)
{
    *lo = n >= 64 ? ~UINT64_C(0) : ((UINT64_C(1) << n) - 1);
    *hi = n >= 128 ? ~UINT64_C(0) : (n > 64 ? ((UINT64_C(1) << (n - 64)) - 1) : 0);
}

/* the rails are compared and never added, because a turn of 45 degrees puts the same symbols on both */
static int found(int x, int y, int threshold)
{
    int ax = x < 0 ? -x : x;
    int ay = y < 0 ? -y : y;
    return (ax > ay ? ax : ay) >= threshold;
}

static void uw_correlations(const nzc_frame_t *frame, int *ci, int *cq)
{
    uint64_t mlo, mhi;
    mask128(frame->uw_len, &mlo, &mhi);
    *ci = frame->uw_len - 2 * popcount128((frame->hi[0] ^ frame->uw[0]) & mlo, (frame->hi[1] ^ frame->uw[1]) & mhi);
    *cq = frame->uw_len - 2 * popcount128((frame->hq[0] ^ frame->uw[0]) & mlo, (frame->hq[1] ^ frame->uw[1]) & mhi);
}

static int uw_check(const nzc_frame_t *frame, int threshold)
{
    int ci, cq;
    uw_correlations(frame, &ci, &cq);
    return found(ci, cq, threshold);
}

/* rotation of a word found a symbol away from its place, where no block sum exists */
static int uw_sign_rotation(const nzc_frame_t *frame)
{
    int ci, cq;
    uw_correlations(frame, &ci, &cq);
    int ai = ci < 0 ? -ci : ci;
    int aq = cq < 0 ? -cq : cq;
    if (ci >= 0 && ai >= aq) return 0;
    if (cq >= 0 && aq >= ai) return 2;
    return ai >= aq ? 4 : 6;
}

static int pilot_check(const nzc_frame_t *frame, int threshold)
{
    uint64_t mlo, mhi;
    mask128(frame->pilot_len, &mlo, &mhi);
    int pi = frame->pilot_len - 2 * __builtin_popcountll((frame->hi[0] ^ frame->pw) & mlo);
    int pq = frame->pilot_len - 2 * __builtin_popcountll((frame->hq[0] ^ frame->pw) & mlo);
    return found(pi, pq, threshold);
}

/* rotation of a detection in search, from the job's last symbols */
static int search_rotation(const nzc_frame_t *frame)
{
    int64_t re = 0, im = 0;
    for (int j = 0; j < frame->recent_count; j++) {
        int negate = (int)((frame->uw[0] >> j) & 1);
        re += negate ? -(int64_t)frame->recent[j].re : frame->recent[j].re;
        im += negate ? -(int64_t)frame->recent[j].im : frame->recent[j].im;
    }
    return angle_rotation(frame, pilot_angle(re, im));
}

void nzc_frame_begin(nzc_frame_t *frame, const nzc_eng_ctx_t *ctx, const nzc_token_t *token, nzc_entry_t *out,
                     int out_max)
{
    nzc_frame_begin_dbe(frame, ctx, token, out, out_max, 0, 0);
}

void nzc_frame_begin_dbe(nzc_frame_t *frame, const nzc_eng_ctx_t *ctx, const nzc_token_t *token, nzc_entry_t *out,
                         int out_max, int cfg_dbe, int state_dbe)
{
    const uint64_t *cfg = ctx->cfg[NZC_BANK_FRAME];
    const uint64_t *state = ctx->state[NZC_BANK_FRAME];
    nzc_ctx_frame_cfg_length_t length = nzc_ctx_frame_cfg_length_unpack(cfg[3]);
    nzc_ctx_frame_cfg_threshold_t threshold = nzc_ctx_frame_cfg_threshold_unpack(cfg[4]);
    nzc_ctx_frame_cfg_stamp_t stamp = nzc_ctx_frame_cfg_stamp_unpack(cfg[5]);
    nzc_ctx_frame_state_estimate_t estimate = nzc_ctx_frame_state_estimate_unpack(state[4]);
    nzc_ctx_frame_state_sync_t sync = nzc_ctx_frame_state_sync_unpack(state[5]);
    nzc_ctx_frame_state_record_t record = nzc_ctx_frame_state_record_unpack(state[6]);
    nzc_ctx_frame_state_closing_t closing = nzc_ctx_frame_state_closing_unpack(state[9]);
    int64_t block_re = nzc_eng_sext((sync.block_re_high << 20) | closing.block_re_low, 23);
    int64_t block_im = nzc_eng_sext((estimate.block_im_high << 16) | record.block_im_low, 23);

    tables_init();
    frame->token = *token;
    frame->out = out;
    frame->out_count = 0;
    frame->out_max = out_max;
    frame->saturations = 0;
    memset(&frame->status, 0, sizeof(frame->status));

    frame->uw[0] = nzc_ctx_frame_cfg_pattern_unpack(cfg[0]).pattern;
    frame->uw[1] = nzc_ctx_frame_cfg_pattern_unpack(cfg[1]).pattern;
    frame->pw = nzc_ctx_frame_cfg_pattern_unpack(cfg[2]).pattern;
    frame->uw_len = (int)length.uw_len;
    frame->payload_len = (uint32_t)length.payload_len;
    frame->pilot_len = (int)length.pilot_len;
    frame->pilot_spacing = (int)length.pilot_spacing;
    frame->pilot_after_last = (int)length.pilot_after_last;
    frame->search_thr = (int)threshold.search_thr;
    frame->check_thr = (int)threshold.check_thr;
    frame->pilot_thr = (int)threshold.pilot_thr;
    frame->max_miss = (int)threshold.max_miss;
    frame->est_shift = (int)threshold.est_shift;
    frame->llr_frac = (int)threshold.llr_frac;
    frame->lock_snr = (int16_t)threshold.lock_snr;
    frame->step = (uint32_t)stamp.step;
    frame->ts_offset = (int16_t)stamp.ts_offset;

    frame->hi[0] = nzc_ctx_frame_state_history_unpack(state[0]).signs;
    frame->hi[1] = nzc_ctx_frame_state_history_unpack(state[1]).signs;
    frame->hq[0] = nzc_ctx_frame_state_history_unpack(state[2]).signs;
    frame->hq[1] = nzc_ctx_frame_state_history_unpack(state[3]).signs;
    frame->a_est = (uint32_t)estimate.a_est;
    frame->p_est = (uint32_t)estimate.p_est;
    frame->est_valid = (int)estimate.est_valid;
    frame->state = (int)sync.state;
    frame->seg = (int)sync.seg;
    frame->pos = (int)sync.pos;
    frame->ch = (int)sync.ch;
    frame->pay = (uint32_t)sync.pay;
    frame->miss = (int)sync.miss;
    frame->hc = (int)sync.hist_count;
    frame->prev_timing_lock = (int)sync.prev_timing_lock;
    frame->early = (int)sync.early;
    frame->early_rot = (int)sync.early_rot;
    frame->late = (int)sync.late;
    frame->next_seq = (uint32_t)record.next_seq;
    frame->flags = (uint16_t)record.flags;
    frame->ts = nzc_ctx_frame_state_stamp_unpack(state[7]).ts;
    frame->cl_ts = nzc_ctx_frame_state_stamp_unpack(state[8]).ts;
    frame->cl_flags = (uint16_t)closing.flags;
    frame->cl_count = (uint32_t)closing.count;
    frame->cl_d = (int)closing.since;
    frame->cl_valid = (int)closing.valid;
    frame->cl_newer = (int)closing.newer;
    if (state_dbe & (1 << 4)) {
        frame->a_est = frame->p_est = 0;
        frame->est_valid = 0;
    }
    if (state_dbe & (1 << 5)) {
        frame->state = frame->seg = frame->pos = frame->ch = frame->miss = frame->hc = 0;
        frame->pay = 0;
        frame->prev_timing_lock = 0;
    }
    if (state_dbe & (1 << 6)) {
        frame->next_seq = 0;
        frame->flags = 0;
    }
    if (state_dbe & (1 << 7)) frame->ts = 0;
    if (state_dbe & (1 << 8)) frame->cl_ts = 0;
    if (state_dbe & (1 << 9)) {
        frame->cl_flags = 0;
        frame->cl_count = 0;
        frame->cl_d = frame->cl_valid = frame->cl_newer = 0;
    }

    /* scale, snr and noise from the estimator word as loaded */
    per_job(frame);

    frame->suppressed = 0;
    frame->sa = 0;
    frame->sp = 0;
    frame->turn_rotation = 0;
    frame->turn_until = -1;
    frame->pilot_re = 0;
    frame->pilot_im = 0;
    frame->uw_re = 0;
    frame->uw_im = 0;
    frame->recent_count = 0;
    frame->mid_evt = 0;
    frame->status.timing_unlock = !token->timing_lock && frame->prev_timing_lock && !token->fresh && !state_dbe;

    /* closing step: the first row that applies sets the state, the record flags add up */
    {
        int lost = token->ctx_lost || cfg_dbe || state_dbe;
        int tracking = frame->state != SYNC_SEARCH && !state_dbe;
        int held = tracking && frame->seg == SEG_UW;
        int open = tracking && frame->seg != SEG_UW;
        int disc = token->job.flags.disc;
        int closing = lost || token->fresh || token->job.flags.close || disc;
        uint16_t extra = lost ? (uint16_t)(1u << NZC_FLAG_CTX_ERROR) : 0;
        /* a frame cut short by a discontinuity, or by the first job after dropped jobs, says so,
           whether it lost payload or its closing check */
        uint16_t closed_early = (uint16_t)((disc ? (1u << NZC_FLAG_DISC) : 0) |
                                           (token->job.flags.overflow ? (1u << NZC_FLAG_OVERFLOW) : 0));
        if (state_dbe) {
            close_lost_state(frame, state_dbe, closed_early);
        } else {
            if (closing) send_closing(frame);
            if (closing && held) release(frame, extra | (1u << NZC_FLAG_UNCHECKED) | closed_early);
            if (closing && open) release(frame, extra | (1u << NZC_FLAG_TRUNCATED) | closed_early);
        }
        if (tracking && (disc || lost)) frame->status.frame_loss = 1;
        if (lost) {
            init_state(frame);
            frame->suppressed = 1;
            frame->status.ctx_error = 1;
        } else if (token->fresh) {
            init_state(frame);
        } else if (token->job.flags.close) {
            frame->state = SYNC_SEARCH;
            frame->miss = 0;
            frame->early = frame->early_rot = frame->late = 0;
        } else if (disc) {
            frame->state = SYNC_SEARCH;
            frame->miss = 0;
            frame->early = frame->early_rot = frame->late = 0;
            frame->hc = 0;
        } else if (open) {
            frame->flags |= job_flags(frame);
        } else if (held) {
            if (!token->timing_lock) frame->flags |= 1u << NZC_FLAG_TIMING_UNLOCK;
            frame->flags |= job_flags(frame) & (1u << NZC_FLAG_ACQUIRE);
        }
        if (!closing && frame->cl_valid) {
            if (!token->timing_lock) frame->cl_flags |= 1u << NZC_FLAG_TIMING_UNLOCK;
            frame->cl_flags |= job_flags(frame) & (1u << NZC_FLAG_ACQUIRE);
        }

        /* the block in progress goes on with the sum of its symbols in earlier jobs */
        if (!closing && frame->state != SYNC_SEARCH && !frame->late) {
            if (frame->seg == SEG_PILOT) {
                frame->pilot_re = block_re;
                frame->pilot_im = block_im;
            } else if (frame->seg == SEG_UW) {
                frame->uw_re = block_re;
                frame->uw_im = block_im;
            }
        }
    }
}

static void feedback(nzc_frame_t *frame, int rotation, int n, nzc_frame_fb_t *fb)
{
    fb->valid = 1;
    fb->carrier = frame->token.job.carrier;
    fb->rotation = rotation;
    fb->position = n;
    fb->rotate = rotation != 0;
    fb->pilot = 0;
    fb->phase = 0;
    fb->gap = 0;
    fb->span = 0;
    frame->turn_rotation = rotation;
    frame->turn_until = n + TURN_SPAN;
}

/* every detection and check sends the next known span while the frame position is held (any state
   but SEARCH after it), counted from the first symbol centre after the landing at n + 17 or the end
   of the job; taken counts payload symbols of the new frame already at or before n */
static void announce(nzc_frame_t *frame, int n, int uw_end, int taken, nzc_frame_fb_t *fb)
{
    int gap, span, passed, left;
    int pilots = frame->pilot_len > 0;
    int last_span = frame->uw_len + (pilots && frame->pilot_after_last ? frame->pilot_len : 0);
    uint32_t remaining = uw_end ? frame->payload_len : frame->payload_len - frame->pay;

    if (!fb->valid) {
        fb->valid = 1;
        fb->carrier = frame->token.job.carrier;
        fb->rotation = 0;
        fb->position = n;
        fb->rotate = 0;
        fb->pilot = 0;
        fb->phase = 0;
    }
    fb->gap = 0;
    fb->span = 0;
    if (frame->state == SYNC_SEARCH) return;
    if (remaining == 0) {
        gap = 0;
        span = frame->uw_len;
    } else if (pilots && remaining > (uint32_t)frame->pilot_spacing) {
        gap = frame->pilot_spacing;
        span = frame->pilot_len;
    } else {
        gap = (int)remaining;
        span = last_span;
    }
    passed = (NZC_JOB_OUTPUTS - 1 - n) >> 1;
    if (passed > NZC_KNOWN_LANDING_SYMBOLS) passed = NZC_KNOWN_LANDING_SYMBOLS;
    left = gap - taken - passed;
    if (left >= 0) {
        fb->gap = left;
        fb->span = span;
    } else {
        fb->span = (span + left) & 0xff;
    }
}

static int16_t half_turn(int64_t x, nzc_frame_t *frame, int *saturated)
{
    uint32_t before = frame->saturations;
    int16_t value = nzc_eng_sat16(nzc_eng_asr(x * HALF_SQRT2 + (1 << 14), 15), &frame->saturations);
    if (frame->saturations != before) *saturated = 1;
    return value;
}

/* -45 r degrees, as nzc_frame_llr turns a symbol after a feedback */
static void turn(nzc_frame_t *frame, int r, int32_t *re, int32_t *im)
{
    int saturated = 0;
    for (int q = 0; q < (r >> 1); q++) {
        int32_t t = *re;
        *re = *im;
        *im = -t;
    }
    if (r & 1) {
        int32_t wr = *re, wi = *im;
        *re = half_turn((int64_t)wr + wi, frame, &saturated);
        *im = half_turn((int64_t)wi - wr, frame, &saturated);
    } else {
        uint32_t before = frame->saturations;
        *re = nzc_eng_sat16(*re, &frame->saturations);
        *im = nzc_eng_sat16(*im, &frame->saturations);
        if (frame->saturations != before) saturated = 1;
    }
    if (saturated && frame->state != SYNC_SEARCH) frame->flags |= 1u << NZC_FLAG_SATURATION;
}

static int64_t g_scale(int64_t x)
{
    return nzc_eng_asr(x * HALF_SQRT2 + (1 << 14), 15);
}

static int64_t max4(int64_t a, int64_t b, int64_t c, int64_t d)
{
    int64_t m = a;
    if (b > m) m = b;
    if (c > m) m = c;
    if (d > m) m = d;
    return m;
}

static void emit_llr(nzc_frame_t *frame, int32_t re, int32_t im)
{
    int bps = bits_per_symbol(frame->token.modulation);
    int64_t d[3] = {0, 0, 0};
    uint32_t data[4] = {0, 0, 0, 0};
    if (frame->token.modulation == NZC_MOD_BPSK) {
        d[0] = re;
    } else if (frame->token.modulation == NZC_MOD_8PSK) {
        int64_t c[8];
        c[0] = re;
        c[2] = im;
        c[4] = -(int64_t)re;
        c[6] = -(int64_t)im;
        c[1] = g_scale((int64_t)re + im);
        c[3] = g_scale((int64_t)im - re);
        c[5] = -c[1];
        c[7] = -c[3];
        d[0] = max4(c[0], c[1], c[2], c[3]) - max4(c[4], c[5], c[6], c[7]);
        d[1] = max4(c[0], c[1], c[6], c[7]) - max4(c[2], c[3], c[4], c[5]);
        d[2] = max4(c[0], c[3], c[4], c[7]) - max4(c[1], c[2], c[5], c[6]);
    } else {
        d[0] = re;
        d[1] = im;
    }
    for (int b = 0; b < bps; b++) {
        int64_t t = d[b] * (int64_t)frame->km;
        int64_t v = frame->ks == 0 ? t : nzc_eng_asr(t + ((int64_t)1 << (frame->ks - 1)), frame->ks);
        if (v > 31) {
            v = 31;
            frame->saturations++;
        } else if (v < -31) {
            v = -31;
            frame->saturations++;
        }
        if (v == 0) v = d[b] < 0 ? -1 : 1;
        put_bits(data, 6 * b, 6, (uint64_t)(v & 63));
    }
    put_bits(data, 18, 2, (uint64_t)bps);
    put_bits(data, 20, 1, frame->pay == 0);
    emit(frame, NZC_OUT_LLR, data);
}

/* known symbols are BPSK on the real axis whatever the payload modulation */
static void estimate(nzc_frame_t *frame, int32_t re, int32_t im, int known)
{
    int64_t r;
    if (known || frame->token.modulation == NZC_MOD_BPSK) {
        r = re < 0 ? -(int64_t)re : re;
    } else if (frame->token.modulation == NZC_MOD_8PSK) {
        int64_t c1 = g_scale((int64_t)re + im), c3 = g_scale((int64_t)im - re);
        r = max4(re, im, -(int64_t)re, -(int64_t)im);
        r = max4(r, c1, c3, -c1);
        if (-c3 > r) r = -c3;
    } else {
        int64_t c1 = g_scale((int64_t)re + im), c3 = g_scale((int64_t)im - re);
        if (c1 < 0) c1 = -c1;
        if (c3 < 0) c3 = -c3;
        r = c1 > c3 ? c1 : c3;
    }
    frame->sa += (uint32_t)r;
    frame->sp += (uint32_t)(((int64_t)re * re + (int64_t)im * im) >> 8);
}

/* reach of an event window from symbol k back: 127 for an event on k's own sample, 128 when the event was
   on the mid sample before k (the 128 symbols before that sample), 0 for no event */
static int reach(int evt_symbol, int evt_mid, int bit)
{
    if (evt_mid & bit) return NZC_EVT_WINDOW;
    if (evt_symbol & bit) return NZC_EVT_WINDOW - 1;
    return -1;
}

static uint16_t window_flags(int eq_reach, int drop_reach, int d)
{
    uint16_t f = 0;
    if (eq_reach >= d) f |= 1u << NZC_FLAG_EQ_RESET;
    if (drop_reach >= d) f |= 1u << NZC_FLAG_CARRIER_DROP;
    return f;
}

/* events of symbol k, before the synchronizer steps on it */
static void symbol_events(nzc_frame_t *frame, int evt)
{
    int any = evt | frame->mid_evt;
    int eq_reach = reach(evt, frame->mid_evt, NZC_EVT_EQ_DIV);
    int drop_reach = reach(evt, frame->mid_evt, NZC_EVT_CARRIER_DROP);
    frame->mid_evt = 0;

    /* a payload or pilot symbol of the open frame: every window covers it */
    if (frame->state != SYNC_SEARCH && frame->seg != SEG_UW) {
        frame->flags |= window_flags(eq_reach, drop_reach, 0);
        if (any & NZC_EVT_EQ_ACQ) frame->flags |= 1u << NZC_FLAG_EQ_RESET;
    }
    /* the held frame ended pos + 1 symbols before k */
    if (frame->state != SYNC_SEARCH && frame->seg == SEG_UW)
        frame->flags |= window_flags(eq_reach, drop_reach, frame->pos + 1);
    /* a slip found by the carrier loop flags the open or the held frame and reports a slip event;
       in SEARCH no frame carries it and it is dropped */
    if ((any & NZC_EVT_CARRIER_SLIP) && frame->state != SYNC_SEARCH) {
        frame->flags |= 1u << NZC_FLAG_SLIP;
        frame->status.slip = 1;
    }
    /* the checked frame ended cl_d symbols before k */
    if (frame->cl_valid) {
        if (frame->cl_d <= NZC_EVT_WINDOW) frame->cl_d++;
        frame->cl_flags |= window_flags(eq_reach, drop_reach, frame->cl_d);
    }
}

void nzc_frame_step(nzc_frame_t *frame, int position, nzc_cplx_t z, nzc_frame_fb_t *fb)
{
    nzc_frame_step_evt(frame, position, z, 0, fb);
}

void nzc_frame_step_evt(nzc_frame_t *frame, int position, nzc_cplx_t z, int evt, nzc_frame_fb_t *fb)
{
    int n = position;
    int32_t re, im;
    int known;

    fb->valid = 0;
    if (frame->suppressed) return;
    if (evt & (NZC_EVT_EQ_DIV | NZC_EVT_EQ_ACQ)) frame->status.eq_reset = 1;
    if (!(position & 1)) {
        frame->mid_evt |= evt;
        return;
    }
    symbol_events(frame, evt);

    /* pilot correlation sum over the block's symbols of this job, z as received */
    if (frame->state != SYNC_SEARCH && frame->seg == SEG_PILOT) {
        int negate = (int)((frame->pw >> (frame->pilot_len - 1 - frame->pos)) & 1);
        frame->pilot_re += negate ? -(int64_t)z.re : z.re;
        frame->pilot_im += negate ? -(int64_t)z.im : z.im;
    }

    /* unique-word correlation sum, as for the pilots */
    if (frame->state != SYNC_SEARCH && frame->seg == SEG_UW) {
        int bit = frame->uw_len - 1 - frame->pos;
        int negate = (int)((frame->uw[bit >> 6] >> (bit & 63)) & 1);
        frame->uw_re += negate ? -(int64_t)z.re : z.re;
        frame->uw_im += negate ? -(int64_t)z.im : z.im;
    }

    /* search window, newest first */
    memmove(&frame->recent[1], &frame->recent[0], (NZC_FRAME_SEARCH_WINDOW - 1) * sizeof(frame->recent[0]));
    frame->recent[0] = z;
    if (frame->recent_count < NZC_FRAME_SEARCH_WINDOW) frame->recent_count++;

    /* correlator */
    frame->hi[1] = (frame->hi[1] << 1) | (frame->hi[0] >> 63);
    frame->hi[0] = (frame->hi[0] << 1) | (uint64_t)(z.re < 0);
    frame->hq[1] = (frame->hq[1] << 1) | (frame->hq[0] >> 63);
    frame->hq[0] = (frame->hq[0] << 1) | (uint64_t)(z.im < 0);
    if (frame->hc < 255) frame->hc++;

    /* symbols in flight after a feedback */
    re = z.re;
    im = z.im;
    if (n <= frame->turn_until) turn(frame, frame->turn_rotation, &re, &im);

    /* synchronizer */
    known = frame->state != SYNC_SEARCH && frame->seg != SEG_DATA;
    if (frame->state == SYNC_SEARCH) {
        if (frame->hc >= frame->uw_len && uw_check(frame, frame->search_thr)) {
            int r = search_rotation(frame);
            if (r != 0) feedback(frame, r, n, fb);
            open_frame(frame, 1u << NZC_FLAG_ACQUIRE, n);
            frame->state = SYNC_VERIFY;
            announce(frame, n, 1, 0, fb);
        }
    } else if (frame->seg == SEG_DATA) {
        emit_llr(frame, re, im);
        frame->pay++;
        frame->ch++;
        if (frame->pay == frame->payload_len) {
            frame->seg = (frame->pilot_len > 0 && frame->pilot_after_last) ? SEG_PILOT : SEG_UW;
            frame->pos = 0;
        } else if (frame->pilot_len > 0 && frame->ch == frame->pilot_spacing) {
            frame->seg = SEG_PILOT;
            frame->pos = 0;
            frame->ch = 0;
        }
    } else if (frame->seg == SEG_PILOT) {
        if (frame->pos + 1 < frame->pilot_len) {
            frame->pos++;
        } else {
            uint16_t angle = pilot_angle(frame->pilot_re, frame->pilot_im);
            int r = angle_rotation(frame, angle);
            if (pilot_check(frame, frame->pilot_thr) && r != 0) {
                frame->flags |= 1u << NZC_FLAG_SLIP;
                feedback(frame, r, n, fb);
                frame->status.slip = 1;
            } else {
                fb->valid = 1;
                fb->carrier = frame->token.job.carrier;
                fb->rotation = 0;
                fb->position = n;
                fb->rotate = 0;
            }
            fb->pilot = 1;
            fb->phase = angle;
            frame->pilot_re = 0;
            frame->pilot_im = 0;
            frame->seg = (frame->pay == frame->payload_len) ? SEG_UW : SEG_DATA;
            frame->pos = 0;
            frame->ch = 0;
            announce(frame, n, 0, 0, fb);
        }
    } else {
        int oqpsk = frame->token.modulation == NZC_MOD_OQPSK;
        int r = 0, hit, early = 0, shifted = 0, late_miss = 0, taken = 0;
        if (!frame->late && frame->pos + 1 < frame->uw_len) {
            /* offset qpsk: after a rail swap the word can end one symbol early */
            if (oqpsk && frame->pos + 2 == frame->uw_len) {
                frame->early = uw_check(frame, frame->check_thr);
                frame->early_rot = frame->early ? uw_sign_rotation(frame) : 0;
            }
            frame->pos++;
            hit = -1;
        } else if (frame->late) {
            hit = uw_check(frame, frame->check_thr);
            r = uw_sign_rotation(frame);
            shifted = hit;
            late_miss = !hit;
            frame->late = 0;
        } else {
            hit = uw_check(frame, frame->check_thr);
            r = angle_rotation(frame, pilot_angle(frame->uw_re, frame->uw_im));
            if (!hit && frame->early) {
                hit = shifted = early = 1;
                r = frame->early_rot;
            } else if (!hit && oqpsk) {
                /* or one symbol late, so the miss waits for the next symbol */
                frame->late = 1;
                hit = -1;
            }
            frame->early = 0;
            frame->early_rot = 0;
        }
        if (hit >= 0) {
            frame->uw_re = 0;
            frame->uw_im = 0;
            frame->pos = 0;
        }
        if (hit > 0) {
            if (r != 0) {
                frame->flags |= 1u << NZC_FLAG_SLIP;
                feedback(frame, r, n, fb);
                frame->status.slip = 1;
            }
            if (shifted) {
                frame->flags |= 1u << NZC_FLAG_SLIP;
                frame->status.slip = 1;
            }
            release_checked(frame, 0);
            /* an offset-qpsk rail swap also reaches the first symbols of the next frame, which
               are turned but not shifted, and so does any rotation of a shifted word */
            /* a word found early ended two positions back */
            open_frame(frame, oqpsk && r != 0 && ((r & 2) || shifted) ? 1u << NZC_FLAG_SLIP : 0, early ? n - 2 : n);
            frame->state = SYNC_LOCK;
            frame->miss = 0;
            taken = early;
            /* the check symbol of an early word leads the new frame, so it gets the turn as well */
            if (early && r != 0) {
                re = z.re;
                im = z.im;
                turn(frame, r, &re, &im);
            }
        } else if (hit == 0) {
            release_checked(frame, 1u << NZC_FLAG_UNCHECKED);
            if (frame->state == SYNC_VERIFY || frame->miss + 1 >= frame->max_miss) {
                frame->state = SYNC_SEARCH;
                frame->miss = 0;
                frame->status.frame_loss = 1;
            } else {
                /* after a late check the flywheel frame still starts at the word's place, two
                   positions back, and this symbol is its first payload symbol */
                frame->miss++;
                open_frame(frame, 1u << NZC_FLAG_FLYWHEEL, late_miss ? n - 2 : n);
                frame->state = SYNC_FLYWHEEL;
                taken = late_miss;
            }
        }
        if (taken) {
            known = 0;
            emit_llr(frame, re, im);
            frame->pay++;
            frame->ch++;
        }
        if (hit >= 0) announce(frame, n, 1, taken, fb);
    }

    estimate(frame, re, im, known);
}

void nzc_frame_end(nzc_frame_t *frame, uint64_t frame_state_out[NZC_FRAME_STATE_WORDS], nzc_eng_status_t *status)
{
    uint32_t zero[4] = {0, 0, 0, 0};

    /* a checked frame whose windows have closed leaves with the job's last entries */
    if (frame->cl_valid && frame->cl_d >= NZC_EVT_WINDOW) send_closing(frame);

    if (!frame->suppressed && !frame->token.job.flags.close) {
        if (!frame->est_valid) {
            frame->a_est = frame->sa & 0xffffff;
            frame->p_est = frame->sp;
            frame->est_valid = 1;
        } else {
            frame->a_est = (uint32_t)((int64_t)frame->a_est +
                                      nzc_eng_asr((int64_t)frame->sa - frame->a_est, frame->est_shift)) &
                           0xffffff;
            frame->p_est = (uint32_t)((int64_t)frame->p_est +
                                      nzc_eng_asr((int64_t)frame->sp - frame->p_est, frame->est_shift));
        }
    }
    frame->prev_timing_lock = frame->token.timing_lock;

    frame->status.carrier = frame->token.job.carrier;
    frame->status.timing_lock = frame->token.timing_lock;
    frame->status.carrier_lock = (int16_t)frame->snr >= frame->lock_snr;
    frame->status.frame_lock = frame->state == SYNC_LOCK || frame->state == SYNC_FLYWHEEL;
    frame->status.los = frame->token.job.flags.los;
    frame->status.snr = frame->snr;
    *status = frame->status;
    emit(frame, NZC_OUT_JOB_END, zero);

    {
        /* the sum of the open block, 23 bits a rail, split over the spare fields */
        uint64_t block_re = 0, block_im = 0;
        if (frame->state != SYNC_SEARCH && !frame->late && frame->seg == SEG_PILOT) {
            block_re = (uint64_t)frame->pilot_re & 0x7fffff;
            block_im = (uint64_t)frame->pilot_im & 0x7fffff;
        } else if (frame->state != SYNC_SEARCH && !frame->late && frame->seg == SEG_UW) {
            block_re = (uint64_t)frame->uw_re & 0x7fffff;
            block_im = (uint64_t)frame->uw_im & 0x7fffff;
        }
        nzc_ctx_frame_state_history_t history[4] = {{.signs = frame->hi[0]},
                                                    {.signs = frame->hi[1]},
                                                    {.signs = frame->hq[0]},
                                                    {.signs = frame->hq[1]}};
        nzc_ctx_frame_state_estimate_t estimate = {.a_est = frame->a_est,
                                                   .p_est = frame->p_est,
                                                   .est_valid = (uint64_t)frame->est_valid,
                                                   .block_im_high = block_im >> 16};
        nzc_ctx_frame_state_sync_t sync = {.state = (uint64_t)frame->state,
                                           .seg = (uint64_t)frame->seg,
                                           .pos = (uint64_t)frame->pos,
                                           .ch = (uint64_t)frame->ch,
                                           .pay = frame->pay,
                                           .miss = (uint64_t)frame->miss,
                                           .hist_count = (uint64_t)frame->hc,
                                           .prev_timing_lock = (uint64_t)frame->prev_timing_lock,
                                           .early = (uint64_t)frame->early,
                                           .early_rot = (uint64_t)frame->early_rot,
                                           .late = (uint64_t)frame->late,
                                           .block_re_high = block_re >> 20};
        nzc_ctx_frame_state_record_t record = {
            .next_seq = frame->next_seq, .flags = frame->flags, .block_im_low = block_im & 0xffff};
        nzc_ctx_frame_state_stamp_t stamp[2] = {{.ts = frame->ts}, {.ts = frame->cl_ts}};
        nzc_ctx_frame_state_closing_t closing = {.flags = frame->cl_flags,
                                                 .count = frame->cl_count,
                                                 .since = (uint64_t)frame->cl_d,
                                                 .valid = (uint64_t)frame->cl_valid,
                                                 .newer = (uint64_t)frame->cl_newer,
                                                 .block_re_low = block_re & 0xfffff};
        for (int w = 0; w < 4; w++) frame_state_out[w] = nzc_ctx_frame_state_history_pack(&history[w]);
        frame_state_out[4] = nzc_ctx_frame_state_estimate_pack(&estimate);
        frame_state_out[5] = nzc_ctx_frame_state_sync_pack(&sync);
        frame_state_out[6] = nzc_ctx_frame_state_record_pack(&record);
        frame_state_out[7] = nzc_ctx_frame_state_stamp_pack(&stamp[0]);
        frame_state_out[8] = nzc_ctx_frame_state_stamp_pack(&stamp[1]);
        frame_state_out[9] = nzc_ctx_frame_state_closing_pack(&closing);
    }
}

#include <string.h>

#include "nzc_model.h"

static uint32_t field(const uint32_t *data, int low, int width)
{
    uint64_t value = 0;
    for (int bit = 0; bit < width; bit++) {
        int position = low + bit;
        value |= (uint64_t)((data[position / 32] >> (position % 32)) & 1u) << bit;
    }
    return (uint32_t)value;
}

static uint64_t field64(const uint32_t *data, int low)
{
    return (uint64_t)field(data, low, 32) | ((uint64_t)field(data, low + 32, 32) << 32);
}

static uint64_t slot_addr(const nzc_dma_t *dma, uint16_t slot)
{
    return dma->base + (uint64_t)slot * dma->stride * 256u;
}

static uint32_t slot_capacity(const nzc_dma_t *dma)
{
    return (uint32_t)dma->stride * 256u - NZC_RECORD_BYTES;
}

static nzc_burst_t *new_burst(nzc_dma_t *dma)
{
    nzc_burst_t *burst;
    if (dma->burst_count == NZC_DMA_QUEUE) {
        /* the oldest burst is lost when nobody reads the queue */
        dma->burst_head = (dma->burst_head + 1) % NZC_DMA_QUEUE;
        dma->burst_count--;
    }
    burst = &dma->burst[(dma->burst_head + dma->burst_count) % NZC_DMA_QUEUE];
    dma->burst_count++;
    dma->bursts_issued++;
    memset(burst, 0, sizeof(*burst));
    return burst;
}

/* slot offsets first to last (inclusive), both counted from the slot start */
static void issue_piece(nzc_dma_t *dma, uint16_t slot, uint32_t first, uint32_t last, int final_piece)
{
    nzc_burst_t *burst = new_burst(dma);
    uint32_t first_beat = first / NZC_BEAT_BYTES;
    uint32_t last_beat = last / NZC_BEAT_BYTES;
    burst->addr = slot_addr(dma, slot) + (uint64_t)first_beat * NZC_BEAT_BYTES;
    burst->beats = (int)(last_beat - first_beat + 1);
    burst->record = 0;
    for (int beat = 0; beat < burst->beats; beat++) {
        burst->strb[beat] = 0xffff;
        for (int byte = 0; byte < NZC_BEAT_BYTES; byte++) {
            uint32_t offset = (first_beat + (uint32_t)beat) * NZC_BEAT_BYTES + (uint32_t)byte;
            if (offset >= first && offset <= last)
                burst->data[beat * NZC_BEAT_BYTES + byte] = dma->frame_bytes[offset - NZC_RECORD_BYTES];
        }
    }
    if (final_piece)
        burst->strb[burst->beats - 1] = (uint16_t)((1u << ((last % NZC_BEAT_BYTES) + 1)) - 1u);
}

static void write_tail(nzc_dma_t *dma, nzc_dma_frame_t *frame)
{
    uint32_t end;
    if (frame->state != NZC_FRAME_SLOT || frame->tail_done)
        return;
    frame->tail_done = 1;
    if (frame->bytes == 0)
        return;
    end = NZC_RECORD_BYTES + frame->bytes;
    if (frame->issued < end)
        issue_piece(dma, frame->slot, frame->issued, end - 1, 1);
    frame->issued = end;
}

static void place_byte(nzc_dma_t *dma, uint8_t value)
{
    nzc_dma_frame_t *frame = &dma->current;
    uint32_t offset;
    if (frame->state != NZC_FRAME_SLOT || dma->halted)
        return;
    if (frame->bytes >= slot_capacity(dma))
        return;
    offset = NZC_RECORD_BYTES + frame->bytes;
    dma->frame_bytes[frame->bytes] = value;
    frame->bytes++;

    /* a piece ending on a 256-byte boundary goes at once */
    if ((offset + 1) % 256 == 0) {
        issue_piece(dma, frame->slot, frame->issued, offset, 0);
        frame->issued = offset + 1;
    }
}

static void frame_start(nzc_dma_t *dma)
{
    /* commands are applied here, the bus is taken as drained */
    if (dma->start_pending) {
        dma->halted = 0;
        dma->alloc = 0;
        dma->wr = 0;
        dma->record_drops = 0;
        dma->current.state = NZC_FRAME_NONE;
        dma->waiting.state = NZC_FRAME_NONE;
        dma->start_pending = 0;
        dma->restart_pending = 0;
    } else if (dma->restart_pending) {
        dma->halted = 0;
        dma->alloc = dma->wr;
        dma->current.state = NZC_FRAME_NONE;
        dma->waiting.state = NZC_FRAME_NONE;
        dma->restart_pending = 0;
    }

    if (dma->current.state == NZC_FRAME_SLOT)
        write_tail(dma, &dma->current);
    dma->waiting = dma->current;

    memset(&dma->current, 0, sizeof(dma->current));
    dma->current.issued = NZC_RECORD_BYTES;
    if (dma->halted || (uint16_t)((dma->alloc + 1u) % dma->slots) == dma->rd) {
        dma->current.state = NZC_FRAME_DROP;
        if (dma->record_drops != UINT32_MAX)
            dma->record_drops++;
        if (dma->dropped_frames != UINT32_MAX)
            dma->dropped_frames++;
    } else {
        dma->current.state = NZC_FRAME_SLOT;
        dma->current.slot = dma->alloc;
        dma->alloc = (uint16_t)((dma->alloc + 1u) % dma->slots);
    }
}

static void write_record(nzc_dma_t *dma, const nzc_dma_frame_t *frame, const nzc_entry_t *hi)
{
    nzc_burst_t *burst = new_burst(dma);
    uint8_t *b = burst->data;
    uint32_t frame_seq = field(dma->rec_lo, 16, 32);
    uint32_t flags = field(dma->rec_lo, 0, 16);
    uint64_t timestamp = field64(dma->rec_lo, 48);
    uint32_t modulation = field(hi->data, 0, 8);
    uint32_t noise_var = field(hi->data, 8, 16);
    uint32_t snr = field(hi->data, 24, 16);
    uint32_t llr_count = field(hi->data, 40, 32);

    burst->addr = slot_addr(dma, frame->slot);
    burst->beats = 2;
    burst->record = 1;
    burst->strb[0] = 0xffff;
    burst->strb[1] = 0xffff;
    for (int i = 0; i < 4; i++) {
        b[0x00 + i] = (uint8_t)(frame_seq >> (8 * i));
        b[0x08 + i] = (uint8_t)(llr_count >> (8 * i));
        b[0x0c + i] = (uint8_t)(dma->record_drops >> (8 * i));
    }
    b[0x04] = (uint8_t)dma->carrier;
    b[0x05] = (uint8_t)modulation;
    b[0x06] = (uint8_t)flags;
    b[0x07] = (uint8_t)(flags >> 8);
    for (int i = 0; i < 8; i++)
        b[0x10 + i] = (uint8_t)(timestamp >> (8 * i));
    b[0x18] = (uint8_t)snr;
    b[0x19] = (uint8_t)(snr >> 8);
    b[0x1a] = (uint8_t)noise_var;
    b[0x1b] = (uint8_t)(noise_var >> 8);
    dma->record_drops = 0;
}

void nzc_model_dma_reset(nzc_dma_t *dma, int carrier)
{
    memset(dma, 0, sizeof(*dma));
    dma->carrier = carrier;
    dma->slots = 2;
    dma->stride = 1;
}

void nzc_model_dma_config(nzc_dma_t *dma, uint64_t base, uint16_t slots, uint16_t stride)
{
    dma->base = base;
    dma->slots = slots;
    dma->stride = stride;
}

void nzc_model_dma_start(nzc_dma_t *dma)
{
    dma->start_pending = 1;
}

void nzc_model_dma_restart(nzc_dma_t *dma)
{
    if (dma->halted)
        dma->restart_pending = 1;
}

void nzc_model_dma_halt(nzc_dma_t *dma)
{
    dma->halted = 1;
}

/* the okay response to a record burst */
void nzc_model_dma_commit(nzc_dma_t *dma)
{
    if (!dma->halted)
        dma->wr = (uint16_t)((dma->wr + 1u) % dma->slots);
}

void nzc_model_dma_rd(nzc_dma_t *dma, uint16_t rd)
{
    dma->rd = rd;
}

/* one entry of the carrier, in the carrier's job order; returns bursts issued */
int nzc_model_dma(nzc_dma_t *dma, const nzc_entry_t *entry)
{
    uint64_t before = dma->bursts_issued;
    nzc_dma_frame_t *owner;

    switch (entry->kind) {
    case NZC_OUT_LLR: {
        int count = (int)field(entry->data, 18, 2);
        if (field(entry->data, 20, 1))
            frame_start(dma);
        for (int i = 0; i < count && i < NZC_LLR_MAX; i++) {
            uint32_t llr = field(entry->data, 6 * i, 6);
            uint8_t byte = (uint8_t)((llr & 0x20u) ? (llr | 0xc0u) : llr);
            place_byte(dma, byte);
        }
        break;
    }
    case NZC_OUT_REC_LO:
        memcpy(dma->rec_lo, entry->data, sizeof(dma->rec_lo));
        dma->rec_lo_valid = 1;
        owner = dma->waiting.state != NZC_FRAME_NONE ? &dma->waiting : &dma->current;
        if (owner == &dma->current && owner->state == NZC_FRAME_SLOT)
            write_tail(dma, owner);
        break;
    case NZC_OUT_REC_HI:
        owner = dma->waiting.state != NZC_FRAME_NONE ? &dma->waiting : &dma->current;
        if (owner->state == NZC_FRAME_SLOT && !dma->halted && dma->rec_lo_valid)
            write_record(dma, owner, entry);
        owner->state = NZC_FRAME_NONE;
        dma->rec_lo_valid = 0;
        break;
    default:
        break;
    }
    return (int)(dma->bursts_issued - before);
}

const nzc_burst_t *nzc_model_dma_pop(nzc_dma_t *dma)
{
    const nzc_burst_t *burst;
    if (dma->burst_count == 0)
        return 0;
    burst = &dma->burst[dma->burst_head];
    dma->burst_head = (dma->burst_head + 1) % NZC_DMA_QUEUE;
    dma->burst_count--;
    return burst;
}

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../../model/nzc_model.h"
#include "../../model/nzc_model_engine.h"
#include "nzc_chain_front.h"

void nzc_tb_cfg_build(int has_eq);
int nzc_tb_cfg_load(const char *path);
long long nzc_tb_cfg_word(int carrier, int bank, int word);

#define RING_SLOTS 256
#define SLOT_BYTES_MAX (64 * 256)
#define RECORD_BYTES 32
#define RECORD_TS_OFFSET 16
/* the testbench stamps a record at the stream sample of its beat, without the ingest latency */
#define INGEST_LATENCY 7

/* status and interrupt bits of the status log (dv/gen/nzc_events.py) */
#define STATUS_LOS 0x04u
#define STATUS_TIMING_LOCK 0x08u
#define STATUS_FRAME_LOCK 0x20u
#define IRQ_LOS 0x02u
#define IRQ_SLIP 0x04u
#define IRQ_TIMING_UNLOCK 0x08u
#define IRQ_EQ_RESET 0x20u


static uint8_t ring[RING_SLOTS][SLOT_BYTES_MAX];
static uint8_t ring_written[RING_SLOTS];

/* ring slots of the bursts waiting at the DMA model; only a slot whose record was written counts */
static void drain_bursts(nzc_dma_t *dma, int slot_bytes)
{
    const nzc_burst_t *burst;
    while ((burst = nzc_model_dma_pop(dma))) {
        for (int beat = 0; beat < burst->beats; beat++)
            for (int byte = 0; byte < NZC_BEAT_BYTES; byte++) {
                uint64_t addr = burst->addr + (uint64_t)(beat * NZC_BEAT_BYTES + byte);
                uint64_t slot = addr / (uint64_t)slot_bytes;
                uint64_t offset = addr % (uint64_t)slot_bytes;
                if (!((burst->strb[beat] >> byte) & 1) || slot >= RING_SLOTS)
                    continue;
                ring[slot][offset] = burst->data[beat * NZC_BEAT_BYTES + byte];
                if (offset < RECORD_BYTES)
                    ring_written[slot] = 1;
            }
        if (burst->record)
            nzc_model_dma_commit(dma);
    }
}

static void write_rings(const char *path, int stride, int committed)
{
    FILE *file = fopen(path, "w");
    int slot_bytes = stride * 256;
    if (!file)
        return;
    fprintf(file, "carrier 0 slots %d stride %d committed %d\n", RING_SLOTS, stride, committed);
    for (int slot = 0; slot < RING_SLOTS; slot++) {
        uint64_t stamp;
        if (!ring_written[slot])
            continue;
        memcpy(&stamp, &ring[slot][RECORD_TS_OFFSET], sizeof(stamp));
        stamp -= 2 * INGEST_LATENCY;
        memcpy(&ring[slot][RECORD_TS_OFFSET], &stamp, sizeof(stamp));
        fprintf(file, "slot 0 %d ", slot);
        for (int byte = 0; byte < slot_bytes; byte++)
            fprintf(file, "%02x", ring[slot][byte]);
        fprintf(file, "\n");
    }
    fclose(file);
}

int main(int argc, char **argv)
{
    static nzc_eng_ctx_t ctx;
    static nzc_front_t front;
    static nzc_dma_t dma;
    static nzc_eng_job_out_t out;
    static nzc_cplx_t image[NZC_BUF_SAMPLES];
    nzc_front_cfg_t t;
    char path[1024];
    FILE *beats;
    FILE *events;
    uint64_t raw;
    uint64_t cycle = 0;
    uint64_t start_beat;
    int stride;
    int trace = getenv("NZC_CHAIN_TRACE") != NULL;

    if (argc < 6) {
        fprintf(stderr, "usage: %s <dir> <run> <start beat> <rings out> <events out>\n", argv[0]);
        return 2;
    }
    start_beat = strtoull(argv[3], NULL, 0);

    /* the default build, equalizer and OQPSK in */
    nzc_eng_build.has_eq = 1;
    nzc_eng_build.has_oqpsk = 1;
    nzc_tb_cfg_build(1);

    snprintf(path, sizeof(path), "%s/%s.cfg", argv[1], argv[2]);
    if (!nzc_front_read(path, &t) || nzc_tb_cfg_load(path) == 0) {
        fprintf(stderr, "chain: cannot read %s\n", path);
        return 1;
    }
    for (int bank = 0; bank < NZC_CTX_BANKS; bank++)
        for (int word = 0; word < NZC_CTX_CFG_WORDS; word++)
            ctx.cfg[bank][word] = (uint64_t)nzc_tb_cfg_word(0, bank, word);
    snprintf(path, sizeof(path), "%s/%s.taps", argv[1], argv[2]);
    if (!nzc_model_tuner_load_taps(path)) {
        fprintf(stderr, "chain: cannot read %s\n", path);
        return 1;
    }

    /* ring slots as the testbench sizes them */
    stride = (RECORD_BYTES + t.payload_max * t.bits_per_symbol + 255) / 256;
    if (stride * 256 > SLOT_BYTES_MAX) {
        fprintf(stderr, "chain: frames of %d bytes do not fit a slot\n", stride * 256);
        return 1;
    }
    nzc_front_reset(&front, &t, 1);
    nzc_model_dma_reset(&dma, 0);
    nzc_model_dma_config(&dma, 0, RING_SLOTS, (uint16_t)stride);
    nzc_model_dma_start(&dma);

    snprintf(path, sizeof(path), "%s/%s.beats.bin", argv[1], argv[2]);
    beats = fopen(path, "rb");
    events = fopen(argv[5], "w");
    if (!beats || !events) {
        fprintf(stderr, "chain: cannot open %s or %s\n", path, argv[5]);
        return 1;
    }

    /* every job is granted as soon as the buffer offers it */
    while (fread(&raw, sizeof(raw), 1, beats) == 1) {
        nzc_job_t job;
        nzc_front_beat(&front, raw, cycle, start_beat);
        while (nzc_model_buf_ready(&front.buffer, &job)) {
            const nzc_eng_status_t *status = &out.status;
            unsigned status_bits;
            unsigned irq_bits;
            if (nzc_model_buf_grant(&front.buffer, &job) < 0)
                break;
            nzc_front_image(&front, image);
            nzc_model_engine_job(&ctx, &job, image, &out);
            if (!job.flags.close)
                nzc_model_buf_done(&front.buffer, out.resume);
            for (int i = 0; i < out.count; i++) {
                nzc_model_dma(&dma, &out.entry[i]);
                drain_bursts(&dma, stride * 256);
            }

            status_bits = (status->los ? STATUS_LOS : 0) | (status->timing_lock ? STATUS_TIMING_LOCK : 0) |
                          (status->frame_lock ? STATUS_FRAME_LOCK : 0);
            irq_bits = (status->los ? IRQ_LOS : 0) | (status->slip ? IRQ_SLIP : 0) |
                       (status->timing_unlock ? IRQ_TIMING_UNLOCK : 0) | (status->eq_reset ? IRQ_EQ_RESET : 0);
            fprintf(events, "beat %llu carrier 0 status %x irq %x\n", (unsigned long long)cycle, status_bits,
                    irq_bits);
            if (trace) {
                nzc_ctx_carrier_state_phase_t phase =
                    nzc_ctx_carrier_state_phase_unpack(ctx.state[NZC_BANK_CARRIER][0]);
                nzc_ctx_carrier_state_lock_t lock = nzc_ctx_carrier_state_lock_unpack(ctx.state[NZC_BANK_CARRIER][1]);
                printf("beat %llu: timing %d frame %d slip %d loss %d nu %+.4f%% lock %d score %d gear %d framed %d "
                       "held %d snr %+.2f\n",
                       (unsigned long long)cycle, status->timing_lock, status->frame_lock, status->slip,
                       status->frame_loss, (double)(int32_t)(uint32_t)phase.nu / 4294967296.0 * 200.0,
                       (int)lock.lock, (int)lock.score, (int)lock.gear, (int)lock.framed, (int)lock.held,
                       (int16_t)status->snr / 256.0);
            }
        }
        cycle++;
    }
    fclose(beats);
    fclose(events);
    write_rings(argv[4], stride, dma.wr);
    return 0;
}

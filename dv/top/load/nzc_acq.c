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

#define JOB_SYMBOLS 256

/* the carrier offset the generator drew, from its carrier report */
static double read_offset(const char *path)
{
    FILE *file = fopen(path, "r");
    static char text[1 << 16];
    size_t length;
    char *field;
    if (!file)
        return NAN;
    length = fread(text, 1, sizeof(text) - 1, file);
    fclose(file);
    text[length] = 0;
    field = strstr(text, "\"offset\":");
    return field ? atof(field + 9) : NAN;
}

/* ingest, tuner, buffer and engine models of one carrier over a beat file; jobs are granted as soon as the
   buffer offers them. Returns the number of the job (from 1) whose status first reports frame lock, 0 if
   none within the job limit. */
static int run_trial(const char *beats_path, const nzc_front_cfg_t *t, nzc_eng_ctx_t *ctx, int job_limit,
                     uint64_t start_beat, uint64_t lost_beats)
{
    static nzc_front_t front;
    static nzc_eng_job_out_t out;
    static nzc_cplx_t image[NZC_BUF_SAMPLES];
    FILE *file = fopen(beats_path, "rb");
    uint64_t raw;
    uint64_t cycle = 0;
    int jobs = 0;
    int lock_job = 0;
    if (!file)
        return -1;

    nzc_front_reset(&front, t, 0);
    memset(ctx->state, 0, sizeof(ctx->state));

    /* the beats that the testbench offers before the first ready cycle never reach the ingest, and the
       ingest counts its cycles, timestamps and DC groups from the first beat it takes */
    for (uint64_t beat = 0; beat < lost_beats; beat++) {
        if (fread(&raw, sizeof(raw), 1, file) != 1)
            break;
    }

    while (fread(&raw, sizeof(raw), 1, file) == 1 && jobs < job_limit && !lock_job) {
        nzc_job_t job;
        nzc_front_beat(&front, raw, cycle, start_beat - lost_beats);
        while (jobs < job_limit && !lock_job && nzc_model_buf_ready(&front.buffer, &job)) {
            if (nzc_model_buf_grant(&front.buffer, &job) < 0)
                break;
            nzc_front_image(&front, image);
            nzc_model_engine_job(ctx, &job, image, &out);
            jobs++;
            if (!job.flags.close)
                nzc_model_buf_done(&front.buffer, out.resume);
            if (getenv("NZC_ACQ_TRACE"))
                printf("  job %d: timing %d carrier %d frame %d slip %d loss %d snr %d\n", jobs, out.status.timing_lock,
                       out.status.carrier_lock, out.status.frame_lock, out.status.slip, out.status.frame_loss,
                       (int16_t)out.status.snr);
            if (out.status.frame_lock)
                lock_job = jobs;
        }
        cycle++;
    }
    fclose(file);
    return lock_job;
}

int main(int argc, char **argv)
{
    const char *dir;
    const char *prefix;
    int first;
    int trials;
    int limit_symbols;
    int required;
    int locked = 0;
    int job_limit;
    uint64_t start_beat;
    uint64_t lost_beats;
    static nzc_eng_ctx_t ctx;
    char path[1024];

    if (argc < 7) {
        fprintf(stderr,
                "usage: %s <dir> <run prefix> <first seed> <trials> <symbol limit> <required locks> [start beat "
                "[beats lost]]\n",
                argv[0]);
        return 2;
    }
    dir = argv[1];
    prefix = argv[2];
    first = atoi(argv[3]);
    trials = atoi(argv[4]);
    limit_symbols = atoi(argv[5]);
    required = atoi(argv[6]);
    start_beat = argc > 7 ? strtoull(argv[7], NULL, 0) : 0;
    lost_beats = argc > 8 ? strtoull(argv[8], NULL, 0) : 0;
    job_limit = limit_symbols / JOB_SYMBOLS;
    if (lost_beats > start_beat) {
        fprintf(stderr, "%s: the start beat %llu falls among the %llu beats lost before the first ready cycle\n",
                argv[0], (unsigned long long)start_beat, (unsigned long long)lost_beats);
        return 2;
    }

    /* the default build, equalizer and OQPSK in */
    nzc_eng_build.has_eq = 1;
    nzc_eng_build.has_oqpsk = 1;
    nzc_tb_cfg_build(1);

    for (int seed = first; seed < first + trials; seed++) {
        nzc_front_cfg_t t;
        int lock_job;
        double offset;
        snprintf(path, sizeof(path), "%s/%s%d.cfg", dir, prefix, seed);
        if (!nzc_front_read(path, &t) || nzc_tb_cfg_load(path) == 0) {
            printf("acquisition: seed %d: cannot read %s\n", seed, path);
            return 1;
        }
        memset(&ctx, 0, sizeof(ctx));
        for (int bank = 0; bank < NZC_CTX_BANKS; bank++)
            for (int word = 0; word < NZC_CTX_CFG_WORDS; word++)
                ctx.cfg[bank][word] = (uint64_t)nzc_tb_cfg_word(0, bank, word);
        snprintf(path, sizeof(path), "%s/%s%d.taps", dir, prefix, seed);
        if (!nzc_model_tuner_load_taps(path)) {
            printf("acquisition: seed %d: cannot read %s\n", seed, path);
            return 1;
        }
        snprintf(path, sizeof(path), "%s/%s%d.carrier0.json", dir, prefix, seed);
        offset = read_offset(path);
        snprintf(path, sizeof(path), "%s/%s%d.beats.bin", dir, prefix, seed);
        lock_job = run_trial(path, &t, &ctx, job_limit, start_beat, lost_beats);
        if (lock_job < 0) {
            printf("acquisition: seed %d: cannot read %s\n", seed, path);
            return 1;
        }
        if (lock_job > 0) {
            locked++;
            printf("acquisition: seed %d offset %+.4f of the symbol rate: frame lock in job %d (%d symbols)\n",
                   seed, offset / t.symbol_rate, lock_job, lock_job * JOB_SYMBOLS);
        } else {
            printf("acquisition: seed %d offset %+.4f of the symbol rate: MISS, no frame lock in %d symbols\n",
                   seed, offset / t.symbol_rate, job_limit * JOB_SYMBOLS);
        }
    }
    printf("acquisition: %d of %d trials reached frame lock within %d symbols, %d required\n", locked, trials,
           job_limit * JOB_SYMBOLS, required);
    return locked >= required ? 0 : 1;
}

#include <stdlib.h>
#include <string.h>

#include "nzc_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define SCHED_MAX_STAGES 8

typedef struct {
    int carriers;
    int stages; /* log2(N) + 1 cycles from snapshot to decision */
    int owned[NZC_MAX_CARRIERS];
    int queued[NZC_NUM_ENGINES];
    int winner[SCHED_MAX_STAGES]; /* winner of the snapshot k + 1 cycles ago, -1 for none */
    int grant_valid;
    int grant_engine;
    int grant_carrier;
    uint32_t jobs[NZC_MAX_CARRIERS];
} nzc_sched_t;

static nzc_sched_t sched;

void nzc_model_sched_reset(int carriers)
{
    int log2 = 0;
    memset(&sched, 0, sizeof(sched));
    sched.carriers = carriers > NZC_MAX_CARRIERS ? NZC_MAX_CARRIERS : carriers;
    while ((1 << log2) < sched.carriers)
        log2++;
    sched.stages = log2 + 1;
    for (int k = 0; k < SCHED_MAX_STAGES; k++)
        sched.winner[k] = -1;
}

/* one cycle: the inputs as they stand in the cycle, then the state of the next cycle; the return value and
   engine/carrier are the grant output of the next cycle */
int nzc_model_sched_cycle(const int *ready, const unsigned *age, unsigned timestamp, const int *start,
                          const int *release_valid, const int *release_carrier, const int *room, int ctx_ready,
                          int *engine, int *carrier)
{
    int best = -1;
    uint32_t best_key = 0;
    int decided = sched.winner[sched.stages - 1];
    int grant = 0;
    int granted_engine = 0;
    int free_engine[NZC_NUM_ENGINES];

    /* snapshot: oldest eligible data, lower index on equal keys */
    for (int c = 0; c < sched.carriers; c++) {
        uint32_t key;
        if (!ready[c] || sched.owned[c])
            continue;
        key = (uint32_t)timestamp - (uint32_t)age[c];
        if (best < 0 || key > best_key) {
            best = c;
            best_key = key;
        }
    }

    /* decision on the winner of log2(N) + 1 cycles ago */
    for (int e = 0; e < NZC_NUM_ENGINES; e++)
        free_engine[e] = !sched.queued[e] && room[e] && ctx_ready;
    if (decided >= 0 && (free_engine[0] || free_engine[1]) && !sched.owned[decided] && ready[decided]) {
        grant = 1;
        granted_engine = free_engine[0] ? 0 : 1;
    }

    /* next state */
    for (int k = sched.stages - 1; k > 0; k--)
        sched.winner[k] = sched.winner[k - 1];
    sched.winner[0] = best;
    for (int e = 0; e < NZC_NUM_ENGINES; e++) {
        if (start[e])
            sched.queued[e] = 0;
        if (release_valid[e] && release_carrier[e] >= 0 && release_carrier[e] < sched.carriers)
            sched.owned[release_carrier[e]] = 0;
    }
    if (grant) {
        sched.queued[granted_engine] = 1;
        sched.owned[decided] = 1;
        sched.jobs[decided]++;
    }
    sched.grant_valid = grant;
    sched.grant_engine = granted_engine;
    sched.grant_carrier = decided;
    *engine = granted_engine;
    *carrier = grant ? decided : 0;
    return grant;
}

/* inputs of one cycle, one carrier or engine at a time, for callers over DPI */
static int in_ready[NZC_MAX_CARRIERS];
static unsigned in_age[NZC_MAX_CARRIERS];
static int in_start[NZC_NUM_ENGINES];
static int in_release_valid[NZC_NUM_ENGINES];
static int in_release_carrier[NZC_NUM_ENGINES];
static int in_room[NZC_NUM_ENGINES];

void nzc_model_sched_carrier(int carrier, int ready, int age)
{
    if (carrier < 0 || carrier >= NZC_MAX_CARRIERS)
        return;
    in_ready[carrier] = ready;
    in_age[carrier] = (unsigned)age;
}

void nzc_model_sched_engine(int engine, int start, int release_valid, int release_carrier, int room)
{
    if (engine < 0 || engine >= NZC_NUM_ENGINES)
        return;
    in_start[engine] = start;
    in_release_valid[engine] = release_valid;
    in_release_carrier[engine] = release_carrier;
    in_room[engine] = room;
}

int nzc_model_sched_step(int timestamp, int ctx_ready, int *engine, int *carrier)
{
    return nzc_model_sched_cycle(in_ready, in_age, (unsigned)timestamp, in_start, in_release_valid,
                                 in_release_carrier, in_room, ctx_ready, engine, carrier);
}

/* a clear, called before the step of its cycle, also drops the grant output in that cycle */
void nzc_model_sched_clear(void)
{
    memset(sched.jobs, 0, sizeof(sched.jobs));
}

long long nzc_model_sched_jobs(int carrier)
{
    return carrier >= 0 && carrier < sched.carriers ? (long long)sched.jobs[carrier] : 0;
}

#ifdef __cplusplus
}
#endif

Scheduler
=========

nzc_sched hands ready jobs to the two symbol engines in order of data age and keeps the budget statistics.
A job is ready when ``buf_sched_ready[c]`` is high, and its data age ``buf_sched_age[c]`` is the 32-bit
timestamp at which its data became complete (see the sample buffer). The scheduler uses the low 32 bits of
``ingest_all_timestamp`` as its clock, so ages and waits are compared by modular difference.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 36 8 56

   * - port
     - dir
     - meaning
   * - ``buf_sched_ready[c]``, ``buf_sched_age[c]``
     - in
     - carrier c has a job that has not been granted, and its data age
   * - ``ingest_all_timestamp``
     - in
     - time base, +2 a cycle; bits [31:0] are used
   * - ``engine_sched_start[e]``
     - in
     - pulse, the queued job of engine e starts its slot
   * - ``engine_sched_busy[e]``
     - in
     - engine e is inside a job slot
   * - ``engine_sched_release_valid[e]``, ``engine_sched_release_carrier[e]``
     - in
     - engine e has written back the context of that carrier
   * - ``dma_sched_room[e]``
     - in
     - the DMA FIFO of engine e has room for a job's output
   * - ``ctx_all_ready``
     - in
     - the context store has finished its initialization
   * - ``regs_sched_cfg``
     - in
     - window_log2 and wait_bound
   * - ``regs_sched_clear``
     - in
     - pulse, clears the statistics
   * - ``sched_all_grant_valid``, ``sched_all_grant``
     - out
     - grant of carrier c to engine e, at most one a cycle
   * - ``sched_regs_stat``
     - out
     - busy counts, window length, longest wait, late grants, long jobs
   * - ``sched_regs_jobs[c]``
     - out
     - jobs granted to carrier c
   * - ``sched_regs_overrun``
     - out
     - pulse, a late grant or a long job was counted

Ownership and engine queues
---------------------------

A carrier is owned by engine e from the cycle after its grant decision until the cycle after
``engine_sched_release_valid[e]`` names it. A grant and a release of the same carrier never meet, because
only an unowned carrier is granted. Every engine has a queued flag, set by a grant to it and cleared by
``engine_sched_start[e]``; a grant in the same cycle as a start sets it.

Engine e is free in a cycle when its queued flag is clear, ``dma_sched_room[e]`` is high and
``ctx_all_ready`` is high. Engine 0 is taken when both are free. A running job does not block a grant, so
every engine holds at most one running and one queued job.

Grant order
-----------

In every cycle t the scheduler takes a snapshot of all carriers: carrier c is eligible when
``buf_sched_ready[c]`` is high and c is not owned, and its key is (timestamp[31:0] - ``buf_sched_age[c]``)
mod 2^32, the time since its data became complete. A tree of log2(N) registered compare stages picks the
eligible carrier with the largest key; on equal keys the lower carrier index wins.

In cycle t + log2(N) + 1 the winner w of the snapshot of cycle t is granted when all of these hold in that
cycle:

* some engine is free;
* w is not owned and ``buf_sched_ready[w]`` is high.

A carrier granted after the snapshot stays owned until its release, which follows its whole job, so a
stale winner is always refused by the ownership check.

``sched_all_grant_valid`` is then high in the next cycle, t + log2(N) + 2, with the engine and the carrier.
For N = 16 a job that is ready and the oldest in cycle t is granted in cycle t + 6 at the earliest. A grant
blocks its carrier, so the winners of the next log2(N) + 1 snapshots can be that carrier again and no grant
is made; the next carrier follows in cycle t + 2 log2(N) + 4 at the latest when it stays eligible. With
many carriers waiting, grants are therefore log2(N) + 2 cycles apart (6 for N = 16), far below the job slot
of 576 cycles.

Ages compare correctly while every key is below 2^31 (about 2.4 seconds at 450 MHz). A job whose data age
is in the future of the timestamp would look the oldest; the buffer never produces one.

Wait bound
----------

Let C = 576 cycles be a job slot and P_c the shortest spacing of the data ages of carrier c. The budget of
the requirements is sum over c of C / P_c <= 1.8 (90% of two engines). Consider job j of carrier c with
data age a and let t0 <= a be the last cycle in which no job with data age at or before t0 was waiting.
Between t0 and a at most (a - t0) / P_c' + 1 jobs of every carrier c' have their data completed, so at most
n = 1.8 (a - t0) / C + N jobs with data age up to a (job j among them) are granted after t0. At t0 each
engine holds at most one running and one queued job, so its first grant after t0 follows within C cycles
and then one every C cycles while older work waits; the i-th grant after t0 is made within ceil(i / 2) x C
cycles. Younger jobs are not granted while job j is eligible, so

    g - a <= C x ceil(n / 2) - (a - t0) <= C x (N + 1) / 2 - 0.1 x (a - t0) <= C x ceil((N + 1) / 2)

For N = 16 this is 9 x 576 = 5,184 cycles, the figure of the architecture plan (ceil(N/2) + 1 job periods).
For an odd N the derivation gives ceil(N/2) job periods, one fewer than the plan's formula. The figure holds
under these conditions, which the plan leaves out:

* It bounds the time from the data age, so the measured wait from ready to grant is never larger.
* Engines accept jobs (``dma_sched_room`` and ``ctx_all_ready`` high). Cycles in which they do not are
  added to the wait.
* A job is eligible once its data is complete. When job j's own predecessor is still owned, the grants
  made to younger jobs before its release add at most one slot per engine, and the release latency of the
  engine pipeline adds to that, so such a job can wait up to C + the release latency longer.
* The grant pipeline (log2(N) + 2 cycles) and the descriptor latency add a few cycles.

A carrier writes at most one sample every four cycles, so during 5,184 + 576 cycles of wait and job it
writes at most 1,441 samples, which fits beside a threshold of at most 1,091 samples in 4,096. Software sets
``regs_sched_cfg.wait_bound`` to the bound it wants to watch (5,184 for N = 16).

Statistics
----------

Every counter is 32 bits, saturates at all ones and is cleared by ``regs_sched_clear``. A clear in the same
cycle as an update wins.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - field
     - meaning
   * - ``jobs[c]``
     - grants of carrier c, counted in the cycle ``sched_all_grant_valid`` is high
   * - ``longest_wait``
     - largest wait g - r over all grants, in cycles, where r is the first cycle of the ready period and g
       the cycle ``sched_all_grant_valid`` is high; it is updated two cycles after g
   * - ``late_grants``
     - grants whose wait exceeds ``wait_bound`` (a wait of exactly wait_bound is not late); counted two
       cycles after the grant
   * - ``long_jobs``
     - jobs whose engine stays busy for a 577th cycle after ``engine_sched_start`` without a new start
   * - ``busy[e]``
     - cycles with ``engine_sched_busy[e]`` high in the last complete window
   * - ``window_count``
     - length of the last complete window in cycles (0 before the first one ends)

The window is 2^(24 + window_log2) cycles, limited to 2^31 so that every count fits. Its first cycle is the
first cycle out of reset or after a clear. In the last cycle of a window the busy counts, including that
cycle, are published and the counting starts again. ``busy[e] / window_count`` is the measured occupancy of
engine e, and the budget of the requirements bounds the occupancy of the pair, (busy[0] + busy[1]) /
(2 window_count). Engine 0 carries more than half of the load, because it is taken when both are free. A window length change takes effect at once; a position already past the new length ends the
window in the next cycle.

``sched_regs_overrun`` is high for one cycle after a cycle in which a late grant or a long job was counted
(or would have been, for a saturated counter). A job still waiting past the bound is counted when it is
granted.

Reset
-----

Reset clears ownership, the queued flags, the selection pipeline, the grant output and every statistic.
The parameter ``NZC_WINDOW_BASE_LOG2`` (24) shortens the window in unit tests, and ``NZC_KEY_W`` (32) narrows
the keys in the formal proofs; the top level uses the defaults.

Verification
------------

The SymbiYosys proofs ``nzc_sched`` and ``nzc_sched_live`` run the scheduler with four carriers, keys of 8
bits, a window base of 2, and engines that take a job one cycle after the grant, run it for 6 cycles and
release the carrier 2 cycles later. The buffer side is free within these rules: ready holds until its
grant, falls in the cycle after it, and its age is held while ready and at most 8 timestamp units old when
ready rises.

.. list-table::
   :header-rows: 1
   :widths: 16 56 14 14

   * - proof
     - properties
     - engine
     - depth
   * - ``nzc_sched`` (bmc)
     - a grant names a carrier no engine owns, and a ready one; an engine is granted only with no queued job
       and with room and store ready in the decision cycle; a grant never passes over a carrier that was
       eligible through the whole grant pipeline with an older data age (or the same age and a lower index)
     - abc bmc3
     - 30
   * - ``nzc_sched`` (own)
     - the first two properties of the bmc task, without a bound
     - smtbmc, k-induction
     - 3
   * - ``nzc_sched_live`` (bmc)
     - with room and store ready held high, every ready job is granted within 26 cycles (three slots of 6
       cycles plus 8 cycles of pipeline, start and release latency); with a limit of 12 a counterexample
       appears at step 16, so the assumptions leave room for long waits
     - abc bmc3
     - 40
   * - ``nzc_sched_live`` (wait)
     - the wait bound of the bmc task and the first two properties of ``nzc_sched``, without a bound
     - smtbmc, k-induction
     - 30

The induction tasks rest on these lemmas in the harness:

- the queued flags of the scheduler and of the engine model agree
- each engine owns exactly the carriers of its grant in flight and of its queued, running and releasing
  jobs, and these are different carriers
- no carrier is owned by two engines
- the owner tracker of the harness follows the scheduler one cycle after the grant
- a job lasts longer than its release delay, so a release is never overwritten
- a waiting carrier's key is at most 8 plus twice its wait, so it does not wrap within the bound

When an engine may refuse jobs, a wait has no bound and an 8-bit key of the harness can wrap, so the
data-age order is not inductive with these lemmas there. With room and store ready held high it is
inductive, and the wait task with the order included passed at depth 30 when run by hand (sby with yices,
induction step 4 minutes, base case 18 minutes). That is too long for ``make formal``, so the wait task
leaves the order to the two bounded tasks.

Each property is also a concurrent assertion in the scheduler's checker module, which the unit tests run.
There the bounded wait uses the bound above plus 256 cycles and does not count cycles in which an engine
refuses jobs. It holds only within the budget, so a test that overloads the engines on purpose runs with
the plusarg ``+nzc_no_wait_bound``.

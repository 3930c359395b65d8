Sample buffer
=============

nzc_buf sits between the tuners and the two symbol engines. Every carrier has a circular buffer of 4,096
samples in a one-port SRAM of 512 words by 256 bits (``nzc_ram_1p``, two 256 x 256 macros), eight samples a
word. The carrier's own logic (``nzc_buf_lane``) gathers samples into words, writes them, forms jobs,
computes their data age and keeps the discontinuity and flag bookkeeping. The top level routes engine reads
to the lanes, turns a grant into a job descriptor and publishes the statistics. Lanes share nothing, so two
buffers filling in the same cycle never interact.

All indices below are per carrier. A buffer index is 12 bits and counts modulo 4,096. A sample number is
32 bits, counts samples of one segment from 0 and wraps modulo 2^32. Sample j of a word is held in bits
[32j+31:32j] as ``{re, im}``, and its buffer index is 8 x address + j. "Cycle t" is the cycle in which an
input is high, and a registered output that is said to change "at t+n" holds its new value from cycle t+n
on.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 34 8 58

   * - port
     - dir
     - meaning
   * - ``tuner_buf_valid[c]``, ``tuner_buf_sample[c]``
     - in
     - one output sample of tuner c with its epoch, gap and ovr bits
   * - ``tuner_buf_los[c]``
     - in
     - loss-of-signal level of tuner c
   * - ``ingest_all_timestamp``
     - in
     - 64-bit time base, +2 a cycle
   * - ``regs_buf_cfg[c]``
     - in
     - enable, hb_count k, nominal step s (UQ2.30)
   * - ``regs_buf_epoch[c]``
     - in
     - pulse on START and RETUNE
   * - ``regs_buf_clear``
     - in
     - pulse, clears ``dropped_jobs`` and restarts ``high_water`` of every carrier (Statistics)
   * - ``ctx_buf_reset[c]``, ``ctx_buf_reset_seq[c]``
     - in
     - pulse, the job of c with sequence number ``ctx_buf_reset_seq[c]`` lost its context (see Context
       loss)
   * - ``buf_sched_ready[c]``, ``buf_sched_age[c]``
     - out
     - c has a job that has not been granted, and its 32-bit data age
   * - ``sched_all_grant_valid``, ``sched_all_grant``
     - in
     - grant of carrier c to engine e
   * - ``buf_engine_job_valid[e]``, ``buf_engine_job[e]``
     - out
     - job descriptor (``nzc_job_t``) for engine e
   * - ``engine_buf_rd_valid[e]``, ``engine_buf_rd[e]``
     - in
     - read of one word: carrier, word address
   * - ``buf_engine_rd_valid[e]``, ``buf_engine_rd_data[e]``
     - out
     - read data, exactly 3 cycles after the request
   * - ``engine_buf_done_valid[e]``, ``engine_buf_done[e]``
     - in
     - end of a job: carrier and the buffer index at which its next job resumes (ignored for a close job)
   * - ``buf_regs_stat[c]``
     - out
     - overflow event count and high-water mark
   * - ``buf_regs_overflow[c]``
     - out
     - pulse, an overflow event began

Writing samples
---------------

A sample of carrier c is taken in cycle t when ``tuner_buf_valid[c]`` and ``regs_buf_cfg[c].enable`` are both
high. While enable is low every sample is ignored and nothing is counted. A taken sample is either written
or dropped (see Overflow). A written sample gets the buffer index w (the write index), and w is then
incremented. The write index starts at 0 after reset and is never moved by a discontinuity, so a new segment
can start in the middle of a word.

Written samples of lanes 0 to 6 are gathered in a word register. When the sample in lane 7 is written, it
and the word register move to a pending register with their address. A grant of one of the carrier's data
jobs in cycle t also moves the word register to the pending register when w is not a multiple of 8, so the
part of the word that a granted job may need reaches the SRAM. The lanes at and above w mod 8 then carry
values that are not samples of those positions (lane 7 carries the tuner sample input of cycle t), which
land on free positions and are later overwritten. The word register and the pending register are the
writer's two-word holding buffer.

The pending word is written in the first cycle in which the SRAM port has no engine read. Engine reads win
the port, except in a cycle in which the pending register is still full and a new word must move into it;
then the pending word is written and that engine read would be lost. The read contract (one read per engine
in four cycles, one engine per carrier) makes this impossible, because the pending word then waits one cycle
at most, while new words are at least four cycles apart. An assertion checks that no read is ever lost and
that the holding buffer never overflows.

Engine reads
------------

An engine reads only the carrier it owns. A request in cycle t reaches the SRAM in cycle t+1, and
``buf_engine_rd_valid[e]`` and ``buf_engine_rd_data[e]`` are high and valid in cycle t+3 (NZC_BUF_RD_LATENCY).
The two engines never read the same carrier in one cycle, and each engine reads at most once in four cycles.
Both are asserted. A word that holds samples of a granted job is in the SRAM no later than cycle g+2 for a
grant in cycle g, and the engine sees the descriptor in cycle g+1, so its first read reaches the SRAM after
the word was written.

Segments
--------

The samples of a carrier are divided into segments. A segment is a run of written samples with no
discontinuity inside. Each segment has a record: the buffer index of its sample 0 (start), the number of
written samples (length), ``base_ts`` (the value of ``ingest_all_timestamp`` in the cycle its sample 0 was
taken), hb_count k and threshold T (both from ``regs_buf_cfg[c]`` in that cycle), its flags (epoch,
overflow), a closed bit and a close bit. A lane keeps up to four records in order. The oldest is the head
record, in which the job chain runs; the newest is the last record, which takes new samples while it is
open.

These events close the last record (it takes no more samples):

* a taken sample with ``gap`` or ``epoch`` set (the sample itself belongs to the new segment);
* ``regs_buf_epoch[c]`` (a sample taken in the same cycle belongs to the new segment);
* a dropped sample (overflow);
* STOP, a falling ``regs_buf_cfg[c].enable`` (see STOP and the close job).

A context reset (``ctx_buf_reset[c]``) is not a discontinuity and closes nothing.

Every decision of a cycle (write or drop, reuse, readiness, removal) uses the records, indices and
occupancy at the start of the cycle, and all updates of the cycle take effect together at its end.

A written sample that finds no open last record starts a segment. If the last record is neither the head
record nor has a close bit, and its length is below its own T, no job can ever come from it, and it is
reused: it is reset to the new segment and keeps the OR of its flags. Otherwise a new record is added. The
new segment's flags are the OR of the events since the previous segment started, epoch (``regs_buf_epoch``
or an epoch bit on a sample) and overflow (a dropped sample), and of the flags handed on by removed
records. After reset there are no records, and the first written sample starts a segment with both flags
clear.

A record that is removed before a data job of it was granted hands its epoch and overflow flags on. This
applies to a head record that can give no job (Job chain), a record removed by STOP and a close record
whose close job is granted (STOP and the close job). The flags are ORed into the next record, or into the
flags of the next segment when no record follows. The first data job of a segment therefore carries every
epoch and overflow event since the start of the segment of the carrier's previous data job, however many
records were removed in between.

Job threshold
-------------

The threshold of a segment is computed from the step s = ``regs_buf_cfg[c].step`` (unsigned, 30 fraction
bits) as

    T = floor((520 x s + 2^30 - 1) / 2^30) + 51

that is ceil(520 s) + H + 3 with H = NZC_HISTORY = 48. The product 520 x s is exact (42 bits). T is 571 at
s = 1.0, 637 at s = 1.125 and 1,091 at s = 2.0. Step and hb_count are held per segment, so a change of
``regs_buf_cfg`` takes effect at the next segment. The buffer uses the configuration of the cycle two
cycles before the segment's first sample, so software changes them with an epoch pulse or while the carrier
is stopped.

Job chain
---------

Jobs of a carrier are formed one at a time in the head record. A job is defined by its base b, the sample
number of its first sample. Its resume index is R = b + H, and it needs samples b to L = b + T - 1 (its
window). The first job of every segment has b = 0, so its resume index is the H-th sample of the segment
and its history is never stale or unwritten.

A job is complete when sample L of the head record has been written. A complete job is offered to the
scheduler. A grant of a data job starts it. At its end the engine returns ``engine_buf_done[e].resume``, the
buffer index r at which the next job resumes. The report is registered at the input, so one seen in cycle
t acts on the job chain, the head record and the occupancy as an event of cycle t+1. The lane computes
d = (r - (start + R)) mod 4096, moves b by d (the next job has b + d), and frees the d samples before the
new b. The engine must return d no larger than T (asserted). A report acts only while a data job of the
carrier is running, and any other report is ignored.

If a job is not complete and the head record is closed, the job can never complete. The lane then ends the
head record: when it has the close bit, the close job is offered; otherwise the record is removed, every
sample from b up to the start of the next record is freed (every written sample, when there is no next
record or the next record is reused in the same cycle) and the next record becomes the head with b = 0.
A discontinuity therefore never discards a job whose window was written before it, however late that job's
resume index arrives, and never lets a job run on samples written after it. The outcome of a carrier
depends only on its own samples, discontinuities and resume indices, never on when its jobs are granted.

Data age
--------

Because the tuner output is exactly periodic between discontinuities (one sample every 2^(k+1) cycles),
sample n of a segment is taken at timestamp ``base_ts`` + n x 2^(k+2). The data age of a data job is the
timestamp at which its last window sample L was taken:

    age = (base_ts + (L << (k + 2))) mod 2^32

This is a shift and an add, and it does not depend on when the resume index arrived. The data age of a
close job is ``ingest_all_timestamp[31:0]`` of the cycle in which the close job was formed. An assertion
checks the periodic timing of every written sample against its segment's ``base_ts``.

Ready timing
------------

``buf_sched_ready[c]`` and ``buf_sched_age[c]`` are registered, and the age is stable while ready is high.
Ready falls in cycle g+1 for a grant in cycle g, and it never falls without a grant. A job chain that
changed in cycle t (an ``engine_buf_done`` acting in that cycle, a new head record, the removal of a head
record, a grant of a close job) is judged again from cycle t+4, which leaves time for the data age to be
computed. A judged chain with a complete job raises ready in the next cycle, and one whose head record is
closed with an incomplete job removes the record or forms the close job in that cycle.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - event in cycle t
     - ``buf_sched_ready[c]`` high from
   * - the sample that completes a job is written, chain settled
     - t+2
   * - ``engine_buf_done`` for c, next job already complete
     - t+6
   * - head record removed, first job of the next record already complete
     - t+5
   * - close job formed
     - t+1
   * - grant of a close job, next job already complete
     - t+5

Job descriptor
--------------

For a grant of carrier c to engine e in cycle g, ``buf_engine_job_valid[e]`` is high in cycle g+1 with the
descriptor below. The grant must name a carrier whose ready output is high in cycle g (asserted). Both
engines' descriptor outputs come from one register, so ``buf_engine_job[e]`` is valid only while
``buf_engine_job_valid[e]`` is high.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - field
     - value (data job / close job)
   * - carrier
     - c
   * - seq
     - number of jobs (data and close) granted to c since reset, modulo 256
   * - resume
     - (start + b + H) mod 4096 / 0
   * - sample_number
     - (b + H) mod 2^32 / 0
   * - base_ts
     - ``base_ts`` of the head record / 0
   * - hb_count
     - k of the head record / 0
   * - flags.close
     - 0 / 1
   * - flags.disc
     - 1 for the first job of a segment (b = 0) / 0
   * - flags.epoch
     - the segment's epoch flag, on its first job only / 0
   * - flags.overflow
     - the segment's overflow flag, on its first job only / 0
   * - flags.ovr, flags.los
     - from the flag map over the window (below) / 0
   * - flags.ctx_reset
     - 1 when the job's seq is one above the job named by the lane's held context report (below) / same

The first job of every segment has flags.disc. Its epoch and overflow flags report every START, RETUNE and
overflow since the start of the segment of the carrier's previous data job, including those of records
removed without a data job (Segments).

Context loss
------------

A ``ctx_buf_reset[c]`` pulse reports that job n = ``ctx_buf_reset_seq[c]`` of carrier c read a state word
with a double-bit error. The next job of c in its own order, job n + 1 (modulo 256), must start from initial
state, so its descriptor carries flags.ctx_reset, whenever it is granted. The flag therefore depends only on
the carrier's job sequence, never on grant time.

Each lane holds one report. A report replaces the one held and takes effect before a grant in its own
cycle, so a report in the cycle that grants job n + 1 flags that job. The report is dropped at the grant of
job n + 1. A report is ignored when job n + 1 is among the last 128 jobs granted to c, that is when
(n + 1 - s) mod 256 is 128 or more, s being the number of jobs granted to c so far. The context store never
sends such a report, because a carrier is owned from its grant to its release, only the owning job reads
its state, and the next job of c is granted after the release.

Flag map
--------

The ovr bit of every written sample and the level of ``tuner_buf_los[c]`` in its cycle are recorded in two
maps of 16 blocks, each block covering 256 buffer indices (index bits [11:8]). Each block holds a flag and
the offset (index bits [7:0]) of the first flagged sample. Writing the sample at offset 0 of a block
restarts the block with that sample's bit; a later flagged sample sets the flag, and the offset only if the
flag was clear.

For a window from buffer index ws = (start + b) mod 4096 to we = (ws + T - 1) mod 4096, flag ovr (or los) is
set when one of these holds:

* a block from ws's block up to the block before we's block (modulo 16) is flagged;
* we's block is flagged and its first flagged offset is at most we mod 256.

The first block is taken whole, so flagged samples up to 255 before the window's start, of this segment or
of the previous one, also set the flag. Samples written after L never do, so the flags do not depend on
grant time.

Overflow
--------

The occupancy of a carrier is the number of written samples that are not free (0 to 4,096); it grows by one
for every written sample and falls when samples are freed (``engine_buf_done``, removal of a head record, a
close job). A taken sample is dropped when, with the occupancy at the start of its cycle:

* occupancy + 8 - (w mod 8) > 4096, so the rest of its word is not free; or
* it would start a segment and cannot reuse the last record, while four records are held.

A dropped sample closes the last record, sets the overflow flag of the next segment and is not written. A
run of consecutive dropped samples of a carrier is one overflow event: in the cycle after its first
dropped sample ``buf_regs_overflow[c]`` pulses and ``buf_regs_stat[c].dropped_jobs`` has grown by one.
Each event discards at least the job in which it falls, and every job complete before it still runs, so
overflow drops whole jobs.

STOP and the close job
----------------------

A falling ``regs_buf_cfg[c].enable`` (STOP) closes the last record and sets a close bit:

* with no record, a record of length 0 is added with the close bit;
* when the last record is the head record, already has the close bit or has a length of at least its T,
  the close bit is set on it;
* otherwise the last record is removed (it can give no job) and the close bit is set on the record before
  it. Two STOPs with no job between them so give one close job.

When the head record is removed in the same cycle, these rules apply to the records that remain.

When the job chain reaches the end of a record with the close bit, the close job is formed and offered. It
has no samples, and the engine only closes its frame and sends the held record. The grant of the close job
removes the record and frees samples as the removal of a head record does, so every written sample of the
carrier is freed when no record follows, including those of a record that STOP removed. The carrier then stays idle until the next
START, whose segment forms jobs after the close job was granted.

The engine also reports the end of a close job on ``engine_buf_done`` (with the descriptor's resume, 0).
The lane ignores that report, because no data job of the carrier is running when it arrives. The engine
releases the carrier only after the report, so the report always comes before the carrier's next grant and
can never be taken for the end of a data job. An assertion checks that every close job gets exactly one
report before the next grant of its carrier.

A data job that is running when STOP comes ends normally. Its report moves b and frees samples as for any
other job, the remaining jobs of the record run while they are complete, and then the close job follows.

Statistics
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - field
     - meaning
   * - ``dropped_jobs``
     - overflow events since reset or the last ``regs_buf_clear``, saturating at 2^32 - 1. A clear in the
       cycle of an overflow event wins
   * - ``high_water``
     - highest occupancy at the start of a cycle since reset (13 bits, 0 to 4,096), one cycle late. A
       clear restarts it from the occupancy at the start of its cycle

Reset
-----

Reset clears every record, index, occupancy, chain, counter and map flag, and the ready and valid outputs.
The SRAM and the word registers are not reset; the record bookkeeping never lets a read return a word that
was not written since reset.

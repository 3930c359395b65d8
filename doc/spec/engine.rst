Symbol engine
=============

nzc_engine is a five-stage pipeline that turns one carrier's buffered samples into T/2 samples, symbols,
LLRs and frame records, one job at a time. Two engines are instantiated. Stage 1 (nzc_mf) reads the
sample buffer and runs the matched filter and AGC, stage 2 (nzc_timing) interpolates at two samples a
symbol, stage 3 (nzc_eq) equalizes, stage 4 (nzc_carrier) recovers the carrier and stage 5 (nzc_frame)
synchronizes frames and writes LLRs and records to the DMA. This section covers the engine as a whole and
stages 1 and 2. The carrier and frame stages have sections of their own.

When NZC_HAS_EQ is 0 the output of nzc_timing feeds nzc_carrier directly, the EQ context bank port is
tied off, and nzc_carrier has no error logic for nzc_eq (Carrier stage, Error to the equalizer). The
equalizer delays the stream by ten cycles, so the later stages see the same spacing in both builds.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 36 8 56

   * - port
     - dir
     - meaning
   * - ``buf_engine_job_valid``, ``buf_engine_job``
     - in
     - job descriptor, taken into the one-entry job queue
   * - ``engine_sched_start``
     - out
     - pulse in slot cycle 0 of every job
   * - ``engine_sched_busy``
     - out
     - high in slot cycles 0 to 575
   * - ``engine_sched_release_valid``, ``engine_sched_release_carrier``
     - out
     - every stage has written the carrier's context back
   * - ``engine_buf_rd_valid``, ``engine_buf_rd``
     - out
     - buffer word read, at most one in four cycles
   * - ``buf_engine_rd_valid``, ``buf_engine_rd_data``
     - in
     - read data, three cycles after the read
   * - ``engine_buf_done_valid``, ``engine_buf_done``
     - out
     - resume index of the carrier's next job, once per job
   * - ``engine_ctx_req_valid[b]``, ``engine_ctx_req[b]``, ``ctx_engine_req_ready[b]``
     - out, out, in
     - context request on bank b (MF, TIMING, EQ, CARRIER, FRAME)
   * - ``ctx_engine_rsp_valid[b]``, ``ctx_engine_rsp[b]``
     - in
     - context read response, three cycles after acceptance
   * - ``engine_dma_valid``, ``engine_dma_out``
     - out
     - output entries of nzc_frame
   * - ``engine_regs_status_valid``, ``engine_regs_status``
     - out
     - per-job status of nzc_frame
   * - ``engine_regs_sat[src]``
     - out
     - values saturated this cycle, per source (MF, TIMING, EQ, CARRIER, FRAME; the others are 0)

Job slot
--------

The engine holds one queued job descriptor. A descriptor that arrives while one is queued is a protocol
error (the scheduler never does it). As soon as a descriptor is queued, stages 1 and 2 fetch its
configuration and state from the context store into a second register set (the prefetch, below). The job
starts in the first cycle in which a descriptor is queued, its prefetch is complete and the engine input
is not inside a slot. That cycle is slot cycle 0: ``engine_sched_start`` pulses and the queue is freed.
``engine_sched_busy`` is high for slot cycles 0 to 575. When the next job is queued and prefetched in time,
its slot cycle 0 follows slot cycle 575 at once, so a loaded engine runs one job every 576 cycles.

A close job (flags.close) takes a full slot like any other job, but it reads no samples and produces none.

Stage stream
------------

Stages pass an ``nzc_stage_t`` stream with a valid bit and an ``nzc_token_t`` sideband. Each job is one
token (tok = 1) followed by exactly 512 samples (tok = 0) in consecutive cycles. The sample with index k
(0 to 511) has sym = 1 when k is odd, so every symbol is a mid sample followed by its centre sample, and
last = 1 when k = 511. A close job is a token with last = 1 and no samples. The sideband is valid with
the token only.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - token field
     - value
   * - job
     - the job descriptor as received from the buffer
   * - modulation
     - bits [2:0] of MF configuration word 0 (the job-common word)
   * - fresh
     - flags.epoch or flags.ctx_reset
   * - ctx_lost
     - a double-bit error was reported on any MF or TIMING context read of this job
   * - timing_lock
     - the timing lock flag of the carrier's state as loaded (the decision at the end of the carrier's
       previous job), 0 for a fresh job

nzc_timing sends the token in slot cycle 10 and sample k in slot cycle 74 + k. With back-to-back jobs the
token therefore directly follows the last sample of the previous job, and every later stage sees 63 idle
cycles between a token and the first sample of its job, in which it swaps its own context. Later stages
keep this spacing: a stage may add latency, but it never moves a token closer to the samples that follow
it.

Timing lock is decided once a job (see Lock detector). A timing unlock event is a job that is not fresh
and whose token has timing_lock 0 while the carrier's previous job had timing_lock 1. nzc_frame keeps the
previous flag in its state and reports the event with the job's status.

Context swap
------------

Each stage saves the old carrier's state and loads the new carrier's configuration and state on its own
context bank. Stages 1 and 2 load ahead: their loads go into a second register set while the previous job
still runs, so the token can carry the modulation, ctx_lost and timing_lock from slot cycle 0 on. Their
saves follow the end of the job. The slot cycles below are those of the old job, whose slot ends in its
cycle 575.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - cycle
     - event
   * - 575
     - last interpolator position of the old job (output 511)
   * - 576
     - new slot cycle 0 if the next job is ready; MF pipeline and lead FIFO flushed, the new job's
       coefficients active
   * - 577
     - ``engine_buf_done`` of the old job; earliest history read of the new job
   * - 576 + 10
     - token of the new job at the output of nzc_timing
   * - 576 + 16
     - MF: AGC gain of the old job captured for saving; the prefetched AGC settings and gain become
       active
   * - 576 + 48
     - TIMING: loop state of the old job captured for saving; the prefetched TIMING set becomes active
   * - 576 + 64
     - first interpolator position of the new job

Captures happen at cycle 576 + 16 and 576 + 48 of the old job even when no new job follows. The rest of
the prefetched set becomes active in cycle 16 (MF) and 48 (TIMING) of the new slot, which is never
earlier. The lock decision of the old job is taken at cycle 576 + 16, before its capture. The state
writes are issued from the capture cycle on. A stage has saved a carrier when its last state write has
been accepted. The prefetch of the job queued next starts once the second register set has become active
and the saves are issued.

A fresh job reads no state and loads the initial state listed for each loop. After a double-bit error on
any of its state reads, a stage starts the job from its whole initial state, and a configuration word read
with a double-bit error is used as read. Both set ctx_lost in the token. A close job is prefetched like any
other, but neither stage writes state for it, and both count it as saved at the capture cycle.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - words per job
     - configuration loaded
     - state loaded
     - state saved
     - bank accesses
   * - MF
     - 8
     - 1 (0 when fresh)
     - 1 (0 for close)
     - 10
   * - TIMING
     - 2
     - 3 (0 when fresh)
     - 3 (0 for close)
     - 8

Reads are issued in word order, configuration before state, one a cycle while the bank is ready. On one bank
both engines together need at most 20 (MF) and 16 (TIMING) accesses per job slot. Even when both engines'
saves and prefetches fall into the same 64 cycles they take at most 20 bank cycles, so they fit the swap
window with a margin. The carrier and frame stages state their own counts.

Release
-------

The engine keeps, per carrier, one saved bit for each stage (MF, TIMING, EQ, CARRIER, FRAME). MF and TIMING
set theirs when their save completes, nzc_eq, nzc_carrier and nzc_frame through ``eq_engine_saved_valid``,
``carrier_engine_saved_valid`` and ``frame_engine_saved_valid`` with the carrier. The later stages may
report in any order. Without the equalizer its bit is not waited for. When the bits of every present stage
of a carrier are set, ``engine_sched_release_valid`` pulses with that carrier and the bits are cleared. If several carriers complete in one cycle, the lowest carrier index is released first, one a cycle.
A carrier is in at most one job of the engine between grant and release, so the bits of different jobs never
mix.

History read and lead
---------------------

The matched filter is causal (y[n] = sum over j = 0 to 40 of h[j] x[n - j]) and the cubic interpolator
between y[n] and y[n+1] uses y[n-1] to y[n+2]. A job that starts at resume index r therefore needs
y[r-1] onwards, which needs x[r-41] onwards. nzc_mf reads buffer words w0, w0 + 1, ... (modulo 512) of the
job's carrier, where w0 = ((r - 48) mod 4096) >> 3, so the first word holds sample r - 48 (H = 48). It
reads at most 138 words a job, which covers every sample up to r + 1048. The first read is issued in slot
cycle 1, or as soon as four cycles have passed since the previous read, and reads follow at most one in
four cycles while the input staging (three words) has room for the word and those in flight. Read data
is never refused.

The filter consumes the samples in index order, two a cycle when it runs, and computes every y[n] along
the way. Outputs y[n] with n < r - 1 are dropped. The lead FIFO receives y[r - 1 + i] for i = 0, 1, 2, ...
(i is the filtered-sample index of the job). It holds 32 samples. The filter pauses when the FIFO could not
take two more samples, and the buffer reads pause with it.

The interpolator's window for output k starts at i = n_k - r (sample y[n_k - 1], n_k below). Samples below
the window start of the current output are free. By slot cycle 64 the FIFO holds at least 21 samples, and
afterwards it never runs dry: over a job the interpolator advances by at most 1,040 filtered samples
(512 outputs at 2 x (1 + 2^-6) plus the fractional start), the filter makes two a cycle, and the 21 samples
of lead cover the difference plus the look-ahead. Unused lead samples are dropped at the job end, and the
next job filters them again from the buffer.

Matched filter
--------------

The filter has 41 taps h[0] to h[40] with h[j] = h[40 - j], set by 21 coefficients c[0] to c[20] in the MF
configuration (h[j] = c[j] for j <= 20). A filter shorter than 41 taps sets its outer coefficients to zero,
so the group delay is always 20 samples. Coefficients and samples are signed 16-bit, coefficients in Q1.15.
Both rails are filtered alike with the same coefficients.

.. code-block:: text

   acc[n]  = sum_{j=0}^{19} c[j] * (x[n-j] + x[n-40+j]) + c[20] * x[n-20]   (exact)
   m[n]    = sat16((acc[n] + 2^14) >>> 15)

``>>>`` is an arithmetic shift right, so the rounding adds one half and rounds toward minus infinity.
sat16 clamps to -32768 .. 32767.

AGC
---

The AGC multiplies each filtered sample by a gain g (UQ6.10, 16 bits unsigned) and measures the power of
the result. The job's gain at i = 0 is the loaded gain: the state word, or AGC_INIT_GAIN when the job is
fresh or the AGC is disabled.

.. code-block:: text

   z_i = sat16((m_i * g_i + 2^9) >>> 10)            (each rail, m_i = m[r-1+i])
   p_i = z_i.re^2 + z_i.im^2                         (unsigned, 32 bits)

The power is measured in blocks of 64 samples over the first 512 samples of the job, block b covering
i = 64b to 64b + 63 (b = 0 to 7). After block b:

.. code-block:: text

   mean = (sum of p_i over the block) >> 6           (unsigned, 32 bits)
   hi   = T + (T >> AGC_TOL_SHIFT)                    (33 bits)
   lo   = T - (T >> AGC_TOL_SHIFT)
   d    = max(g >> AGC_STEP_SHIFT, 1)
   g'   = max(g >> 1, 1)                if coarse and mean > T << 2     (34 bits)
          min(max(2 g, 1), 65535)       if coarse and mean < T >> 2
          max(g - d, 1)                 if mean > hi
          min(g + d, 65535)             if mean < lo
          g                             otherwise

T is AGC_TARGET, and the first rule that applies is taken. The new gain g' applies from sample i = 64b + 96
on, so the 32 samples after the block still use the old gain and block b + 1 is partly measured with it.
The state saved at the end of the job is the gain after block 7. With AGC_ENABLE = 0 the gain is
AGC_INIT_GAIN throughout, and that is what is saved.

coarse is 1 in a job that loads AGC_INIT_GAIN with the AGC enabled, that is a fresh job or one whose state
word is read with a double-bit error (Initial state). Such a job doubles or halves the gain while a block
lies more than 6 dB from the target, so a new carrier within 40 dB of the target level ends its first job
within 6 dB of it, and the fine steps close on the dead zone from there. The steps of 1/16 alone change
the gain by a factor of at most 1.62 a job, so a carrier that needs a gain of 6.4 from AGC_INIT_GAIN = 1.0
(TUNER_POWER about 35 at 50 Msym/s, k = 1) would reach the target only in its fifth job, and its first
block estimates and unique words would be taken far below the level the loops are set for. On a steady
signal a doubling lifts the power to at most 1.6 T, not T, because the block that asks for it can be
measured partly at the half gain before it, and a halving leaves at least 0.4 T. Jobs that load a saved
gain take the fine steps only, so a fade or a burst of noise on a carrier in track moves its gain by at
most 1/16 a block. ``dv/unit/mf:wide_level`` runs carriers from about 20 dB below the level that suits
their initial gain to far above it, with 20% of the state reads damaged. After every job that starts from
AGC_INIT_GAIN the saved gain must put the power of the job's last two blocks, computed from the buffer in
floating point, within 9 dB of the target, besides every output and saved gain equal to the C model.

A job whose flags carry loss of signal (flags.los) holds the gain. It runs with the loaded gain throughout,
no block changes it, and the loaded gain is saved. Measured on the noise of a fade, the gain would end about
ten times too high for a carrier at an Es/N0 of 20 dB, so the first jobs after the signal returns would
reach the loops saturated. The hold keeps the gain of the last job before the loss was reported.
``dv/unit/mf:los_hold`` flags 30% of the jobs that are neither fresh nor close, and each of them must
write back the gain its carrier wrote before.

Saturations of m and z are counted in ``engine_regs_sat[NZC_SAT_MF]``, per rail, for every sample written
to the lead FIFO. A lead sample that is filtered again by the next job is counted again.

Interpolator control
--------------------

The nominal step s (STEP, UQ2.30, 1.0 to 2.0) is the number of filtered samples per T/2 output. The limit
is lim = s >> 6 (2^-6 relative) in units of 2^-30. Output k of a job is interpolated at position
n_k + mu_k, where n_k is a filtered-sample index and mu_k (UQ0.30) is the fraction.

.. code-block:: text

   n_0 = r,  mu_0 = loaded mu
   sum_k   = mu_k + step_k                  (UQ2.30 plus UQ0.30, 32 bits)
   adv_k   = sum_k[31:30]                   (0 to 3)
   mu_k+1  = sum_k[29:0]
   n_k+1   = n_k + adv_k
   step_k  = s + v_k

v_k is the PI loop output in effect for output k (below). Because v stays within +-lim the step stays within
s (1 +- 2^-6), so adv_k is 0 only when s - lim < 1.0 and 3 only when s + lim > 2.0. At the end of the job
``engine_buf_done`` reports resume = (r + sum of adv_k over k = 0 to 511) mod 4096, and mu_512 is saved.
A close job reports resume = r.

Interpolator
------------

The interpolator is a cubic convolution (Catmull-Rom, a = -1/2) in Farrow form, so every coefficient is a
sum of shifted samples. With ym1 = y[n_k - 1], y0 = y[n_k], y1 = y[n_k + 1], y2 = y[n_k + 2] of one rail
and u = mu_k[29:14] (16 bits unsigned, truncated):

.. code-block:: text

   b1 = y1 - ym1                            (17 bits signed)
   b2 = 2 ym1 - 5 y0 + 4 y1 - y2            (20 bits)
   b3 = -ym1 + 3 y0 - 3 y1 + y2             (19 bits)
   p3 = (b3 * u + 2^15) >>> 16
   s2 = b2 + p3
   p2 = (s2 * u + 2^15) >>> 16
   s1 = b1 + p2
   p1 = (s1 * u + 2^15) >>> 16
   z_k = sat16(y0 + ((p1 + 1) >>> 1))

Every intermediate is exact in its width, so only the three rounded products and the final halving round.
A saturation of z_k counts in ``engine_regs_sat[NZC_SAT_TIMING]`` (per rail).

Gardner detector
----------------

Outputs with odd k are symbol centres, outputs with even k mid samples. At every centre output k the error
is formed from the previous centre cp (output k - 2, or the saved centre for k = 1), the mid sample
d = z_(k-1) and the centre c = z_k:

.. code-block:: text

   e_raw = (cp.re - c.re) * d.re + (cp.im - c.im) * d.im      (34 bits signed, exact)
   e     = sat16((e_raw + 2^15) >>> 16)

A saturation of e counts in ``engine_regs_sat[NZC_SAT_TIMING]``. A job has 256 errors, at k = 1, 3, ...,
511. The centre z_511 is saved as cp for the next job. A positive e means the samples are early.

PI loop
-------

KP and KI are unsigned 16-bit gains. The loop has two gain sets, chosen once a job by the lock flag L
that the job loads (Lock detector). A job that loads L = 0 uses the acquisition shifts sp = KP_SHIFT and
si = KI_SHIFT. A job that loads L = 1 uses the tracking shifts sp = KP_SHIFT + KP_TRACK and
si = KI_SHIFT + KI_TRACK, which can reach 38. For every error, in order:

.. code-block:: text

   tp = (e * KP) >>> sp                       (e * KP is 32 bits signed, exact)
   ti = (e * KI) >>> si
   I' = clamp(I + ti, -lim, lim)              (integrator, 32 bits signed)
   v' = clamp(I' + tp, -lim, lim)

The v' of the error at centre output k is first used by output k + 24: v_j is the v' of the latest error
with k <= j - 24, or the loaded v when there is none. This loop latency of 24 outputs is exact and holds
across the whole job because nzc_timing never stalls inside a job. Errors whose v' would first be used
after output 511 still update I and v, so the saved I and v include every error of the job. With
LOOP_ENABLE = 0 no error changes I or v.

When a job loads I and v they are clamped to +-lim of the job's own s, so an UPDATE of STEP never leaves the
loop outside its limit.

The tracking set narrows the loop from the first job after timing lock is gained, and the acquisition set
returns from the first job after it is lost. I and v carry over unchanged, so the change of gains moves
neither the step nor the phase. With KP_TRACK = KI_TRACK = 0 both sets are equal.

Lock detector
-------------

Over the 512 outputs of a job nzc_timing accumulates an estimate a_k of the magnitude of z_k. With x the
larger and y the smaller of abs(z_k.re) and abs(z_k.im):

.. code-block:: text

   a_k = x - (x >> 3) + (y >> 1)   when 4 y > x,  else a_k = x      (unsigned, 16 bits)
   S   = sum of a_k over all k                                       (unsigned, 26 bits)
   M   = sum of a_k over odd k  -  sum of a_k over even k            (signed, 27 bits)

a_k lies within -3.0% and +0.8% of the magnitude at every angle. The samples are not derotated at this
stage, so the metric must not depend on the carrier phase. The rail sum abs(re) + abs(im) is not
invariant: a QPSK loop on time would read M / S = 0.14 with the points on the diagonals and about 0 with
them on the axes.

At the end of the job the lock flag L becomes 1 when L = 0 and M > (S >> LOCK_SHIFT), and 0 when L = 1 and
M <= (S >> UNLOCK_SHIFT); otherwise it keeps its value. UNLOCK_SHIFT is normally larger than LOCK_SHIFT,
which gives the hysteresis. The new flag is saved and reaches the token of the carrier's next job.

Loop settings
-------------

The gains and thresholds are the software's choice. The slope of the Gardner detector is about
1.25 P / 2^16 per symbol of timing error for roll-off 0.2, where P is the mean power per rail at the symbol
centres (P is close to the AGC target times Es / (Es + N0) / 1.9). A job holds the step for two outputs per
error, so the loop gains per symbol, in symbols of timing, are

.. code-block:: text

   Kp = 2 KP D 2^-(30 + sp) / sps          Ki = 2 KI D 2^-(30 + si) / sps

with D the detector slope and sps the samples a symbol. Tracking shifts of KP_TRACK = n and
KI_TRACK = 2n divide the noise bandwidth by 2^n and keep the damping.

The table gives the recommended setting of every loop of the engine, one set per modulation, which
serves from 2 to 4 samples a symbol at every symbol rate. It is the default of the top-level testbench, the engine
testbench and the C-model chain programs, so every top-level run uses it unless its case names another
value and says why. The Loop settings sections of the carrier and equalizer stages refer to it. N is the
unique word length and Lp the pilot block length.

.. list-table:: Recommended loop settings
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - setting
     - BPSK
     - QPSK
     - OQPSK
     - 8PSK
   * - AGC_TARGET, AGC_STEP_SHIFT, AGC_TOL_SHIFT
     - 2^26, 4, 3
     - 2^26, 4, 3
     - 2^26, 4, 3
     - 2^26, 4, 3
   * - timing KP, KP_SHIFT, KP_TRACK
     - 16000, 0, 2
     - 16000, 0, 2
     - 16000, 0, 2
     - 16000, 0, 2
   * - timing KI, KI_SHIFT, KI_TRACK
     - 4, 0, 1
     - 4, 0, 1
     - 4, 0, 1
     - 4, 0, 1
   * - LOCK_SHIFT, UNLOCK_SHIFT
     - 5, 6
     - 5, 6
     - 5, 6
     - 5, 6
   * - carrier KP, KI, KF
     - 6, 13, 9
     - 6, 13, 9
     - 6, 13, 9
     - 6, 13, 9
   * - FLL_EN, BLK_EN, KB, BLK_MIN
     - 0, 1, 1, 48
     - 0, 1, 1, 48
     - 0, 1, 1, 48
     - 0, 1, 1, 48
   * - LOCK_ON, LOCK_OFF, DROP_THR, REF
     - 64, 16, 40, 8,000
     - 64, 16, 40, 8,000
     - 64, 16, 40, 8,000
     - 64, 16, 40, 8,000
   * - CMA_R2, MU_CMA, MU_DD
     - 0x05000000, 15, 16
     - 0x05000000, 15, 16
     - 0x05000000, 15, 16
     - 0x05000000, 15, 16
   * - DD_GATE, DD_ON, DD_OFF, LEAK
     - 2, 32, 16, 10
     - 2, 32, 16, 10
     - 2, 32, 16, 10
     - 2, 32, 16, 10
   * - SEARCH_THR, CHECK_THR, PILOT_THR
     - N - 8, N / 2, 3 Lp / 4
     - N - 8, N / 2, 3 Lp / 4
     - N - 8, N / 2, 3 Lp / 4
     - N - 8, N / 2, 3 Lp / 4
   * - MAX_MISS, EST_SHIFT
     - 3, 2
     - 3, 2
     - 3, 2
     - 3, 2
   * - LOCK_SNR
     - 0 dB
     - 4 dB
     - 12 dB
     - 9 dB
   * - AGC_INIT_GAIN, AGC_ENABLE
     - 1.0, 1
     - 1.0, 1
     - 1.0, 1
     - 1.0, 1
   * - PLL_EN, PILOT_EN, KPIL, NU_INIT
     - 1, 0, 0, 0
     - 1, 0, 0, 0
     - 1, 0, 0, 0
     - 1, 0, 0, 0
   * - CMA_EN, DD_EN, DIV_EN
     - 1, 1, 1
     - 1, 1, 1
     - 1, 1, 1
     - 1, 1, 1
   * - TAP_LIMIT, ERR_LIMIT
     - 2^24, 0xFFFFFFFF
     - 2^24, 0xFFFFFFFF
     - 2^24, 0xFFFFFFFF
     - 2^24, 0xFFFFFFFF
   * - LLR_FRAC
     - 2
     - 2
     - 2
     - 2

The timing loop of BPSK, QPSK and 8PSK has a noise bandwidth Bn T of 0.0018 and a damping of 2.7 while
acquiring and 0.00057 and 0.94 while tracking, at 2.25 samples a symbol and an Es/N0 of 6 dB. The damping
scales with 1 / sqrt(sps), so it lies between 0.7 and 1.0 in tracking from 2 to 4 samples a symbol. The
proportional gain alone holds the phase error of a symbol clock 100 ppm fast or slow below 0.05 of a
symbol while acquiring, and the integrator takes the offset over with a time constant Kp / Ki of 4,000
symbols, 2,000 while tracking. The set needs no split by samples a symbol. At exactly 2.0 and 4.0
samples a symbol, where the interpolator phase walks slowly through an integer, it holds timing and frame
lock on a symbol clock 100 ppm fast or slow (Verification, Loop settings and the drop metric).

The unusual values have these reasons:

* The acquisition set is damped to about 2.7 rather than 0.7, because I carries over into the tracking
  set. At 6 dB a loop damped to 0.7 still holds a noisy integrator when timing lock is gained two or three
  jobs after START, and the sampling phase walks off again. KI = 4 keeps that integrator quiet. 98 and
  96 of the 100 trials of the two cases of ``make acquisition`` lock with it. KI = 64 with KI_TRACK = 4
  locked 75 of the trials of top_acquire when it was last run.
* KP_TRACK = 2 with KI_TRACK = 1 narrows the tracking loop by about 3 and keeps its damping near 1. With
  the wider tracking set KP_TRACK = 1 and KI_TRACK = 0 the 8PSK carrier at a symbol error rate of 10^-2
  loses 0.30 dB against theory, and 0.18 dB with this one. Narrower gears (KP_TRACK = 3) lock 93 to 96 of
  the acquisition trials.
* LOCK_SHIFT = 5 lets timing lock be gained at an Es/N0 of 6 dB, where the lock metric of a QPSK loop on
  time is about 0.05 and often stays below S >> 4. At roll-off 0.25 and 20 dB M / S is about 0.13 on BPSK
  and 0.08 on QPSK and 8PSK, and at the Es/N0 of a symbol error rate of 10^-2 it is 0.06 on BPSK and QPSK
  and 0.075 on 8PSK. Against the exact magnitude the estimate moves M / S by at most 0.006 over the static
  carrier phase, on QPSK at 20 dB.
* OQPSK forms its timing error and lock metric in nzc_carrier from derotated samples (OQPSK below), whose
  gain differs from that of the Gardner detector. The same set still passed more quarter-step checks of
  the C-model chain than the slower sets tried for OQPSK (KP = 1000 or 4000 with KI = 16 and no tracking
  shifts) and about as many fade and phase-step checks, and every OQPSK run of the engine testbench.
* Every modulation takes the block frequency estimate instead of the FLL, because the angle-difference
  detector is too noisy at the Es/N0 of a symbol error rate of 10^-2 (Carrier stage, Loop settings). On
  OQPSK the angle-difference detectors are also biased before timing lock, while the block estimate
  takes the fourth-power angle, which does not depend on the timing (Carrier stage, OQPSK).
* LOCK_SNR of BPSK, QPSK and 8PSK lies about 4 dB below the Es/N0 of a symbol error rate of 10^-2
  (4.3, 8.2 and 13.6 dB). The SNR estimate of the frame stage is decision-directed and smoothed over
  about four jobs, so it still rises during the first frames after the carrier locks. A higher threshold
  flags those frames ACQUIRE and delays the first unflagged frame by a frame. Gaussian noise alone reads
  about -3 dB on BPSK and 2.4 dB on QPSK. The threshold does not flag a short fade of a strong carrier. A
  QPSK carrier at 20 dB reads about 19.5 dB and dips to about 13 dB in the job after a 48-symbol fade of
  20 dB, so a link that runs far above the Es/N0 of 10^-2 and needs such frames flagged sets LOCK_SNR
  higher. ``dv/top/load:drop_fade`` sets 14 dB for that reason, and ``dv/top/equalizer:echo`` because its
  equalized channel at 16 dB leaves a wrong symbol in many frames and its SNR estimate reads about 12 dB.
* OQPSK takes LOCK_SNR at 12 dB. An OQPSK carrier at 20 dB reads about 19.5 dB, and after a quarter step
  its estimate dips to 11 to 12 dB in the jobs whose frames may still hold wrong symbols, so 12 dB flags
  those frames ACQUIRE where 10 dB would not. An OQPSK carrier at the Es/N0 of a symbol error rate of
  10^-2 is not served by the engine (Verification, Loop settings and the drop metric), so a lower
  threshold gains nothing there.
* SEARCH_THR = N - 8 and CHECK_THR = N / 2 lock 98 and 96 of the 100 trials of the two cases of
  ``make acquisition`` at 6 dB.
* AGC_INIT_GAIN = 1.0 needs no setting from the carrier's level, because the coarse steps of the AGC
  bring a new carrier to the target within its first job (AGC). ``make acquisition`` runs its carrier at
  two levels for that reason, with TUNER_POWER about 300 and about 35 (gains of about 2.1 and 6.4).

A loop damped far below 0.5 rings at its natural period and can lose timing lock on a 100 ppm clock even
at high Es/N0. KP = 1000 and KI = 16 with zero shifts give a damping of about 0.1 on QPSK at the AGC target
of 2^26 and 2.25 samples a symbol.

OQPSK
-----

On OQPSK the Gardner error of non-derotated samples has zero mean, because the I and Q rails are half a
symbol apart and their contributions cancel. In builds with OQPSK (NZC_HAS_OQPSK = 1) nzc_carrier
therefore forms the timing error and the lock metric of OQPSK jobs from derotated samples, each rail at
its own instants, and returns them on ``carrier_timing_fb_valid`` and ``carrier_timing_fb`` (Carrier
stage, OQPSK). For an OQPSK job nzc_timing ignores its own detector, feeds the PI loop with these errors
in order of arrival, and replaces M of the lock detector by the sum of the metrics it has taken. Because
those metrics are sums of rail magnitudes, S of an OQPSK job is the sum of abs(z_k.re) + abs(z_k.im)
(17 bits) over all k.

The error of the symbol whose I centre is output k (k = 1, 3, ..., 485) arrives in slot cycle
74 + k + 16 without the equalizer and 74 + k + 26 with it (NZC_EQ_LATENCY = 10), and its v' is first
used by output k + 37 and k + 47 respectively, so the loop latency on OQPSK is 37 outputs without the
equalizer and 47 with it. The last error arrives in slot cycle 575 or 585, before nzc_timing sends the
next job's token (slot cycle 586) and before the lock decision. nzc_timing takes an error only when its
carrier is the carrier of the job that the loop holds, the job is an OQPSK job and the loop has not
captured it yet, and discards any other. In builds without OQPSK the port is idle and OQPSK jobs use
the Gardner detector of nzc_timing like QPSK.

The lock metric is weaker than the M of QPSK by the symbols that send none. With LOCK_SHIFT = 4 and
UNLOCK_SHIFT = 6 the unit tests ``oqpsk_sps4_slow`` and ``oqpsk_sps2_fast`` of nzc_timing hold timing
lock in every job at an Es/N0 of 14 dB, with the testbench standing in for nzc_carrier.

Initial state
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - loop
     - initial value (fresh job, or a double-bit error on a state read of the stage)
   * - AGC gain
     - AGC_INIT_GAIN
   * - mu, I, v
     - 0
   * - saved centre cp
     - 0 on both rails
   * - timing lock L
     - 0

Configuration words
-------------------

Bits not listed are reserved, written as zero and ignored.

.. list-table:: MF bank configuration
   :header-rows: 1
   :widths: 10 20 14 56

   * - word
     - field
     - bits
     - format and meaning
   * - 0
     - MODULATION
     - [2:0]
     - nzc_mod_e, common to all stages and sent in the token
   * - 1
     - AGC_TARGET
     - [31:0]
     - unsigned, target mean power p in LSB^2
   * - 1
     - AGC_INIT_GAIN
     - [47:32]
     - UQ6.10, initial gain, and the gain when the AGC is disabled
   * - 1
     - AGC_STEP_SHIFT
     - [51:48]
     - gain step g >> AGC_STEP_SHIFT (at least one LSB)
   * - 1
     - AGC_TOL_SHIFT
     - [55:52]
     - dead zone +-(T >> AGC_TOL_SHIFT) around the target
   * - 1
     - AGC_ENABLE
     - [56]
     - 1 runs the AGC loop
   * - 2 to 6
     - COEF
     - [16p+15:16p]
     - c[4(w-2) + p] for p = 0 to 3, Q1.15 signed
   * - 7
     - COEF
     - [15:0]
     - c[20], the centre tap

.. list-table:: TIMING bank configuration
   :header-rows: 1
   :widths: 10 20 14 56

   * - word
     - field
     - bits
     - format and meaning
   * - 0
     - STEP
     - [31:0]
     - UQ2.30, nominal filtered samples per T/2 output, 1.0 to 2.0
   * - 0
     - KP
     - [47:32]
     - unsigned proportional gain
   * - 0
     - KI
     - [63:48]
     - unsigned integral gain
   * - 1
     - KP_SHIFT
     - [4:0]
     - right shift of the proportional term
   * - 1
     - KI_SHIFT
     - [12:8]
     - right shift of the integral term
   * - 1
     - LOCK_SHIFT
     - [19:16]
     - lock threshold M > S >> LOCK_SHIFT
   * - 1
     - UNLOCK_SHIFT
     - [23:20]
     - unlock threshold M <= S >> UNLOCK_SHIFT
   * - 1
     - LOOP_ENABLE
     - [24]
     - 1 lets errors update the PI loop
   * - 1
     - KP_TRACK
     - [27:25]
     - added to KP_SHIFT in a job that loads L = 1
   * - 1
     - KI_TRACK
     - [30:28]
     - added to KI_SHIFT in a job that loads L = 1

State words
-----------

.. list-table::
   :header-rows: 1
   :widths: 14 10 20 14 42

   * - bank
     - word
     - field
     - bits
     - format
   * - MF
     - 0
     - gain
     - [15:0]
     - UQ6.10
   * - TIMING
     - 0
     - mu
     - [29:0]
     - UQ0.30
   * - TIMING
     - 0
     - L
     - [32]
     - lock flag
   * - TIMING
     - 1
     - I
     - [31:0]
     - signed, units of 2^-30
   * - TIMING
     - 1
     - v
     - [63:32]
     - signed, units of 2^-30
   * - TIMING
     - 2
     - cp
     - [31:0]
     - nzc_cplx_t (re in [31:16], im in [15:0])

Unused bits of a state word are written as zero.

Assertions
----------

The bound checkers of nzc_mf, nzc_timing and nzc_engine check: at most one buffer read in four cycles, read
data only where a read was issued, the lead FIFO never overflows and always holds the interpolator's
window, adv_k within 0 to 3 with 0 only when s - lim < 1.0 and 3 only when s + lim > 2.0, v within +-lim,
exactly 512 samples after every token of an ordinary job and none after a close token, token spacing of at
least 576 cycles, one ``engine_buf_done`` per job, context requests held stable until accepted, and a
release only for a carrier whose stages have all saved.

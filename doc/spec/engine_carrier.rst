Carrier stage
=============

nzc_carrier is stage 4 of the symbol engine. It removes the residual carrier from the T/2 stream of
nzc_timing (or nzc_eq) with a phase accumulator and a sine and cosine table, and closes two loops on the
derotated symbol centres: a frequency-locked loop that pulls in offsets of up to 5% of the symbol rate
during acquisition, and a second-order decision-directed phase-locked loop. The frequency-locked loop
has two detectors, an angle-difference detector at the symbol rate and a block estimator that averages
the phase difference as a vector over most of a job and is the one to use at low Es/N0. Ambiguity resolution and
cycle-slip correction come from nzc_frame, which measures the rotation of every unique word and pilot
block and returns it on a feedback path of fixed latency. Every sample of the stream is derotated and
passed on, so the stream format and spacing are the same at the output as at the input.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 40 8 52

   * - port
     - dir
     - meaning
   * - ``eq_carrier_valid``, ``eq_carrier_sample``, ``eq_carrier_token``
     - in
     - stage stream and token sideband (Symbol engine, Stage stream)
   * - ``carrier_frame_valid``, ``carrier_frame_sample``, ``carrier_frame_token``
     - out
     - the same stream, derotated, six cycles later
   * - ``frame_carrier_fb_valid``, ``frame_carrier_fb``
     - in
     - rotation measured by nzc_frame, tagged with its carrier
   * - ``carrier_ctx_req_valid``, ``carrier_ctx_req``, ``ctx_carrier_req_ready``
     - out, out, in
     - requests on the CARRIER bank
   * - ``ctx_carrier_rsp_valid``, ``ctx_carrier_rsp``
     - in
     - read responses, three cycles after acceptance
   * - ``carrier_engine_saved_valid``, ``carrier_engine_saved_carrier``
     - out
     - the carrier's state has been written back
   * - ``carrier_regs_sat``
     - out
     - values saturated this cycle

Stream and latency
------------------

Every beat at the input (token or sample) leaves the output exactly six cycles later with the same tok,
last and sym bits and the same token sideband. Sample data is replaced by the derotated sample, and a
token beat carries zero data. Positions p = 0 to 511 below are the sample indices of the job, so sym = 1
exactly at odd p (Symbol engine, Stage stream). Because the samples of a job arrive in consecutive cycles,
a latency in positions is also a latency in cycles.

Derotation
----------

The phase accumulator theta (32 bits, one turn is 2^32) gives the phase theta_p applied to position p.
The table index is rounded to 10 bits and a quarter-wave table gives sine and cosine:

.. code-block:: text

   idx   = (theta_p[31:22] + theta_p[21]) mod 1024
   S[j]  = round(32767 * sin(2 pi j / 1024)),  j = 0 .. 256     (generated table, 257 entries)
   sin(i): q = i[9:8], j = i[7:0]:  q=0: S[j]  q=1: S[256-j]  q=2: -S[j]  q=3: -S[256-j]
   cos(i) = sin((i + 256) mod 1024)
   c = cos(idx), s = sin(idx)
   z.re = sat16((y.re * c + y.im * s + 2^14) >>> 15)
   z.im = sat16((y.im * c - y.re * s + 2^14) >>> 15)

y is the input sample and z the output. ``>>>`` is an arithmetic shift right and sat16 clamps to
-32768 .. 32767. Every saturation of z.re or z.im counts one in ``carrier_regs_sat``.

Phase detector
--------------

At every symbol centre (odd p) the angle of z is measured by a vectoring CORDIC of eleven iterations. The
angle a is 16 bits, one turn is 2^16, and all arithmetic is exact in 19-bit signed x and y:

.. code-block:: text

   if z.re < 0:  x = -z.re, y = -z.im, a = 32768
   else:         x =  z.re, y =  z.im, a = 0
   for i = 0 .. 10:
     if y >= 0:  x' = x + (y >>> i), y' = y - (x >>> i), a' = a + T[i]
     else:       x' = x - (y >>> i), y' = y + (x >>> i), a' = a - T[i]
   phi = a mod 2^16
   T = 8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10      (round(2^16 atan(2^-i) / 2 pi))

The modulation (token) sets the order M = 2^m and the constellation offset off:

.. list-table::
   :header-rows: 1
   :widths: 30 10 10 50

   * - modulation
     - m
     - off
     - points
   * - BPSK
     - 1
     - 0
     - 0 and 180 degrees
   * - QPSK, OQPSK
     - 2
     - 8192
     - 45 + 90 k degrees
   * - 8PSK
     - 3
     - 0
     - 45 k degrees

The phase error e is the distance of phi from the nearest constellation point, and the frequency error fd
is the change of phi since the previous symbol centre with the modulation removed by a multiplication
by M (an angle-difference detector, so no arctangent of a ratio and no normalisation are needed):

.. code-block:: text

   rho = (phi - off) mod 2^16
   e   = ((rho + 2^(15-m)) mod 2^(16-m)) - 2^(15-m)                 (signed, |e| <= 2^(15-m))
   fd  = prev_valid ? sext16(((phi - phi_prev) << m) mod 2^16) >>> m : 0
   phi_prev = phi, prev_valid = 1

phi_prev and prev_valid are part of the state, so fd is formed across job boundaries. fd is the residual
rotation per symbol in units of 2^-16 turn and covers +-2^(15-m), that is +-12.5% of the symbol rate for
QPSK, +-25% for BPSK and +-6.25% for 8PSK.

Lock detector
-------------

A score L (0 to 255) and a lock flag follow every symbol centre, in this order:

.. code-block:: text

   good = |e| < 2^(14-m)                                   (inside half of the decision sector)
   L'   = good ? min(L + 1, 255) : max(L - 2, 0)
   lock' = lock ? (L' >= LOCK_OFF) : (L' >= LOCK_ON)

Loop filter
-----------

For every symbol centre, with lock as it stood before the symbol's own update:

.. code-block:: text

   dP = PLL_EN ? (sext32(e) << 16) >>> KP : 0
   dI = PLL_EN ? (sext32(e) << 16) >>> KI : 0
   dF = (FLL_EN and not lock) ? (sext32(fd) << 16) >>> KF : 0
   nu' = sat32(nu + dI + dF)                               (34-bit sum, clamped to 32 bits signed)

nu is the frequency in units of 2^-32 turn per T/2 sample. A clamp of nu counts one in
``carrier_regs_sat``. The FLL therefore runs until the lock detector declares lock and resumes when the
lock is lost, and the PLL runs throughout.

Block frequency estimate
------------------------

The angle average that the loop filter forms from fd loses its gain at low Es/N0, because fd wraps
at +-2^(15-m). The block estimator instead sums unit vectors of the modulation-removed phase
difference over the symbol centres i = 0 to 239 of the job (positions p = 2 i + 1 up to 479) and takes
the angle of the sum once. A gear g (0 to 4, part of the state) sets the lag L = 2^s with
s = max(g - 1, 0), so gears 0 to 4 use lags of 1, 1, 2, 4 and 8 symbols. phi_i is the angle of symbol
centre i of the job (Phase detector).

.. code-block:: text

   SR = SI = 0 at the start of the job                        (24 bits signed each)
   for every symbol centre i with L <= i <= 239:
     d   = ((phi_i - phi_(i-L)) << m) mod 2^16
     k   = (d[15:6] + d[5]) mod 1024
     SR += cos(k),  SI += sin(k)                               (table of Derotation)
   after symbol centre 239:
     xr = SR >>> 8,  xi = SI >>> 8                             (16 bits signed)
     if BLK_EN and not lock and (xr, xi) != (0, 0):
       a    = angle of (xr, xi) by the CORDIC of Phase detector, read as signed 16 bits
       dB   = (sext32(a) << 16) >>> (m + s + KB)
       used = 1

lock is the flag as it stood before the update of symbol centre 239. Both phi_i and phi_(i-L) belong
to the job, so the estimator holds nothing across jobs except g. dB is the residual rotation per
symbol divided by M and L, so KB = 1 moves nu by the whole residual and KB = 2 by half of it. The lag
L covers a residual of +-1 / (2 M L) of the symbol rate, 12.5% for QPSK at lag 1 and 1.6% at lag 8.
When the job is captured the gear becomes g + 1 if used is 1 and g < 4, and keeps its value otherwise.
A loss of lock does not return the gear to 0. A gear above 4 read from the state is taken as 4.

Loop latency
------------

The corrections from the symbol centre at position n land 22 positions later. With dP_q the sum of the
dP of the symbol centres with n + 22 = q, dN_q the sum of their dI + dF (applied one symbol at a time
with the clamp), and R_q the feedback rotations that land at q (next section):

.. code-block:: text

   theta_(q)  = theta_(q-1) + nu_(q-1) + dP_q + R_q        (mod 2^32)
   nu_(q)     = sat32(nu_(q-1) + dN_q)
   theta_0, nu_0 = the loaded state

The proportional term and the feedback therefore reach the phase of position n + 22 and n + 17, and the
frequency term first changes the increment from position n + 22 to n + 23. The block term dB is one
more item of dN_516 (37 positions after symbol centre 239 at position 479). Symbol terms land only at
odd positions, so dB is the only item at 516. Corrections whose landing
position lies beyond 511 are not lost. After the job the saved state is

.. code-block:: text

   theta_save = theta_511 + nu_511 + (all dP and R landing at q >= 512)
   nu_save    = nu_511 with every dN landing at q >= 512 applied in order, each clamped

so theta_save is the phase of the carrier's next sample and every symbol of the job is included.

Feedback from nzc_frame
-----------------------

``frame_carrier_fb`` carries the carrier, rotate = 1 and a rotation r of 0 to 7 units of 45 degrees, r
meaning that nzc_frame saw the known symbols turned by +45 r degrees. nzc_frame sends it for the unique word
or pilot check whose last symbol is at position n, with ``frame_carrier_fb_valid`` high in the cycle in
which position n + 14 enters nzc_carrier. The carrier adds

.. code-block:: text

   R = r << 29

to theta so that it lands at position n + 17 (the feedback latency is fixed at 17 positions). nzc_frame
itself turns the symbols at positions n + 1 to n + 16 by -45 r degrees, so the correction takes effect
at the next symbol after the check without a gap or an overlap. For BPSK, QPSK and OQPSK r is always even.

A feedback pulse whose carrier is not the carrier whose state the stage holds is ignored and is an
assertion failure. Because the last possible feedback of a job (from a check at position 511) lands at
position 528, before the capture below, a correction found at the end of a job is always saved with the
carrier it belongs to and never reaches the next carrier.

Context swap
------------

The stage captures the state of a job 23 cycles after the job's last sample entered the stage, when every
loop correction and feedback of the job has landed. The captured words are written back from a save
register, so the loads of the next job can start at once, and the write-back follows them.
``carrier_engine_saved_valid`` pulses with the carrier in the cycle after its last state write is
accepted. A close job loads and saves nothing and reports saved 24 cycles after its token, or once the
write-back of the previous job has finished.

Loads are issued one a cycle while the bank is ready, in this order: configuration words 0 and 1, then
state words 0 and 1 (none when the job is fresh). They are issued from the capture cycle of the previous
job on, or at the token when the stage is idle. A fresh job, and a state word read with a double-bit
error, take the initial state below. A configuration word with a double-bit error is used as read.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - words per job
     - configuration loaded
     - state loaded
     - state saved
     - bank accesses
   * - CARRIER
     - 2
     - 2 (0 when fresh)
     - 2 (0 for close)
     - 6

With back-to-back jobs the capture falls in cycle 22 of the 63 idle cycles in front of the first sample,
and the two engines together need 12 bank slots, so the loads finish before cycle 40 even when the other
engine takes every conflict.

.. list-table:: Initial state
   :header-rows: 1
   :widths: 40 60

   * - field
     - value
   * - theta, phi_prev, prev_valid, L, lock, gear
     - 0
   * - nu
     - NU_INIT

Configuration words
-------------------

Bits not listed are reserved, written as zero and ignored.

.. list-table:: CARRIER bank configuration
   :header-rows: 1
   :widths: 10 18 14 58

   * - word
     - field
     - bits
     - format and meaning
   * - 0
     - KP
     - [4:0]
     - right shift of the proportional term, 0 to 31
   * - 0
     - KI
     - [12:8]
     - right shift of the integral term
   * - 0
     - KF
     - [20:16]
     - right shift of the FLL term
   * - 0
     - PLL_EN
     - [24]
     - 1 lets e update theta and nu
   * - 0
     - FLL_EN
     - [25]
     - 1 lets fd update nu while the loop is not locked
   * - 0
     - BLK_EN
     - [26]
     - 1 lets the block estimate update nu while the loop is not locked
   * - 0
     - KB
     - [52:48]
     - right shift of the block term, 1 for a whole correction
   * - 0
     - LOCK_ON
     - [39:32]
     - score at which lock is declared
   * - 0
     - LOCK_OFF
     - [47:40]
     - score below which lock is lost, normally below LOCK_ON
   * - 1
     - NU_INIT
     - [31:0]
     - signed, initial frequency in 2^-32 turn per T/2 sample

State words
-----------

.. list-table::
   :header-rows: 1
   :widths: 10 20 14 56

   * - word
     - field
     - bits
     - format
   * - 0
     - theta
     - [31:0]
     - unsigned, 2^-32 turn
   * - 0
     - nu
     - [63:32]
     - signed, 2^-32 turn per T/2 sample
   * - 1
     - phi_prev
     - [15:0]
     - unsigned, 2^-16 turn
   * - 1
     - prev_valid
     - [16]
     - phi_prev holds a symbol
   * - 1
     - L
     - [31:24]
     - lock score
   * - 1
     - lock
     - [32]
     - lock flag
   * - 1
     - gear
     - [35:33]
     - gear of the block estimate, 0 to 4

Unused bits of a state word are written as zero.

Loop settings
-------------

The loop gains are the software's choice. With KP = 6, KI = 13, KF = 9, LOCK_ON = 64 and LOCK_OFF = 16
the unit tests lock QPSK with an offset of 1% of the symbol rate and of +-5% at an Es/N0 of 10 dB, BPSK
with 5% at 8 dB and 8PSK with 5% at 16 dB, each within 3,072 symbols, with the frequency within 0.2% of
the symbol rate of the offset. At 6 dB the angle-difference detector is too noisy for these gains.

With KP = 6, KI = 13, FLL_EN = 0, BLK_EN = 1 and KB = 1 a new QPSK carrier at an Es/N0 of 6 dB reaches
frame lock (synchronizer state LOCK) within 4,096 symbols in the trials below. Each trial runs the C
models of this stage and of nzc_frame from a fresh job, on T/2 samples at exact symbol timing with a
random channel phase and an offset of exactly +5% or -5% (alternating by seed), a unique word of 64
symbols, a payload of 1,024 symbols, no pilots, SEARCH_THR 52 and CHECK_THR 40. The matched filter,
AGC and timing loop are not in the trials. The unit tests ``block_*`` of nzc_carrier show that the RTL
matches the C model bit for bit with the block estimator on, but they do not measure the rate.

These trials ran on unit copies of the carrier and frame models, and their program is no longer in the
tree. ``make acquisition`` now runs the same requirement through the whole chain of the block's C model
(ingest, tuner, buffer, matched filter, timing loop, carrier stage and nzc_frame), and its result is given
in the verification section.

.. list-table::
   :header-rows: 1
   :widths: 40 16 44

   * - trials
     - frame lock
     - misses (seed, offset)
   * - 6 dB, +-5%, seeds 1 to 100
     - 97 of 100
     - 21 (+5%), 52 (-5%), 94 (-5%)
   * - 6 dB, +-5%, seeds 101 to 200
     - 95 of 100
     - 116 (-5%), 162 (-5%), 171 (+5%), 186 (-5%), 199 (+5%)
   * - 6 dB, +-1%, seeds 1 to 100
     - 97 of 100
     - 21, 52, 94 (the same noise as at 5%)
   * - 8 dB, +-5%, seeds 1 to 100
     - 100 of 100
     - none
   * - 6 dB, +-5%, FLL_EN = 1, KF = 9, BLK_EN = 0
     - 43 of 100
     - 57

The mean time to frame lock at 6 dB and 5% is about 2,350 symbols and the longest about 3,600. The
first three gears take 768 symbols, and the synchronizer needs up to two frames after the carrier is
tracked. At 6 dB the lock score rarely reaches LOCK_ON, because a symbol counts as good only with
probability of about 0.7 and a bad symbol costs two. The lock flag therefore stays 0 and the block
estimate keeps running at gear 4 and adds frequency jitter of about 0.2% of the symbol rate, which the
PLL absorbs. A miss is a trial in which one early block estimate is far enough off that the next,
narrower lag cannot correct it, and the frequency then stays wrong. With 192 of 200 trials the target
of 95 in 100 is met only narrowly.

OQPSK
-----

On OQPSK the Q rail is delayed by half a symbol. After derotation the stage must realign the rails
(the Q value of position p + 1 is paired with the I value of position p) before the phase detector and
before the output, and it must form the OQPSK timing error for nzc_timing from derotated samples,
because the Gardner detector of nzc_timing sees zero mean error on raw OQPSK (Symbol engine, OQPSK). The
error is the I-rail Gardner error minus the Q-rail Gardner error in the format of e of nzc_timing and
returns on ``carrier_timing_err_valid`` and ``carrier_timing_err``. The realignment and the timing error
are not built yet, and nzc_carrier has no timing error port. Until they are, an OQPSK job is processed
exactly as a QPSK job on the centre samples, which does not demodulate OQPSK.

Pilot-aided phase estimation
----------------------------

Pilot blocks are checked in nzc_frame like the unique word, and a rotation found at a pilot block returns
on the feedback path above. The PLL itself is decision-directed on every symbol, pilots and unique word
included. A unique-word or pilot symbol on the real axis pulls a QPSK decision to the nearer diagonal,
which adds jitter but no bias.

Assertions
----------

The bound checker ``nzc_carrier_sva`` checks: exactly six cycles from every input beat to its output beat
with the same control bits, context requests held stable until accepted, writes to state words 0 and 1
only, no sample while a load is outstanding, feedback only for the carrier held and only before its
capture, no capture while the previous write-back is unfinished, a saved report only for a carrier
whose job ended in the stage and has not been reported yet, and no block term in a cycle that
carries a symbol's loop increment.

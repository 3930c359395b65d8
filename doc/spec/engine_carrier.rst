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
     - the same stream, derotated, seven cycles later
   * - ``frame_carrier_fb_valid``, ``frame_carrier_fb``
     - in
     - rotation, pilot phase and next known span from nzc_frame, tagged with its carrier
   * - ``carrier_timing_fb_valid``, ``carrier_timing_fb``
     - out
     - OQPSK timing error and lock metric for nzc_timing, tagged with the carrier (OQPSK builds)
   * - ``carrier_eq_err_valid``, ``carrier_eq_err``
     - out
     - decision-directed error for nzc_eq, twelve cycles after its sample entered (builds with the
       equalizer only)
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

Structure
---------

nzc_carrier holds the stage's submodules, the output register (stage 7) and the saturation count. Each
submodule sits in a file of its own under rtl/engine.

.. list-table::
   :header-rows: 1
   :widths: 28 14 58

   * - module
     - stages
     - contents
   * - ``nzc_carrier_rotate``
     - 1 to 6
     - control delay line, table index, sine and cosine (``nzc_carrier_sincos``), products, rounding and
       saturation of the derotated sample
   * - ``nzc_carrier_oqpsk``
     - 6 to 18
     - OQPSK rail realignment, rail swap, detector vector and timing error (OQPSK builds)
   * - ``nzc_carrier_quad``
     - 6 to 18
     - fourth power of the derotated samples, window sums, normalization and their angle (OQPSK builds)
   * - ``nzc_carrier_dd``
     - 3 to 12
     - decision-directed error to nzc_eq (builds with the equalizer)
   * - ``nzc_carrier_cordic``
     - 7 to 18
     - angle of the symbol centre
   * - ``nzc_carrier_loop``
     - 19 to 21
     - phase and frequency detectors, lock detector, frequency hold, loop filter, feedback from nzc_frame,
       phase and frequency accumulators, configuration registers
   * - ``nzc_carrier_freq``
     - 19 onwards
     - block frequency estimate and its gear
   * - ``nzc_carrier_drop``
     - 19 and 20
     - short-window lock metric and the carrier_drop event
   * - ``nzc_carrier_slip``
     - 20 to 23
     - movement of the loop phase and the carrier_slip event (OQPSK builds)
   * - ``nzc_carrier_known``
     - input
     - countdown to the next known span announced by nzc_frame, and framed (Frequency hold)
   * - ``nzc_carrier_job``
     - none
     - job capture, close jobs (``nzc_engine_close``, shared with nzc_eq), context loads and saves, and
       the saved report

Stream and latency
------------------

Every beat at the input (token or sample) leaves the output exactly seven cycles later with the same tok,
last and sym bits and the same token sideband. Sample data is replaced by the derotated sample (on
OQPSK by the realigned pairing of the OQPSK section), the event bits pass through with carrier_drop
and carrier_slip added (Carrier drop, Cycle slips), and a token beat carries zero data. Positions p = 0
to 511 below are the sample indices of the job, so sym = 1 exactly at odd p (Symbol engine, Stage
stream). Because the samples of a job arrive in consecutive cycles, a latency in positions is also a
latency in cycles.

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

A score L (0 to 255) and a lock flag follow every payload symbol centre, in this order:

.. code-block:: text

   good = |e| < 2^(14-m)                                   (inside half of the decision sector)
   L'   = good ? min(L + 1, 255) : max(L - 2, 0)
   lock' = lock ? (L' >= LOCK_OFF) : (L' >= LOCK_ON)

At a known symbol centre (Known symbols) of a job that is not OQPSK, L and lock keep their values.

Loop filter
-----------

For every symbol centre, with lock as it stood before the symbol's own update:

.. code-block:: text

   dP = PLL_EN and (not known or OQPSK) ? (sext32(e) << 16) >>> KP : 0
   dI = PLL_EN and (not known or OQPSK) ? (sext32(e) << 16) >>> KI : 0
   dF = (FLL_EN and not lock and not held) ? (sext32(fd) << 16) >>> KF : 0
   nu' = sat32(nu + dI + dF)                               (34-bit sum, clamped to 32 bits signed)

nu is the frequency in units of 2^-32 turn per T/2 sample, known is the flag of the symbol centre
(Known symbols), held is the frequency hold as it stood before the symbol's own update (Frequency hold)
and OQPSK is 1 in an OQPSK job. A clamp of nu counts one in ``carrier_regs_sat``. The FLL therefore runs
until the lock detector declares lock and resumes when the lock is lost, unless an OQPSK carrier was
locked while nzc_frame held its frame position, and the PLL runs on every payload symbol.

Block frequency estimate
------------------------

The angle average that the loop filter forms from fd loses its gain at low Es/N0, because fd wraps
at +-2^(15-m). The block estimator instead sums unit vectors of the modulation-removed phase
difference over the symbol centres i = 0 to 239 of the job (positions p = 2 i + 1 up to 479) and takes
the angle of the sum once. A gear g (0 to 7, part of the state) sets the lag L = 2^s with
s = min(g, 3) and an extra shift h = 1 at gears 4 to 7 (0 otherwise), so gears 0 to 3 use lags of 1,
2, 4 and 8 symbols, and the settled gears 4 to 7 use the lag of 8 symbols at half the correction of
gear 3. The angle phi_i of symbol centre i, the shift c that removes the modulation from the difference
and the first term F depend on the modulation:

.. list-table::
   :header-rows: 1
   :widths: 30 46 8 8 8

   * - modulation
     - phi_i
     - c
     - F
     - m
   * - BPSK, QPSK, 8PSK
     - angle of symbol centre i (Phase detector)
     - m
     - 0
     - 1, 2, 3
   * - OQPSK
     - fourth-power angle psi_(i-4) (OQPSK, Fourth-power angle)
     - 0
     - 5
     - 2

.. code-block:: text

   SR = SI = 0 at the start of the job                        (24 bits signed each)
   for every symbol centre i with L + F <= i <= 239:
     d   = ((phi_i - phi_(i-L)) << c) mod 2^16
     k   = (d[15:6] + d[5]) mod 1024
     SR += cos(k),  SI += sin(k)                               (table of Derotation)
   after symbol centre 239:
     xr = SR >>> 8,  xi = SI >>> 8                             (16 bits signed)
     P   = xr^2 + xi^2                                         (32 bits unsigned)
     Pmin = timing_lock ? BLK_MIN << 16 : BLK_MIN << 18
     if BLK_EN and not fresh and not lock and not held and (xr, xi) != (0, 0) and P >= Pmin:
       a    = angle of (xr, xi) by the CORDIC of Phase detector, read as signed 16 bits
       dB   = (sext32(a) << 16) >>> (m + s + h + KB)
       used = 1

lock and held are the flags as they stood before the update of symbol centre 239, timing_lock is the flag of the
job's token and fresh is the token's fresh bit. Both phi_i and phi_(i-L) belong to the job, so the
estimator holds nothing across jobs except g and the timing flag below. dB is the residual rotation
per symbol divided by M and L, so KB = 1 moves nu by the whole residual and KB = 2 by half of it. The
lag L covers a residual of +-1 / (2 M L) of the symbol rate, 12.5% for QPSK at lag 1 and 1.6% at
lag 8. When the job is captured, with lock and framed (Frequency hold) as they are saved, the gear
and nu change by the first rule that applies:

.. code-block:: text

   g >= 4 and (lock or framed):   g' = 4
   used and g = 7:                g' = 0,  nu' = NU_INIT
   used:                          g' = g + 1
   otherwise:                     g' = g

The settled gears therefore count the estimates that found the carrier neither locked nor framed, and
the fourth such estimate in a row starts the estimate again from NU_INIT at gear 0. A wrong estimate
at a short lag, from the noise of a carrier at 6 dB or while the equalizer of a new carrier still
settles, can leave nu a multiple of 1 / (M L) of the symbol rate from the carrier for a longer lag L.
The estimates at that lag and every longer one then read zero, and the lock flag never rises. The
restart returns nu to NU_INIT, so the lag of 1 symbol sees the carrier within its range of +-1 / (2 M)
again, which a false nu does not ensure. A carrier at 6 dB, whose lock flag seldom rises, is kept from
the restart by its frame position once nzc_frame has found a unique word.

P measures how well the phase differences agree. With symbol centres on time, a QPSK carrier at an
Es/N0 of 6 dB gives a mean resultant of about 0.13 of a full sum, that is P of about 240 x 2^16.
Symbol centres taken between symbols give almost no agreement at that Es/N0, and a sum of 240 unit
vectors of random angle has P of 60 x 2^16 on average, exponentially distributed. Such a sum passes
BLK_MIN << 18 with a probability of exp(-4 BLK_MIN / 60), 4% at BLK_MIN = 48, so an estimate from
samples off time rarely moves nu. Without the check the estimate of a noise-like sum is a random
angle, and the lags of the higher gears then settle on a frequency a multiple of 1 / (M L) away from
the carrier. BLK_MIN = 0 applies every estimate.

The first job of a carrier (fresh) applies no block term, because the AGC gain and the timing loop
still settle during it. The gear restarts at 0 in a job whose token has timing_lock = 0 while the
carrier's previous job had timing_lock = 1, that is after every loss of timing lock, because the
sampling may have slipped and a narrow lag could alias the new residual. The timing flag of the job is
saved in state word 1 for that comparison. An OQPSK job keeps its gear, because its fourth-power angle
does not depend on the sampling phase. A loss of the carrier lock does not return the gear to 0.

Loss of signal holds the block estimate. A job whose token carries the LOS flag applies no block term,
and so does a job of a carrier that is recovering from a loss of signal when any of its samples enters
the stage with eq_div or eq_acq set (Frame stage, Stage events). After such a job the gear is 0. The
recover bit of state word 1 is set by a job flagged LOS and cleared by the first job that ends with the
lock flag set:

.. code-block:: text

   hold     = LOS or (recover and eq)      (eq: a sample of the job carries eq_div or eq_acq)
   hold:      no block term, g' = 0        (in place of the rule above)
   recover' = (recover or LOS) and not lock               (lock at the end of the job)

The rule covers a fade on an 8PSK carrier with the recommended setting below. With timing lock the power
check passes BLK_MIN << 16, which a sum of noise reaches in about 45% of jobs at BLK_MIN = 48, so an
estimate taken during the fade can move nu by several percent of the symbol rate and raise the gear. When
the signal returns, the equalizer has diverged on the noise and reacquires with CMA for several jobs. In
that time the block sums of the C model of the whole chain had the power of a clean signal but read
residuals of about 1% that the carrier did not have, while in the build without the equalizer the same
sums read the true residual. Estimates taken on the way up the gears then left nu a multiple of 1 / (M L)
from the carrier, where the estimate at lag 8 reads zero and the lock flag never rises. Without the hold,
nu settled in ``dv/top/equalizer:8psk_fade_block`` at -0.56% of the symbol rate against an offset of 1%.
Holding nu in the jobs flagged LOS alone was not enough, because the estimates during the reacquisition
did the same. The carrier frequency does not change over a fade, so the nu held from before it is right
after it, and the PLL locks once the equalizer output is clean. A carrier that has not lost its signal
never holds, so acquisition is unchanged.

Run by hand on the C model of the whole chain, on seeds 28 to 35 of that case with the carrier started at
stream beats 1,908 and 2,811, the carrier locked again in all 16 trials, 31 to 38 jobs after its start
against the return of the signal in job 26, and without the hold in 7. The unit test ``los_8psk_block``
(``make test``) turns the signal off for six jobs flagged LOS of an 8PSK carrier at 24 dB, then marks
four jobs eq_acq while the stimulus runs 1% of the symbol rate slower, and requires lock within four jobs
after them, with nu within 0.2% of the offset and every output and saved word equal to the C model.
Without the hold it does not lock again. Through the top level, ``dv/top/equalizer:8psk_fade_block``
(``make test``) regains frame lock 3,920 symbols after the signal returns (limit 4,096), with one frame
lost and no unflagged frame carrying wrong data.

Run by hand on the C model of the whole chain over 150,000 cycles, 360 trials of the case of ``make
acquisition`` (seeds 1 to 40, START at nine beats from 300 to 3,900) restarted the estimate of 13
carriers, and all of them ended with frame lock. Without the restart 6 of them stayed 3.1% to 12.5% of
the symbol rate from their offset without frame lock to the end.

A restart can fall within the first 4,096 symbols of a new carrier, in its jobs 9 to 16, when the
estimates of its jobs 2 to 9 or later ones raise the gears through 0 to 7 and the settled gears see
neither lock nor a frame position. Such a carrier misses frame lock within that limit whether or not it
restarts, because its nu has settled on a false frequency (Verification, New carrier below the AGC
target).

The unit tests ``alias_qpsk_block``, ``alias_8psk_block`` and ``alias_bpsk_block`` (``make test``)
start a carrier at 1% offset and move its stimulus 6.25%, 3.125% and 25% of the symbol rate higher in
the second and third job, in place of the turning output of a settling equalizer. The estimates taken
then leave nu 12.5%, 6.25% and 25% from the offset. The estimate restarts at the end of job 10, and the
tests require lock within 12 jobs after the move and nu within 0.2% of the offset at the end, with
every output and saved word equal to the C model. Through the top level, ``dv/top/system:qpsk_alias``
and ``block_frequency_new_carrier`` (``make test``) start a QPSK carrier at 22.5 Msym/s (k = 2) with an
offset of 1%, +69 ppm and 20 dB beside two and one other QPSK carriers, at 616 and 424 rms per
rail, far below the level at which the initial AGC gain of 1.0 meets the target. Their estimates
settle 6.25% of the symbol rate from the offset while timing is unlocked, and after the restart the
carriers write 4 and 2 error-free frames.

Loop latency
------------

The corrections from the symbol centre at position n land 22 positions later. With dP_q the sum of the
dP of the symbol centres with n + 22 = q, dN_q the sum of their dI + dF (applied one symbol at a time
with the clamp), T_q the quarter turn of an OQPSK symbol centre with n + 22 = q (OQPSK, Quarter turns)
and R_q the feedback rotations that land at q (next section):

.. code-block:: text

   theta_(q)  = theta_(q-1) + nu_(q-1) + dP_q + T_q + R_q  (mod 2^32)
   nu_(q)     = sat32(nu_(q-1) + dN_q)
   theta_0, nu_0 = the loaded state

The proportional term and the feedback therefore reach the phase of position n + 22 and n + 17, and the
frequency term first changes the increment from position n + 22 to n + 23. The block term dB is one
more item of dN_516 (37 positions after symbol centre 239 at position 479). Symbol terms land only at
odd positions, so dB is the only item at 516. Corrections whose landing
position lies beyond 511 are not lost. After the job the saved state is

.. code-block:: text

   theta_save = theta_511 + nu_511 + (all dP, T and R landing at q >= 512)
   nu_save    = nu_511 with every dN landing at q >= 512 applied in order, each clamped

so theta_save is the phase of the carrier's next sample and every symbol of the job is included.

Feedback from nzc_frame
-----------------------

``frame_carrier_fb`` carries the carrier, rotate, a rotation r of 0 to 7 units of 45 degrees, pilot,
phase, gap and span. nzc_frame sends it for the unique word or pilot check whose last symbol is at
position n,
with ``frame_carrier_fb_valid`` high in the cycle in which position n + 15 enters nzc_carrier. r means
that nzc_frame saw the known symbols turned by +45 r degrees, and rotate is 1 when r is not 0 (r is
taken as 0 when rotate is 0). For every pilot block nzc_frame sends the pulse with pilot = 1, even
when r is 0, and phase is then the angle of the block's correlation sum (the sum over the block of z
times the conjugate of the known symbol) in 2^-16 turn. The carrier adds

.. code-block:: text

   A  = 2^(16-m)                                  (symmetry angle: 32768 BPSK, 16384 QPSK and OQPSK,
                                                   8192 8PSK)
   res = ((phase - 8192 r + A/2) mod A) - A/2     (signed, |res| <= A/2)
   R  = (r << 29) + (pilot and PILOT_EN ? (sext32(res) << 16) >>> KPIL : 0)     (mod 2^32)

to theta so that it lands at position n + 17 (the feedback latency is fixed at 17 positions). R is
registered in the cycle after the pulse and added to theta in the next, ahead of the symbol terms, so it
is in the phase when position n + 17 enters. The multiple of the symmetry angle comes from r alone, and
res is the fine phase left around it.
nzc_frame itself turns the symbols at positions n + 1 to n + 16 by -45 r degrees, so the rotation
takes effect at the next symbol after the check without a gap or an overlap. The pilot residual is
not applied by nzc_frame to those 16 symbols. For BPSK, QPSK and OQPSK r is always even. On an OQPSK
job, r = 2 and r = 6 toggle the rail swap instead of turning theta by a quarter turn (OQPSK, Rail
swap).

gap and span announce the next known symbols (Known symbols). A feedback pulse whose carrier is not the
carrier whose state the stage holds is ignored and is an assertion failure. Because the last possible feedback of a job (from a check at position 511) lands at
position 528, before the capture below, a correction found at the end of a job is always saved with the
carrier it belongs to and never reaches the next carrier.

Pilot-aided phase
-----------------

The pilot estimate is averaged over one pilot block by the correlator of nzc_frame, which sums the
block's symbols against the known ones before it takes the angle, so the estimate has the SNR of the
whole block. The carrier applies 2^-KPIL of it once a block, as a step of theta at position n + 17.
With KPIL = 0 the block's whole residual is removed at once, and a larger KPIL averages over several
blocks as a first-order loop at the pilot rate. The term changes theta only and never nu, so it does
not disturb the frequency integrator.

The decision-directed PLL tracks phase noise and residual frequency at the symbol rate between pilot
blocks, which are too sparse to follow them, while the pilot term removes what the PLL cannot see: a
phase that has settled on a wrong point of the constellation after a step or a slip, and any bias of
the decision-directed detector.

The unit tests ``pilot_step_*`` and ``pilot_noise_8psk`` of nzc_carrier (``make test``) stand in for
nzc_frame with pilot blocks of 16 symbol centres ending at positions 127, 255, 383 and 511, correlated
against the transmitted symbols on the model's output, and compare every output with the C model. A
90 or 180 degree step of a QPSK carrier (14 dB) and a 45 degree step of an 8PSK carrier (20 dB), 12
symbols before a pilot block, are corrected by that block alone, with no symbol error in the following
three jobs. On an 8PSK carrier at 20 dB with a random-walk phase noise of 1.0 degree rms per T/2 sample,
the same stimulus gave 120 symbol errors in 1,920 without the pilot residual (rotations only) and 41
with it (KPIL = 1).

Known symbols
-------------

Unique-word and pilot symbols are BPSK points on the real axis. Decided as payload points they give a
QPSK or OQPSK carrier a phase error of about 45 degrees of either sign and count as bad in the lock
detector, so the stage leaves them out of its decision-directed paths once nzc_frame knows where they
fall. Every feedback pulse carries gap (17 bits) and span (8 bits), the number of payload symbols before
the next known span and the number of known symbols in it, both counted from the first symbol centre
after the pulse lands (position n + 17, or the job's end when n + 17 > 511). The stage keeps a
countdown (G, K) in its state:

.. code-block:: text

   feedback landing at q:        G = gap, K = span            (before the symbol centre after q)
   every symbol centre:          known = (G == 0 and K != 0)
                                 if G != 0: G -= 1  elif K != 0: K -= 1
   mid sample (even p):          known = known of the symbol centre p - 1 (0 at p = 0)

The landing replaces the countdown whatever it held, and a pulse with gap = span = 0 clears it. The
countdown is 0 in the initial state, and a job whose token has the disc flag, or whose state word 1
was read with a double-bit error, loads it as 0, because frame sync searches again after a
discontinuity. A known symbol centre makes no dP or dI and leaves L and lock, except on OQPSK (Loop
filter, Lock detector). It counts as good in the short-window metric (Carrier drop) and carries
known = 1 in its error to the equalizer (Error to the equalizer) in every job. The frequency detector,
the FLL and the block estimate take every symbol as before. nzc_frame sends spans only while it holds a
frame position, from the detection of a unique word on (Frame stage, Feedback and symbols in flight), so
in SEARCH every symbol is a payload symbol. When nzc_frame moves an OQPSK frame one symbol at a unique word, the
spans sent from that check on describe the moved frame (Frame stage, Word one symbol away).

Holding the PLL on a known span, rather than running it on a data-aided error, keeps the ownership of
the phase that the rotation feedback relies on: a unique word that arrives turned by a slip leaves theta
alone until the rotation r lands, so the slip is corrected once. OQPSK is the exception, and its PLL and
lock detector take known symbols as before. Its detector vector already takes a known symbol by the I
rail alone once the carrier is locked (OQPSK, Detectors), which is the BPSK decision of that symbol, and
the hold cost frames after phase steps. With variants of the RTL and the model run by hand,
``dv/top/system:oqpsk_steps_1`` to ``oqpsk_steps_3`` wrote 9, 8 and 8 error-free frames with the PLL
and the score held, 15, 12 and 12 with the score alone held, and 15, 14 and 16 with neither.

The unit tests of this stage whose feedback is synthetic (``feedback_rotations``, ``swap_carriers``,
``block_swap_carriers`` and ``oqpsk_errors``) give every pulse a random gap of 0 to 299 and span of 0 to
99, except that one pulse in six has gap = span = 0 as after a failed check, so the countdown and framed
(Frequency hold) cross job boundaries, fresh jobs, close jobs and state words read with a double-bit
error, and every output, error to the equalizer and saved word is compared with the C model.

Frequency hold
--------------

A phase step or a cycle slip leaves the frequency of the carrier as it was. An OQPSK carrier that has
locked while nzc_frame holds its frame position therefore does not acquire the frequency again when its
lock flag falls. The FLL and the block estimate stay off, and nu moves only by the PLL's integral term,
until nzc_frame searches again or two jobs in a row end with the lock flag down.

The hold is needed because a 90-degree step of an OQPSK carrier drops the carrier lock while the job
tokens keep timing lock, and the timing loop moves half a symbol towards the swapped rails (OQPSK, Rail
swap). An FLL running during that move reads a false frequency from the detector vector and walked nu to
2 to 3% of the symbol rate within a few jobs, after which the timing loop unlocked. BPSK, QPSK and 8PSK
carriers read the true frequency after a step and never hold, because there the hold gave no gain, and
even with the count below it made a real frequency step cost more than one frame.

The stage learns the frame state from the gap and span fields of ``frame_carrier_fb``, which land with
the countdown 17 positions after the check (Feedback from nzc_frame, Known symbols). nzc_frame announces
a known span at every detection, pilot check and unique-word check while it holds a frame position, and
the check that returns it to SEARCH sends gap = span = 0 (Frame stage, Feedback and symbols in flight).
No other signal of nzc_frame is needed. framed and held sit in state word 1, beside the countdown and the
lock flag, and the hold count c in state word 2:

.. code-block:: text

   feedback landing at q:        framed = (gap != 0 or span != 0)          (with G and K)
   every symbol centre:          f = framed                                 (carried with known)
   loop, every symbol centre:    held' = OQPSK and f and (held or lock)
   job capture, not LOS:         c' = (held and not lock) ? c + 1 : 0
                                 c' = 2:  held' = 0, c' = 0
   job capture, LOS:             c' = c

lock and held at a symbol centre are the flags as they stood before the symbol's own update, the values
that the loop filter and the block estimate use. held therefore rises at the first symbol centre that
finds the carrier locked under a held frame position, and falls at the first symbol centre after a landing
with gap = span = 0. f travels with the symbol centre from the countdown to the loop filter, exactly as
known does, so the rule adds no timing of its own to the feedback path. At the job capture, held and lock
are the values to be saved, after the job's last symbol centre and every landing, and LOS is the flag of
the job's token. A job that ends with held set and the lock flag down counts one, a job that ends locked or
not held restarts the count, and the second such job in a row saves held as 0. A job flagged LOS neither
counts nor restarts the count, so the hold lasts through a fade. c is a 2-bit field and takes the values
0 and 1.

framed, held and c are 0 in the initial state. A job whose token has the disc or the ctx_lost flag, or
whose state word 1 was read with a double-bit error, loads framed and held as 0, because nzc_frame
searches again after each of them (Frame stage, Job start and closing). c is loaded from state word 2 only
when held is loaded as 1, and as 0 otherwise or when word 2 was read with a double-bit error. A feedback
landing after the job's last position sets framed before the save, as it sets the countdown. A build
without OQPSK processes an OQPSK job as QPSK, so held stays 0 and the count needs no state.

Frame sync therefore returns the frequency to the FLL and the block estimate after START and after a context
reset (fresh jobs), after a stream discontinuity, after the flywheel runs out, and after a loss of signal
that outlasts the flywheel, which ends in the same failed check. Over a loss of signal shorter than the
flywheel the carrier keeps held through the jobs flagged LOS, and the frequency from before the fade is used
after it, as the hold of the block estimate intends (Block frequency estimate). A carrier whose lock flag
has not risen since frame sync was found is not held, so acquisition is unchanged. A FRAME or CARRIER state
word read with a double-bit error pulses ``ctx_buf_reset`` (Context store, Error handling), so the carrier's
next job is fresh and loads framed, held and c as 0 and nu as NU_INIT (Symbol engine, Context swap). Only
the damaged job itself keeps held.

With the lock flag down throughout, the count ends the hold 257 to 512 symbol centres after the flag fell,
depending on where in its job it fell. That is less than the 1,136 symbols of a frame of 1,024 payload
symbols. Until then nu is moved only by the PLL's integral term. On the C model of the whole
chain with the hold and no count (``top_oqpsk_freq_step`` at 20 dB, seeds 1 to 4, seven start beats each),
the lock flag of an OQPSK carrier came back 150 to 1,831 symbol centres after a frequency step of 0.2% of
the symbol rate in 24 of the 26 trials held at the step. After a step of 0.3% it came back 1,302 symbol
centres or more later in 13 of 20 such trials, and in the other 7 nzc_frame lost the frame first. A step
larger than about 0.2% therefore costs up to 512 symbols before the FLL and the block estimate run again.
In the quarter-step trials with the hold and no count, 216 of the 578 intervals in which a held carrier
had its lock flag down lasted more than 512 symbol centres, so the count gives up part of the hold's gain
there. The sweeps and the variants tried are in Verification, Frequency hold.

The unit test ``hold_oqpsk_freq_step`` (``make test``) announces a known span in every job of an OQPSK
carrier at 14 dB, so the frame position is held throughout, and steps the carrier frequency by 0.5% of
the symbol rate at job 10. It requires held set before the step, the hold ended at the capture of the
second job in a row that ends unlocked, lock again within six jobs after that with nu within 0.2% of the
new offset, and every output and saved word equal to the C model.

Carrier drop
------------

A short-window lock metric marks the places where the carrier loop loses track, so that nzc_frame can
flag the frames around them. It counts the bad payload symbols of the lock detector (Lock detector) in
windows of 64 symbol centres, written here as the count G of symbol centres that are good or known. Window b of a job (b = 0 to 3) ends at the symbol centre at position 128 b + 111
and holds the centres at positions 128 b - 15 to 128 b + 111, so window 0 takes its first 8 centres
(positions 497 to 511) from the carrier's previous job.

.. code-block:: text

   G    = number of symbol centres in the window that are good or known
   low' = G < DROP_THR
   drop = low' and not low                    (at the window's last centre)
   low  = low'

The stage sets ``evt.carrier_drop`` on the output sample at position 128 b + 125, fourteen positions
after the window's last centre, when drop is 1, and passes the event bits of the input stream through
otherwise (an input carrier_drop is kept). The window covered by a drop flagged at output position q is
therefore the 64 symbol centres ending at position q - 14. low is 1 in the initial state, so the
acquisition of a new carrier raises no drop, and DROP_THR = 0 turns the metric off. The count of the
last 8 centres of a job and low are part of the state. A window that holds a whole unique word counts
only its payload symbols against the threshold, so with DROP_THR = T a window is low when more than
64 - T of its payload symbols are bad.

DROP_THR = 40 is the recommended setting and the default of the top-level and engine testbenches. A
window is then low with more than 24 bad payload symbols. On a QPSK carrier in track about 16% of the
symbols are bad at an Es/N0 of 8 dB and 3% at 12 dB, and on 8PSK at 13.5 dB about 19%, so a clean
window reaches 25 bad symbols very rarely. A phase disturbance that the loop takes about 48 symbols to
absorb puts at least 24 bad symbols into one window however it falls against the window grid.

Error to the equalizer
----------------------

In builds with the equalizer (NZC_HAS_EQ = 1) the stage returns a decision-directed error to nzc_eq
for the samples at which a decision is taken. ``carrier_eq_err_valid`` is high in exactly the cycle
twelve cycles (NZC_EQ_ERR_DELAY) after the sample at position p entered the stage, and
``carrier_eq_err`` then carries the job's carrier, dd, known and err for that sample, known being
the flag of the sample (Known symbols). nzc_eq pairs the error
with the regressor of the sample it names.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - modulation
     - positions with an error
   * - BPSK, QPSK, 8PSK
     - every symbol centre (odd p)
   * - OQPSK
     - every position, the I rail at odd p and the Q rail at even p

The error is the distance of z_p, the derotated output sample, from R d, where d is the decision on
z_p (a point of the unit constellation) and R is the reference radius REF, turned back by the phase
theta_p that derotated the sample. With c and s the cosine and sine used for z_p (Derotation):

.. code-block:: text

   ax = |z.re|,  ay = |z.im|                                  (17 bits unsigned)
   sr = z.re >= 0 ? +1 : -1,  si = z.im >= 0 ? +1 : -1
   rc = (REF * 23170 + 2^14) >> 15                            (REF cos 45 degrees)
   BPSK:         (dr, di) = (sr REF, 0)
   QPSK, OQPSK:  (dr, di) = (sr rc, si rc)
   8PSK:         (dr, di) = (sr REF, 0)     if ay * 2^16 < 27146 ax
                            (0, si REF)     else if ax * 2^16 < 27146 ay
                            (sr rc, si rc)  otherwise
   er = dr - z.re,  ei = di - z.im                            (17 bits signed)
   OQPSK:        ei = 0 at odd p (I rail),  er = 0 at even p (Q rail)
   err.re = sat16((er * c - ei * s + 2^14) >>> 15)
   err.im = sat16((ei * c + er * s + 2^14) >>> 15)

27146 is round(2^16 tan 22.5 degrees). Every saturation of err.re or err.im counts one in
``carrier_regs_sat``. REF is set to the AGC target amplitude, so that R d is the noiseless point
(about 5,500 per rail for QPSK at the usual target).

dd is the lock flag of the loop after the lock-detector updates of every symbol centre up to
position p - 9, and the flag as loaded for p < 9. It tells nzc_eq whether the decisions can be
trusted. In an OQPSK job of a build without OQPSK (NZC_HAS_OQPSK = 0) the job is processed as QPSK,
so the errors follow the QPSK row.

In builds without the equalizer the error logic is absent, ``carrier_eq_err_valid`` is 0 and no
error saturation is counted.

Context swap
------------

The stage captures the state of a job 23 cycles after the job's last sample entered the stage, when every
loop correction and feedback of the job has landed. The captured words are written back from a save
register, so the loads of the next job can start at once, and the write-back follows them.
``carrier_engine_saved_valid`` pulses with the carrier in the cycle after its last state write is
accepted. A close job loads and saves nothing and reports saved 24 cycles after its token, or once the
write-back of the previous job has finished.

Loads are issued one a cycle while the bank is ready, in this order: configuration words 0 and 1, then
state words 0, 1 and, in builds with OQPSK, 2 (none when the job is fresh). They are issued from the capture cycle of the previous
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
   * - CARRIER, NZC_HAS_OQPSK = 1
     - 2
     - 3 (0 when fresh)
     - 3 (0 for close)
     - 8
   * - CARRIER, NZC_HAS_OQPSK = 0
     - 2
     - 2 (0 when fresh)
     - 2 (0 for close)
     - 6

With back-to-back jobs the capture falls in cycle 22 of the 63 idle cycles in front of the first sample,
and the two engines together need at most 16 bank slots, so the loads finish before cycle 40 even when the other
engine takes every conflict.

.. list-table:: Initial state
   :header-rows: 1
   :widths: 40 60

   * - field
     - value
   * - theta, phi_prev, prev_valid, L, lock, gear, recover, framed, held, timing, drop count, detect, known
       gap, known span, OQPSK history, rail swap, hold count, turn flag, turn direction
     - 0
   * - low
     - 1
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
     - 1 lets fd update nu while the loop is neither locked nor held (Frequency hold)
   * - 0
     - BLK_EN
     - [26]
     - 1 lets the block estimate update nu while the loop is neither locked nor held
   * - 0
     - PILOT_EN
     - [27]
     - 1 adds the pilot residual of every pilot feedback to theta
   * - 0
     - KPIL
     - [60:56]
     - right shift of the pilot residual, 0 for a whole correction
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
   * - 1
     - REF
     - [46:32]
     - unsigned, reference radius of the decision-directed error to nzc_eq
   * - 1
     - DROP_THR
     - [54:48]
     - good symbols out of 64 below which the short-window metric is low
   * - 1
     - BLK_MIN
     - [62:55]
     - unsigned, least power of the block sum, in 2^16, that applies a block estimate with timing lock
       (four times as much without)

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
     - drop count
     - [20:17]
     - good symbols among the job's last 8 symbol centres
   * - 1
     - recover
     - [21]
     - the carrier is recovering from a loss of signal (Block frequency estimate)
   * - 1
     - framed
     - [22]
     - the last span landed announced a held frame position (Frequency hold)
   * - 1
     - held
     - [23]
     - an OQPSK carrier locked under a held frame position, FLL and block estimate off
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
     - gear of the block estimate, 0 to 7
   * - 1
     - low
     - [36]
     - the short-window metric of the last window was low
   * - 1
     - timing
     - [37]
     - timing_lock of the job's token
   * - 1
     - detect
     - [38]
     - phi_prev is an angle of the OQPSK detector vector (OQPSK section)
   * - 1
     - known gap
     - [55:39]
     - G of the known-symbol countdown (Known symbols)
   * - 1
     - known span
     - [63:56]
     - K of the known-symbol countdown
   * - 2
     - d_510.re, d_511.re, d_511.im
     - [47:0]
     - OQPSK history (OQPSK section), only when NZC_HAS_OQPSK = 1
   * - 2
     - s
     - [48]
     - OQPSK rail swap (OQPSK section), only when NZC_HAS_OQPSK = 1
   * - 2
     - slip carry
     - [56:49]
     - signed, movement of the job's last slip window in 2^-8 turn (Cycle slips)
   * - 2
     - slip locked
     - [57]
     - lock flag at the start of the job's last slip window
   * - 2
     - slip pending
     - [58]
     - a slip found after the job's last position, reported in the carrier's next job
   * - 2
     - hold count
     - [60:59]
     - c, jobs in a row that ended held with the lock flag down, 0 or 1 (Frequency hold)
   * - 2
     - turn flag
     - [61]
     - t, a quarter turn not yet followed by a lock score of 255 (Quarter turns)
   * - 2
     - turn direction
     - [62]
     - b, 1 when the last quarter turn turned theta by -90 degrees (Quarter turns)

Unused bits of a state word are written as zero.

Loop settings
-------------

The recommended values are those of Loop settings (Symbol engine). With KP = 6, KI = 13, KF = 9,
LOCK_ON = 64 and LOCK_OFF = 16 the unit tests lock QPSK with an offset of 1% of the symbol rate and of
+-5% at an Es/N0 of 10 dB, BPSK with 5% at 8 dB and 8PSK with 5% at 16 dB, each within 3,072 symbols,
with the frequency within 0.2% of the symbol rate of the offset. At 6 dB the angle-difference detector
is too noisy for these gains.

Carriers of every modulation use the block estimate in place of the FLL, with FLL_EN = 0, BLK_EN = 1, KB
= 1 and BLK_MIN = 48 beside the gains above, OQPSK on its fourth-power angle (OQPSK). On 8PSK the
angle-difference detector multiplies the phase difference by 8, so at the Es/N0 of a symbol error rate of
1e-2 (13.6 dB) most of its output is wrapped noise. With KF = 9 the frequency then wanders by up to 0.4%
of the symbol rate for thousands of symbols, and a smaller gain is too slow for an offset of 1%. The
block estimate takes one angle from a sum of 240 unit vectors, whose power at that Es/N0 is far above
BLK_MIN, and its gears reach the lag of 8 symbols in the fifth job. A new QPSK carrier at 8.2 dB, its
Es/N0 of a symbol error rate of 1e-2, wrote no unflagged frame within 4,096 symbols in 9 of 12 trials of
the whole chain with the FLL, most of them flagged SLIP, and wrote one in 8 of 8 with the block estimate
(the earlier timing setting in both). BPSK at 4.3 dB did well with either and takes the block estimate
like the others.

The whole chain of the C model with the equalizer was run by hand on seeds 1 to 12 of the case
``top_ser_8psk`` at three offsets over 130,000 cycles, with the carrier started at stream beat 1,782, by a
variant of the program of ``make acquisition`` that writes out the symbols of this stage. Their hard
decisions were counted against the transmitted frames, each pilot interval at the best multiple of 45
degrees. The first frame takes about 16 jobs. A trial counts as pulled in when the second frame (symbols
4,256 to 8,511), the first whose unique word the frame search can find after a pull-in during the first
frame, has at most 100 symbol errors, against 41 in theory.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - setting
     - offset 0.2%
     - offset 1%
     - offset -1%
   * - FLL, KF = 9
     - 5, lock in job 22
     - 5, job 18
     - 4, job 29
   * - FLL, KF = 10
     - 11, job 14
     - 6, job 17
     - 6, job 17
   * - FLL, KF = 11
     - 10, job 12
     - 2, job 24
     - 0, job 26
   * - FLL, KF = 13
     - 5, job 20
     - 0, no lock in 14,000 symbols
     - 0, no lock in 14,000 symbols
   * - block estimate
     - 12, job 7 (at most 10)
     - 12, job 7 (at most 12)
     - 12, job 6 (at most 11)

Each cell gives the trials pulled in out of 12 and the median job in which the lock flag first rose, a trial
without lock counting as the latest.

A new QPSK carrier at an Es/N0 of 6 dB takes the block estimate of the recommended setting, with the
recommended timing loop, whose LOCK_SHIFT is 5. The timing lock metric M / S of a loop on time is about
0.05 at 6 dB in the whole chain, below the 1 / 16 of LOCK_SHIFT = 4, so with that setting the flag seldom
rises. With KP = 1000 and KI = 16 the timing loop is too slow to hold the sampling phase: over jobs 9 to 16
of 12 trials of ``top_acquire`` at 30 dB its mean M / S is -0.03 to 0.08, against 0.08 to 0.09 for the
recommended loop, and at 6 dB many of its jobs give a block sum that is close to noise.

``make acquisition`` runs the requirement through the whole chain of the block's C model (ingest,
tuner, buffer, matched filter, AGC, timing loop, this stage and nzc_frame) on 100 seeded trials of each
of the cases ``top_acquire`` and ``top_acquire_low`` (50 Msym/s, 2.25 samples a symbol, roll-off 0.25,
offset drawn from -5% to +5%, +100 ppm, unique word of 64 symbols, payload of 1,024, pilots of 16 every
256). The carrier of ``top_acquire_low`` is 9.3 dB weaker, so its TUNER_POWER reads about 35 against
about 300 and its AGC gain settles near 6.4 against 2.1. The carrier starts at stream beat 1,908 and every
loop runs the recommended QPSK setting. A trial passes when the status of a job within the first 4,096
symbols reports frame lock. Seeds 101 to 200, the other start beats and the other rows were run with the
same generator and program outside the make target, the other rows before the program dropped the stream
beat that the top-level testbench loses (Verification, Full load, channel events and acquisition).

.. list-table::
   :header-rows: 1
   :widths: 44 14 14 28

   * - settings
     - seeds 1 to 100
     - seeds 101 to 200
     - other start beats (300 to 4,100)
   * - recommended, ``top_acquire``
     - 98
     - 96
     - 92 to 95
   * - recommended, ``top_acquire_low``
     - 96
     - 97
     - 89 to 96
   * - timing KI = 8, KP_TRACK = 1, KI_TRACK = 0, SEARCH_THR 52 and CHECK_THR 40, start at beat 1,782
     - 98
     - 96
     - 95 to 100
   * - timing KI = 4096 with KI_SHIFT = 10, no tracking shifts, SEARCH_THR 52 and CHECK_THR 40, start at
       beat 1,782
     - 99
     - 97
     - 94 to 99
   * - estimate gated on timing lock, lags 1, 1, 2, 4 and 8, timing KP = 1000, KI = 16, LOCK_SHIFT = 4,
       start at beat 1,709
     - 26
     - not run
     - not run

The start beat moves the unique words against the job grid. The first unique word in reach then
falls between 0 and 1,136 symbols after the start, and frame lock needs the search to find one word
and the check to confirm the next, so the carrier must be tracked within about 1,800 to 2,400 symbols
of the start. The timing flag rises in the second to fifth job (mostly the second or third) and the
gears take four more. In 65% to 82% of the misses of the 1,400-trial sets (Verification, New carrier
below the AGC target) the estimate restarted within the limit, in most of them from a false frequency
that an estimate at a short lag had left. Most of the others are trials in which the frequency is right
only late, or in which one late estimate of a small sum moves it by about 1%. At 6 dB the lock score
rarely reaches LOCK_ON, because a symbol counts as good only with a probability of about 0.7 and a bad
symbol costs two. The lock flag therefore stays 0 and the estimate keeps running at the settled gears,
where half the correction keeps its jitter to about 0.1% of the symbol rate, which the PLL absorbs. Once
the carrier has a frame position the gear stays at 4.

The unit tests ``block_qpsk_6db_min``, ``block_qpsk_6db_unlocked`` and ``block_offtime_unlocked`` of
nzc_carrier (``make test``) run this gate at 6 dB: with and without timing lock the frequency ends
within 0.5% of the offset, and with every symbol centre taken halfway between two symbols and no
timing lock it stays within 0.2% of its initial value, where BLK_MIN = 0 lets it drift to -9%.
In the engine test ``dv/top/engine_model:block_qpsk`` (``make test``, BLK_MIN = 48) the 50 Msym/s
carrier at +5% and 8 dB wrote 14 frame records in 61 jobs with the timing loop at KP = 1000 and KI = 16,
against 5 with the estimate gated on timing lock, and the 5 Msym/s carrier at -5% and 6 dB wrote none in
17 jobs either way. With the recommended timing setting the first carrier writes 14 records again and
the second writes two.

OQPSK
-----

On OQPSK the Q rail is delayed by half a symbol, so the I centre of a symbol is at an odd position and
its Q centre at the even position after it. With d_p the derotated sample of position p (Derotation),
the realigned pairing of position p is

.. code-block:: text

   o_p = (d_(p-2).re, d_(p-1).im)

At odd p, o_p is the realigned symbol, the I centre at p - 2 with the Q centre half a symbol later.
d_(-2) and d_(-1) of a job are d_510 and d_511 of the carrier's previous job, kept in state word 2
(zero for a fresh job or a state word 2 read with a double-bit error). The loops work on o_p and on
the detector vector below, whatever the rail swap. The output to nzc_frame is o_p while the rail swap
s is 0, and the pairing half a symbol later, turned by -90 degrees, while s is 1:

.. code-block:: text

   out_p = s ? (d_(p-1).im, sat16(-d_p.re)) : o_p

A saturation of -d_p.re counts one in ``carrier_regs_sat``. The latency of seven cycles is kept: the
output of position p leaves seven cycles after position p entered.

Detectors
~~~~~~~~~

The lock detector works on o_p at odd p in place of z with the QPSK rule, because the realigned
symbol is a clean QPSK point once phase and timing are right. The phase error uses a detector vector w_p
instead, which takes each rail at its own instant and turns it onto the positive real axis by its own
decision:

.. code-block:: text

   a  = d_(p-2),  b = d_(p-1)                                 (I centre, Q centre)
   sa = a.re < 0 ? -1 : +1,  sb = b.im < 0 ? -1 : +1
   ua = not lk or 2 |a.re| >= |a.im|,  ub = not lk or 2 |b.im| >= |b.re|
   w.re = ((ua ? sa a.re : 0) + (ub ? sb b.im : 0)) >>> 2
   w.im = ((ua ? sa a.im : 0) - (ub ? sb b.re : 0)) >>> 2     (exact, 16 bits signed)

lk is the lock flag after the lock-detector updates of every symbol centre up to position p - 15, and
the flag as loaded for p < 15. While the carrier is locked, a rail whose own sample is below half its
quadrature sample is left out. Such a rail carries no symbol, as the Q rail does while a unique word or
a pilot block (BPSK on the I rail) passes, and its decision would only act on the other rail's
transitions, which pushes the phase away from zero. Before lock both rails always count, because the
test would also drop rails that a large phase error has turned away.

The angle of w (Phase detector) replaces the symbol angle in e, with m = 1 and off = 0, so e covers
+-2^14. The frequency detector fd uses the same angle and rule in a job whose token has timing_lock = 1,
and the angle of o_p with the QPSK rule (m = 2, off = 8192) in a job with timing_lock = 0. phi_prev holds
the angle that fd used, and state word 1 records which (detect). A job whose choice differs from the
loaded detect takes prev_valid as 0, so fd never subtracts angles of the two kinds. The lock detector
keeps m = 2 and off = 8192 on the angle of o_p, and the pilot residual keeps the symmetry angle of the
QPSK row. The corrections land as specified above, counted from the output position p. The error to the
equalizer is formed per rail from d_p at its own instant (Error to the equalizer).

On o_p, a phase error mixes the transition of the other rail into each rail (d_(p-2).im and
d_(p-1).re carry the other rail half-way between its symbols), so the angle of the realigned symbol
has almost no slope until the phase is nearly right. In w the same samples appear in quadrature to
the rail's own symbol, where they add zero-mean self-noise instead, and w turns with the phase error
at any error away from +-90 degrees. The binary rule makes 0 and 180 degrees the stable points of the
PLL for given timing. 90 degrees is not stable, because the decisions of both rails then act on the
other rail's transitions. Before timing lock the rails are not at their centres and w is no better
than o_p, and the angle-difference detector on o_p with the QPSK rule then pulls in more reliably
through the whole chain (see below).

Fourth-power angle
~~~~~~~~~~~~~~~~~~

The block frequency estimate of an OQPSK job takes its angles from the fourth power of the derotated
samples. An OQPSK signal has a spectral line at four times the carrier at every sampling phase, and a
90 or 180 degree step or a move of the sampling by half a symbol leaves the fourth power unchanged, so
the estimate needs neither timing lock nor the rail swap. Each d_q (Derotation) enters as it leaves the
rotation, before the one's complement of the kept samples (Rail swap), and the products are exact:

.. code-block:: text

   d_q = (a, b)
   u_q = (a^2 - b^2 + 2^14) >>> 15                              (18 bits signed)
   v_q = (a b + 2^13) >>> 14                                    (18 bits signed)
   x_q = u_q^2 - v_q^2,   y_q = 2 u_q v_q                        (34 bits signed each)
   P_j = (x_(2j) + x_(2j+1), y_(2j) + y_(2j+1))                  pair j, 35 bits signed
   W_j = P_(j-1) + P_j                                          window j >= 1, 36 bits signed
   t_j = position of the highest set bit of
         (W_j.re xor sign(W_j.re)) or (W_j.im xor sign(W_j.im))  over bits 34:0, 0 if none
   n_j = ((W_j.re << 14) >>> t_j,  (W_j.im << 14) >>> t_j)       16 bits signed each
   psi_j = angle of n_j by the CORDIC of Phase detector

sign(x) is the sign bit of x repeated over the width. u + jv is d^2 / 2^15 and x + jy is d^4 / 2^30.
The shift by t_j puts the highest significant bit of the window at bit 14 whatever the level of the
carrier, because a fourth power spans more than 16 bits between a carrier that the AGC has not yet
raised and one at the AGC target. A sample with one rail in transition has a fourth power of the
opposite sign to one with both rails at full level, so the sum of a single pair often points the
wrong way. The window of two pairs (four samples, positions 2j - 2 to 2j + 1) rarely does.

psi_j enters the block at symbol centre j + 4 (position 2j + 9), in step with the symbol angle, so the
block starts at symbol centre 5 with window 1, the first that lies within the job, and the terms use
windows 1 to 235. The estimate covers +-1 / (8 L) of the symbol rate at lag L, as on QPSK. The
squarings, the sums and the normalization take eight positions in nzc_carrier_quad, whose CORDIC runs
beside the symbol CORDIC. In builds without OQPSK the module is absent.

Rail swap
~~~~~~~~~

A 90-degree step of an OQPSK carrier equals a half-symbol shift with the rails swapped. While the rails
still sit at each other's instants, a carrier locked under a held frame position is turned back by the
stage itself (Quarter turns). Otherwise the loops can settle on the step by moving the timing half a
symbol, and then o_p is a clean point again, but it pairs the Q centre of one symbol with the I centre of
the next, turned by +-90 degrees. nzc_frame finds this at the next unique word or pilot block as a
rotation r of 2 or 6 (Feedback from nzc_frame). On an OQPSK job such a rotation toggles s and turns
theta by the half turn that is left:

.. code-block:: text

   r = 2 or 6, t = 0:  h = r[2] xor s_sent,  R = h 2^31 (+ the pilot residual),  s toggles at n + 17,
                       s_sent toggles at once
   r = 2 or 6, t = 1:  h = r[2] xor b,  R = h 2^31 (+ the pilot residual),  s unchanged
   other r:     R = r 2^29 (+ the pilot residual), s unchanged         (r = 4 for OQPSK)

s_sent is s after every swap already sent, so two swaps in flight compose. The new s applies from the
output of position n + 17 on, the position at which R lands, and toggles after the job's last position
when n + 17 > 511, so the saved s includes it. s is saved in state word 2 and is 0 in the initial
state.

t and b are the turn flag and the direction of the last quarter turn of the stage (Quarter turns), as they
stood after the symbol centres up to position n - 6, the values that the stage holds when the pulse
arrives. While t is set the stage has taken a quarter step itself, with the rails at each other's
instants, and a check whose known symbols fell before the turn landed still reports the quarter
rotation. Such a rotation leaves s alone and turns theta by the half turn that remains between the
rotation and the turn, if any.

The swapped output takes its I rail from the sample on which nzc_frame saw the known symbols, so a swap
to s = 1 after the timing has moved keeps every symbol at its odd position. A swap back to s = 0 takes
the I rail half a symbol earlier than that sample, because the unswapped pairing reaches no later
sample within the latency of the stage, and so moves the symbols one symbol later. A swap found while
the timing is still moving can instead be followed by a move of the symbols one symbol earlier. nzc_frame
accepts the next unique word one symbol either side of its place and moves the frame there (Frame stage,
OQPSK).

A half turn that lands at position q of an OQPSK job (r[2] = 1 without a swap, or h = 1) also turns
the kept samples d_(q-4) to d_(q-1) by the one's complement (~re, ~im). The realigned symbol of
position q + 1 takes its I rail from d_(q-1), one symbol after the 16 that nzc_frame turns, so without
this it would keep the phase from before the turn, and the timing error and detector vector of the
next symbols would mix the two phases. A half turn landing after the job's last position turns the
saved d_510 and d_511. The one's complement is used because it never saturates. A quarter turn of the
stage turns the kept samples by a quarter turn the same way as theta (Quarter turns).

Timing error and metric
~~~~~~~~~~~~~~~~~~~~~~~

The Gardner detector of nzc_timing sees zero mean error on OQPSK before derotation, so the stage forms
the timing error from the derotated rails, each rail at its own instants, and a timing lock metric of
the same kind. For the symbol output at odd position p (3 <= p <= 487):

.. code-block:: text

   eI = (d_(p-4).re - d_(p-2).re) * d_(p-3).re               (I centre p - 2, exact)
   eQ = (d_(p-3).im - d_(p-1).im) * d_(p-2).im               (Q centre p - 1, exact)
   e  = sat16((eI + eQ + 2^15) >>> 16)
   mt = |d_(p-2).re| - |d_(p-3).re| + |d_(p-1).im| - |d_(p-2).im|       (18 bits signed)

A positive e means that the samples are early, as for e of nzc_timing. Both rails have the sign of the
ordinary Gardner error when each is taken at its own centre, which was checked on raised-cosine OQPSK
at +-0.05 and +-0.15 of a symbol. Taken at the I-rail instants the Q-rail term changes sign, which is
the form "I-rail error minus Q-rail error". A saturation of e counts one in ``carrier_regs_sat``.
p = 1 has no error, because d_(-3) is not kept, and the symbols after position 487 send none, because
they would reach nzc_timing after it has sent the next job's token in the build with the equalizer.

``carrier_timing_fb_valid`` is high with ``carrier_timing_fb`` (``nzc_timing_fb_t``: carrier, err = e,
metric = mt) exactly 14 cycles after position p entered the stage, which is 16 cycles after the I
centre p - 2 entered. In slot cycles of nzc_timing that is cycle 74 + (p - 2) + 16 without the
equalizer and 74 + (p - 2) + 26 with it. In BPSK, QPSK and 8PSK jobs, and in every build without
OQPSK, the port is idle.

Acquisition
~~~~~~~~~~~

Phase, frequency and timing are acquired together. The timing loop runs on the error of nzc_carrier from
the first symbol of the first job, the block estimate on the fourth-power angle from the second job,
whatever the timing, and the PLL on the detector vector from the start. With FLL_EN = 1 the FLL runs on
the realigned symbol until the token reports timing lock. A carrier phase wrong by about 90 degrees swaps
the derotated rails, so each rail's centres fall at the other rail's instants and the timing error drives
the sampling towards a half-symbol shift, which the rail swap corrects at the next unique word or pilot
block.

In the top-level run ``dv/top/engine_model:top_oqpsk_slow`` (``make test``) an OQPSK carrier of
50 Msym/s at 1% offset, +100 ppm and 20 dB runs 130 jobs with every output of nzc_timing and nzc_carrier
equal to the C model. The unit tests of this stage compare every output with the C model and run at
exact symbol timing, except ``block_oqpsk_skew``, whose stimulus takes every sample a quarter of a
symbol early, interpolated linearly between the noiseless samples at T/2.

.. list-table::
   :header-rows: 1
   :widths: 34 36 30

   * - unit test (``make test``)
     - carrier and loop settings
     - carrier lock
   * - ``acq_oqpsk_1pct``, ``acq_oqpsk_14db``
     - 1%, 10 dB and 14 dB, FLL
     - jobs 2 and 1 (limits 10 and 8)
   * - ``pullin_oqpsk_5pct``
     - -5%, 12 dB, FLL
     - job 8 (limit 12)
   * - ``acq_oqpsk_40db``
     - 0%, 40 dB, FLL
     - job 1 (limit 10)
   * - ``acq_oqpsk_1pct_block``, ``pullin_oqpsk_5pct_block``
     - 1% and 5%, 10 dB, block estimate
     - jobs 7 and 3 (limits 10 and 12)
   * - ``acq_oqpsk_40db_block``
     - 0%, 40 dB, block estimate
     - job 0
   * - ``block_oqpsk_skew``
     - 2%, 20 dB, block estimate with BLK_MIN = 48, sampled a quarter of a symbol early
     - job 3 (limit 5), nu within 0.2% of the offset after job 6

The first job of each unit test has timing_lock = 0, so its FLL runs on the realigned symbol.

Neither angle-difference detector is unbiased on OQPSK. Far from lock the angle of w carries the other
rail's transitions, and the unit stimulus, whose transition samples have the magnitude of a symbol, makes
the wrapped differences lopsided, so fd on w is biased even at exact timing. The recommended setting
therefore takes the block estimate alone (FLL_EN = 0, BLK_EN = 1), as on the other modulations. Its
fourth-power angle keeps its gain at every sampling phase, while the detector vector loses most of it
away from the rail centres.

With FLL_EN = 1 the FLL runs on the realigned symbol before timing lock, because its detector does not
need the timing, and it moves to the detector vector once the token reports timing lock. In lock, a rail
without a symbol (the Q rail of a unique word) is left out of the vector, so the BPSK unique word does
not pull the phase; without this rule ``dv/top/system:oqpsk_1pct`` and ``oqpsk_steps_*`` wrote unflagged
frames with wrong bits a few symbols after a unique word.

Cycle slips
~~~~~~~~~~~

On BPSK, QPSK and 8PSK every stable point of the PLL is a constellation point, so a slip of the loop
leaves the carrier turned, and the next unique word or pilot check finds the rotation and flags SLIP.
On OQPSK the binary rule makes only 0 and 180 degrees stable, and the timing loop can move half a
symbol, so the loops can turn the carrier by a quarter turn and back without any check seeing a
rotation. The stage therefore measures the movement of the loop's own phase on OQPSK jobs and reports
a large one as a slip. The movement leaves out the feedback rotations, which nzc_frame has flagged
already, and the nominal frequency. Windows of 128 symbol centres are used, symbol centres i = 0 to 127
and 128 to 255 of the job. With dP, dI and dF of each symbol centre (Loop filter):

.. code-block:: text

   at the window's first centre:   F = 0, V = 0, H = 0, L = 0, start = lock
   every centre of the window:     F = sat32(F + dI + dF),  V = (V + dP + 2 F) mod 2^32
                                   u = V[31:24] (signed, 2^-8 turn),  H = max(H, u),  L = min(L, u)
   at the window's last centre:    x = H - L
                                   y = max(0, carry + H) - min(0, carry + L)
                                   slip = (start and x >= 36) or (locked and y >= 40)
                                   carry = slip ? 0 : u,  locked = start

lock is the flag as it stood before the centre's own update. x is the excursion of the movement over
the window, the window's start counting as 0, and y is the excursion over the window and the one
before, which enters by its end value carry. 36 and 40 are 51 and 56 degrees. A clamp of F counts one
in ``carrier_regs_sat``. carry and locked belong to the window before, also across a job boundary, so a
slip split between two windows is found, and a slip is not reported twice by the pair that follows it.
The stage sets ``evt.carrier_slip`` on the output sample at position 272, seventeen positions after
symbol centre 127, when the first window of the job finds a slip. A slip found by the second window
sets slip pending, and the stage then sets ``evt.carrier_slip`` on the output sample at position 1 of
the carrier's next job. nzc_frame flags the open or held frame SLIP and reports the slip event (Frame
stage, Stage events). BPSK, QPSK and 8PSK jobs measure nothing and save carry, locked and pending as 0.
A pending slip is reported in the next job whatever its modulation.

The excursion finds a turn that returns within one window, which leaves u near 0 at the window's end.
The pair threshold finds a quarter turn whose movement of about 46 splits into two windows of about 23,
which a test of the end values against 36 and of their sum against 48 missed.

The thresholds were checked on the C model of the whole chain, run by hand outside the make targets on
the cases ``top_oqpsk_quarter_back`` and ``top_oqpsk_quarter_twice`` (seeds 61 to 63) and
``top_oqpsk_1pct`` (seeds 24 and 25), with the carrier started at stream beats 1,908 and 2,811. From
symbol 3,000 on and outside the 3,000 symbols after each step, the locked windows gave x <= 22 and
y <= 26, except after the second step of seed 61, where the loops keep moving and the end-value rule
also reported slips. Against the end-value rule the excursion rule reported ten more slips in the 16
runs, each within 900 symbols after a step or in that stretch of seed 61. On the stimulus of the unit
tests at 10 dB and 1% offset with the gains of Loop settings (30 seeds of 28 jobs) the end-value rule
reported 6 slips and the excursion rule 7, the one more in the job in which the loop first locked.

The unit tests ``slip_oqpsk_90`` and ``slip_oqpsk_neg90`` of this stage (``make test``) turn a locked
OQPSK carrier by +90 and -90 degrees at exact symbol timing and require a slip event, which the first
reports from both windows, one of them after its job. ``slip_oqpsk_clean`` (10 dB) and
``slip_oqpsk_clean_14db`` require none. Three tests at 40 dB with KP = 4 and KI = 16, gains at which the
loop follows the stimulus phase closely, turn the carrier slowly and require a slip event, where the
end-value rule reports none on the same stimulus: ``slip_oqpsk_straddle`` turns it by 64 degrees over
60 symbols across the boundary of the job's two windows, ``slip_oqpsk_straddle_job`` the same across
the job boundary, and ``slip_oqpsk_return`` by 60 degrees over 20 symbols and back 50 symbols later,
within one window. ``slip_oqpsk_clean_fast`` requires none at those gains without a turn.
``dv/unit/frame:carrier_slip`` and ``carrier_slip_mid`` place the event on a symbol centre and on a mid
sample and compare every record and status with the C model.

State word 2 (saved and loaded only when NZC_HAS_OQPSK = 1) holds d_510.re in [15:0], d_511.re in
[31:16], d_511.im in [47:32], s in [48], the slip fields in [58:49], the hold count in [60:59]
(Frequency hold), the turn flag in [61] and the turn direction in [62] (Quarter turns). It is written for every job, and zero when the job is not OQPSK.

Quarter turns
~~~~~~~~~~~~~

After a 90-degree step of a locked OQPSK carrier whose timing stays, the centres of each rail fall at
the other rail's instants. The detector vector then sits at the unstable point of the binary rule, and
the checks of nzc_frame see only transition samples. The metric mt (Timing error and metric) is strongly
positive with the rails at their own instants and strongly negative after such a step, so a carrier
locked under a held frame position (Frequency hold) is turned by a quarter turn by the stage itself when
mt sums below zero over a window of 16 symbol centres. Window w holds the symbol centres i = 16 w to
16 w + 15 (positions 32 w + 1 to 32 w + 31), and mt is formed at every symbol centre from position 3 on,
including those after position 487, which send no timing error:

.. code-block:: text

   at i mod 16 = 0:             Q = 0, V = 0, E = 0
   every centre with p >= 3:    Q = Q + mt_p                         (22 bits signed, exact)
                                V = V + |d_(p-2).re| + |d_(p-3).re| + |d_(p-1).im| + |d_(p-2).im|
                                                                     (22 bits unsigned, exact)
   every centre:                E = E + e                            (20 bits signed, exact)
                                if L = 255: t = 0
   at i mod 16 = 15:            turn = held and lock and Q < -(V >> 4) and V >= 16 REF and not t
                                back = E < 0
                                if turn: t = 1, b = back

e is the phase error of the centre (Phase detector), so the window's last centre counts in E, and a
known symbol counts as well, since the OQPSK loop takes known symbols (Known symbols). L, held and lock
are the score and the flags as they stood before the centre's own update, the values that the loop
filter uses, and a centre whose L is 255 clears t before its own turn test. The turn goes the way that the phase errors of the window push the loop, towards the
next stable point of the binary rule. Crossed rails give Q of about -V / 8, while a loop that still
pulls in during acquisition, with the rails half-way, gives Q near zero of either sign, so the margin of
V / 16 keeps such a window from turning. V also keeps a fading carrier from turning.
A carrier at the AGC target gives V of about three times 16 REF (REF of Configuration words), while in a
fade the samples fall to the level of the noise, and the lock flag and the hold stay up for several
hundred symbols before the loss of signal is reported. Without the level, the rail metric of the noise
turned such carriers. t, the turn flag, blocks a further turn until the lock score has
been back at 255. Clean tracking after a step brings the score there within a few hundred symbols, but a
frequency step under a held frame position runs the phase through windows of negative metric again and
again, and turns after each of them would keep the lock flag up and with it the hold, so the FLL and
the block estimate would never take the new frequency. t and b, the direction of the last turn, are
saved in state word 2 and loaded with it, and are 0 in the initial state and when state word 2 is read
with a double-bit error. A quarter rotation that nzc_frame reports while t is set does not toggle the
rail swap (Rail swap). A turn of the
symbol centre at position p:

- adds 2^30 to theta, or -2^30 when back = 1, at position q = p + 22, together with the dP of that
  centre (Loop latency). It is no part of dP, so the movement of Cycle slips leaves it out.
- turns the kept samples d_(q-4) to d_(q-1) the same way, (re, im) to (im, ~re), or to (~im, re)
  when back = 1, which never saturates. A quarter and a half turn that land at the same position
  commute.
- sets ``evt.carrier_slip`` on the output sample at position p + 17. For p = 511 it sets slip
  pending instead, which is reported at position 1 of the carrier's next job (Cycle slips).

The turn of p = 511 lands at q = 533, after the job's last position, so it is included in theta_save
and turns the saved d_510 and d_511. A turn that goes the way of the step restores the carrier. One that
goes the other way leaves the carrier turned by 180 degrees, the other stable point of the binary rule,
and nzc_frame finds r = 4 at its next check.

nzc_carrier_oqpsk registers mt at every symbol centre in stage 7 and adds it to Q in stage 8. The
window's last centre and the sign of Q travel ten stages beside the CORDIC to stage 19 of
nzc_carrier_loop, which sums e beside them and sends the turn and back as pulses in stage 20, that is in cycle C + 20 when position p
enters in cycle C. The pulse adds 2^30 to the phase increment of stage 21 and reaches the kept samples
after the seven cycles of the half turn, in cycle C + 27, as d_(p+21) leaves stage 6. q is odd, so the
detector vector formed in that cycle from d_(q-2) and d_(q-1) takes both samples turned. The job is
captured in cycle C + 23 after position 511, before its turn reaches the kept samples, so the saved
history takes a turn that is still in flight. nzc_carrier_slip takes the pulse beside the stage-20 terms
of the same centre. Builds without OQPSK have neither the window sum nor the turn.

The unit tests ``turn_oqpsk_90`` and ``turn_oqpsk_neg90`` (``make test``) announce a known span in every
job of an OQPSK carrier at 1% offset and 14 dB, so the carrier is held, and step its phase by +90 and
-90 degrees at position 200 of job 10, at exact symbol timing. They require the hold before the step, a
slip event in job 10 or 11, every realigned symbol from 48 symbols after the step to the end within 45
degrees of the transmitted symbol or of its opposite, nu within 0.05% of the symbol rate of its value
before the step at the end of every job from job 10 on, at least one turn, and every output and saved
word equal to the C model. Without the turns the same stimulus left 57 and 35 symbols off their points
and moved nu by 0.19% of the symbol rate. ``turn_oqpsk_check`` and ``turn_oqpsk_check_neg`` add a pulse
for a check ending at position 301 of job 10, after the turn, that reports the quarter rotation of the
step, and require the same. Had that rotation toggled the rail swap, 676 and 663 of the 1,388 symbols
after the step would have been off their points. ``turn_oqpsk_clean`` (10 dB), ``turn_oqpsk_clean_14db`` and
``turn_oqpsk_clean_fast`` (40 dB, KP = 4 and KI = 16) hold carriers without a step and require no turn
and no slip. ``hold_oqpsk_freq_step`` (Frequency hold) holds a carrier through a frequency step of 0.5%
of the symbol rate, which the turns alone would follow without ending the hold. The tests of Acquisition
and Cycle slips announce no known span, so neither the hold nor a turn arises there.

Assertions
----------

The bound checker ``nzc_carrier_sva`` checks: exactly seven cycles from every input beat to its output beat
with the same control bits, context requests held stable until accepted, writes to state words 0 to 2
only, no sample while a load is outstanding, feedback only for the carrier held and only before its
capture, no capture while the previous write-back is unfinished, a saved report only for a carrier
whose job ended in the stage and has not been reported yet, no block term in a cycle that
carries a symbol's loop increment, no FLL increment and no block term while held is set, an error to
nzc_eq only twelve cycles after a sample entered,
OQPSK timing feedback only fourteen cycles after a sample entered, a slip event only on a sample, and
no symbol centre entering two cycles after a feedback pulse, the cycle in which its known span
reloads the countdown. For the frequency hold it checks that held rises only at a locked symbol centre of
an OQPSK job under a held frame position or at a load, that a symbol centre without a held frame position
or of another modulation clears it, and that the hold count never reaches 2 and follows the capture rule.
It also checks that a quarter turn comes only at the last symbol centre of a window of an OQPSK job, with
the carrier locked and held. The bound checker ``nzc_carrier_oqpsk_sva`` checks that at most one rail swap is in flight and that the
swap changes only at a load or when a swap pulse has run through its delay. The bound checker
``nzc_carrier_quad_sva`` checks that the normalized window keeps the sign of each part and has its
highest significant bit at bit 14 unless both parts of the window are 0 or -1.

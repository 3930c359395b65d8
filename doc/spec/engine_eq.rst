Equalizer stage
===============

nzc_eq is stage 3 of the symbol engine. It is an 11-tap complex FIR equalizer at two samples a symbol
between nzc_timing and nzc_carrier. The taps adapt by the constant modulus algorithm (CMA) during
acquisition, from the equalizer's own symbol centres, while the input level suits the CMA modulus, and by
decision-directed LMS once the carrier loop is locked, from the error that nzc_carrier returns. A bound on the tap energy and on the error power
detects divergence, and so does a main tap that has left the centre. The taps then return to a single
centre tap and CMA starts again. A leak pulls
the imaginary rail of the centre tap towards zero, so that the carrier loop holds the carrier phase and the
taps do not turn with it. The stage is present when NZC_HAS_EQ is 1. Every sample of the stream is filtered and passed on, so the stream format
and spacing are the same at the output as at the input.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 40 8 52

   * - port
     - dir
     - meaning
   * - ``timing_eq_valid``, ``timing_eq_sample``, ``timing_eq_token``
     - in
     - stage stream and token sideband (Symbol engine, Stage stream)
   * - ``eq_carrier_valid``, ``eq_carrier_sample``, ``eq_carrier_token``
     - out
     - the same stream, equalized, ten cycles later
   * - ``carrier_eq_err_valid``, ``carrier_eq_err``
     - in
     - decision-directed error of the sample that left the stage twelve cycles earlier
   * - ``eq_ctx_req_valid``, ``eq_ctx_req``, ``ctx_eq_req_ready``
     - out, out, in
     - requests on the EQ bank
   * - ``ctx_eq_rsp_valid``, ``ctx_eq_rsp``
     - in
     - read responses, three cycles after acceptance
   * - ``eq_engine_saved_valid``, ``eq_engine_saved_carrier``
     - out
     - the carrier's state has been written back
   * - ``eq_regs_sat``
     - out
     - values saturated this cycle

Stream and latency
------------------

Every beat at the input (token or sample) leaves the output exactly NZC_EQ_LATENCY = 10 cycles later with
the same tok, last and sym bits and the same token sideband. A token beat carries zero data. Sample data
is replaced by the filter output, and the event bits ``evt.eq_div`` and ``evt.eq_acq`` are set by the
stage (below) while ``evt.carrier_drop`` and ``evt.carrier_slip`` are passed through. Positions p = 0
to 511 are the sample indices of the job. Because the samples of a job arrive in consecutive cycles, a latency in positions is also a
latency in cycles, and position p + k below names the cycle k cycles after sample p entered the stage,
also beyond position 511.

Filter
------

The filter is causal across jobs. Output p is

.. code-block:: text

   f_j     = min((w_j + 2^4) >>> 5, 32767)                      (each rail, j = 0 .. 10)
   acc.re  = sum_j f_j.re * x[p-j].re - f_j.im * x[p-j].im      (exact, 36 bits)
   acc.im  = sum_j f_j.re * x[p-j].im + f_j.im * x[p-j].re
   y[p]    = sat16((acc + 2^12) >>> 13)                          (each rail)

w_j are the taps in effect for position p (21 bits signed per rail, 1.0 = 2^18), f_j their rounded top
16 bits (1.0 = 2^13), and x[p-j] for p - j < 0 the carrier's last input samples of its previous job,
x[-1] the newest. ``>>>`` is an arithmetic shift right and sat16 clamps to -32768 .. 32767. Each
saturation of a rail of y counts one in ``eq_regs_sat``.

A fresh job starts with a zero delay line and the centre tap w_4 = 1.0 (2^18 on the real rail, every
other rail 0). The content delay of the centre tap is NZC_EQ_CENTRE = 4 samples, two symbols, so the sym
parity of the stream is kept.

The tap count of nzc_eq_filter and nzc_eq_update is a parameter (``TAPS``) so that they can be laid out at
a reduced size, and the stage always instantiates them with the 11 taps of NZC_EQ_TAPS.

Adaptation slots
----------------

An adaptation slot is a position q that can update the taps: every odd q for BPSK, QPSK and 8PSK, and
every q for OQPSK, in each case only q <= 499. nzc_carrier returns the error of sample q in cycle
q + NZC_EQ_ERR_DELAY + NZC_EQ_LATENCY = q + 22, and the stage pairs it with the regressor of that sample
(x[q] to x[q-10]). For OQPSK the error of odd q is the I-rail error and that of even q the Q-rail error,
each rotated back into the equalizer's output frame, so every rail is updated at its own instant. The
errors of samples 500 to 511 are discarded in every case. With back-to-back jobs they would arrive after
the token of the next job has left the stage, and discarding them whatever the spacing keeps a job's taps
independent of the scheduling. An error in a cycle that is not a slot of the current job is ignored.

The slots are processed one at a time in position order. For slot q, unless it is dropped (Divergence)
or the job carries loss of signal (Loss of signal), in this order:

.. code-block:: text

   if an error arrived for q and q is odd:
     run_dd = dd ? min(run_dd + 1, 255) : 0
     run_nd = dd ? 0 : min(run_nd + 1, 255)
   if mode = CMA and DD_EN and run_dd >= DD_ON:   mode = DD, acq = 0
   else if mode = DD and run_nd >= DD_OFF:         mode = CMA
   if mode = DD:   update with e = err and s = MU_DD if an error arrived for q and dd = 1,
                   held if known = 1 or (DD_GATE > 0 and |err.re| + |err.im| >= 2^(10 + DD_GATE))
   if mode = CMA:  update with e = e_cma(q) and s = MU_CMA if CMA_EN, ok(q) = 1, q is odd and the job is
                   not OQPSK
   for OQPSK:      no update unless q mod 4 is 1 or 2

ok(q) is the level flag of the quarter before slot q (Input level). dd is the carrier loop's lock flag that
comes with the error, and known marks a unique-word or pilot
symbol that nzc_frame has announced (Carrier stage, Known symbols). The switch to decision-directed
updates therefore needs DD_ON consecutive locked symbols, and DD_OFF consecutive unlocked symbols return
the stage to CMA. In DD mode a symbol with dd = 0 does not update the taps. A held update leaves the taps
unchanged (it does not leak either) and counts no clamp, but is an update in every other respect (its
error power enters P). The hold keeps the taps away from decisions that cannot be right. The unique word
and the pilots are BPSK symbols on the real axis, and nzc_carrier decides a QPSK symbol on a diagonal, so
their error is about 0.77 REF with a random imaginary sign. Left to update, the 64 symbols of a unique
word turned the constellation by up to 30 degrees before the payload began (``dv/top/system:qpsk_two``),
because the real axis is not a stable point of a QPSK decision-directed loop. From the detection of a
unique word on, such symbols carry known = 1. Before frame lock, and after a phase step until the slip is
corrected at the next check, payload decisions can be wrong as well, and DD_GATE holds their large errors,
so the gate stays. On OQPSK the stage makes no CMA updates, so the taps stay where they were loaded (the
centre tap for a new carrier) until DD mode starts, and the lock flag is counted at the I-rail slots only.

An OQPSK symbol updates one rail. The I-rail error of q = 4k + 1 and the Q-rail error of q = 4k + 2
update the taps, and the errors of q = 4k + 3 and 4k + 4 count the lock flag and run the mode rule only.
An update takes the update multipliers for two cycles, so the stage makes at most one update every two
positions. Each rail is still paired with its own regressor, so the updates do not pull the taps away from
a flat channel, and the rails alternate, so neither is favoured. A Q-rail update starts one position late
and is treated as the update of position q + 1 (its update position) in every rule that follows.

CMA error
---------

The CMA error of slot q is formed from the stage's own output y = y[q], a symbol centre:

.. code-block:: text

   pw      = y.re^2 + y.im^2                       (unsigned, 32 bits)
   d       = CMA_R2 - pw                            (signed, 33 bits)
   k       = sat16(d >>> 12)
   e.re    = sat16((y.re * k + 2^14) >>> 15)
   e.im    = sat16((y.im * k + 2^14) >>> 15)

Saturations of k and e clip the error and are not counted.

Input level
-----------

CMA updates wait while the input is too strong for the CMA error. The stage sums the input power at the
symbol centres over each quarter of the job, positions 128b to 128b + 127 (b = 0 to 3):

.. code-block:: text

   L_b   = sum over odd p of the quarter of ((x[p].re^2 + x[p].im^2) >> 6)     (unsigned, 32 bits)
   ok_b  = L_b <= CMA_R2 + (CMA_R2 >> 1)                                      (bound of 33 bits)

A slot q of quarter b = q >> 7 takes ok(q) = ok_(b-1). For b = 0 this is the flag of the last quarter of the
carrier's previous job (state word 7), which is 0 in the initial state, so the first quarter of a new carrier
makes no CMA update. The level is measured in every job, also in a job with loss of signal or without CMA.

The AGC moves its gain by at most 1/16 a block (Symbol engine, AGC), so a carrier that starts several dB
above the AGC target reaches the stage too strong for a job or more. At 6 dB above it, k saturates on most
symbols, and CMA updates move the main energy of the taps away from the centre tap to a filter with another
delay, which decision-directed mode then keeps. With the recommended settings L_b settles near 0.83
CMA_R2, so the bound lies about 2.6 dB above the settled level. Below it the CMA error stays small, so a
carrier that starts weak needs no wait.

Tap update
----------

An update with error e (16-bit signed rails) and step shift s changes every tap by the error times the
conjugate of its regressor sample, and the imaginary rail of the centre tap also by its leak l:

.. code-block:: text

   g_j.re  = e.re * x[q-j].re + e.im * x[q-j].im             (exact, 33 bits)
   g_j.im  = e.im * x[q-j].re - e.re * x[q-j].im
   d_j     = (g_j + h) >>> s,   h = 2^(s-1) for s > 0, h = 0 for s = 0
   l       = (v + 2^(LEAK-1)) >>> LEAK for LEAK > 0, l = 0 for LEAK = 0
   w_j'    = sat21(w_j + d_j)                                  (each rail but w_4.im)
   w_4.im' = sat21(w_4.im + d_4.im - l)

sat21 clamps to -2^20 .. 2^20 - 1. An update in which any rail is clamped counts one in ``eq_regs_sat``.
The update of update position u is first used by output u + 29 (the update latency): output p uses the
taps after every update of update positions u <= p - 29. The update position is the slot q itself, except
for an OQPSK Q-rail slot, where it is q + 1.

v is w_4.im in the taps of output u + 27, that is after every update of update positions up to u - 2.
Because updates are at least two positions apart, this is the value that the update changes, for every
modulation. Without a gradient the rail settles within 2^(LEAK-1) LSB of zero, because l rounds to 0
below that (0.11 degrees of the centre tap at LEAK = 10).

The leak removes the one direction in which nothing holds the taps. The error that nzc_carrier returns is
the same when every tap is turned by an angle and the carrier loop's phase by the opposite angle, so in
decision-directed mode the common phase of the taps wanders, faster with a larger step, and the carrier
loop follows it. Pulling the centre tap towards the real axis hands the phase to the carrier loop, whose
integrator has the higher gain at low frequency, and leaves every other tap to the gradient. A leak of
every tap towards zero was not chosen, because it also pulls the echo taps away from their solution, by
an amount that grows with the ratio of 2^-LEAK to the step.

Divergence
----------

The stage checks for divergence at the ends of the two halves of a job, p_d = 255 and p_d = 511, each
check covering 128 symbols that end at p_d:

.. code-block:: text

   E_j = f_j.re^2 + f_j.im^2              (taps of output p_d, unsigned, 31 bits)
   E   = sum_j E_j                         (unsigned, 35 bits)
   M   = E_j > E_4 for some j != 4         (the main tap has left the centre)
   P   = sum over the slots q of the half with q mod 256 < 224 that updated the taps
         of (e.re^2 + e.im^2) >> 8        (unsigned, 32 bits, the update's error e)
   div = DIV_EN and (E > TAP_LIMIT * 16 or P > ERR_LIMIT or M)

The error power covers the first 224 positions of the half (112 symbols), because the errors of its last
symbols arrive after the check. P starts at 0 in every half.

M catches a content delay that has moved away from NZC_EQ_CENTRE. A stream gap or an overflow shifts the
samples of a carrier by part of a symbol while the timing loop and the taps keep their state, and the
updates can take up the shift by moving the main energy of the taps to another tap, where nothing else
returns it. Two taps move the frame timestamps by a symbol (Frame stage, Timestamp), and an odd number of
taps also loses the sym parity. The taps are therefore reset to the centre tap whatever moved them, and the
timing loop takes up the shift. The check assumes that the equalized symbol is carried by the centre tap,
where the timing loop places it, as on the channels of Loop settings. When div is 1:

* output p_d carries ``evt.eq_div``;
* the outputs from p_d + 9 on use the centre tap, with the updates of later slots on top;
* the slots p_d - 20 to p_d + 8 are dropped: they neither count the lock flag nor update the taps, and
  an update whose update position lies in that range is dropped as well (the Q-rail slot p_d - 21);
* mode = CMA, run_dd = run_nd = 0, acq = 1, and DIV_COUNT is incremented (it stays at 65535).

``evt.eq_acq`` is the acq flag of output p: set from output p_d on after a divergence, and cleared by the
switch to DD mode of slot q from output q + 15 on. nzc_frame turns ``eq_div`` into the job status
eq_reset and flags every frame that overlaps the 128 symbols ending at it, and every frame with an
``eq_acq`` symbol (Frame stage). A fresh job starts with acq = 0.

Loss of signal
--------------

A job whose flags carry loss of signal (flags.los) starts from the centre tap in CMA mode. At its
activation the taps are set to the initial taps, mode = CMA and run_dd = run_nd = 0, while acq, DIV_COUNT
and the delay line are loaded as saved. No slot of the job is processed, so the lock flag is not counted,
no update is made and the error power stays 0, and neither divergence check fires. The filter runs on the
centre tap and passes the noise through with a delay of NZC_EQ_CENTRE samples. The taps therefore stay at
the centre tap for as long as the jobs are flagged, and the first job after the return restarts CMA from it,
with DD mode following after DD_ON locked symbols as at the start of a carrier.

The nzc_mf gain is held in the same jobs (Symbol engine, AGC). CMA on noise drives the taps to a filter
that fits no channel, and the taps of the last job before the fade need not fit the channel after it, so
the stage starts again from the centre. The gain hold is what shortens reacquisition, because a gain taken
on noise saturates the first jobs after the return. Carrier 0 of ``dv/top/load:events`` (QPSK at
50 Msym/s, 3,000 symbols without signal) lost two frames after the return and regained frame lock 3,914
symbols after it with neither hold. With the taps held and the gain adapting it lost no frame but regained
frame lock only 4,942 symbols after the return. With both holds it loses one frame and regains frame lock
2,668 symbols after the return.

Context swap
------------

The stage loads the configuration and state of a job into a second register set from the job's token
on, and activates it once the loads have completed and the previous job has been saved. The previous
job's last update lands in cycle 511 + 17, so its state is written back from that cycle on, straight
from the working registers, which do not change until the activation. Loads are issued in word order,
configuration words 0 to 2, then state words 0 to 12 (none when the job is fresh), one a cycle while
the bank is ready, and they take precedence over the saves of the previous job.
``eq_engine_saved_valid`` pulses with the carrier in the cycle after its last state write is accepted.
A close job loads and saves nothing and reports saved 19 cycles after its token, or once the write-back
of the previous job has finished.

A fresh job, and a job with a double-bit error on any of its EQ state reads, start from the whole initial
state. A configuration word with a double-bit error is used as read.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - words per job
     - configuration loaded
     - state loaded
     - state saved
     - bank accesses
   * - EQ
     - 3
     - 13 (0 when fresh)
     - 13 (0 for close)
     - 29

Both engines together need 58 bank cycles a job boundary. With back-to-back jobs on both engines and the
tokens in the same cycle T, each engine has a request pending in every cycle from T + 1 until its last
save, and the bank grants one request a cycle, so all 58 are served in cycles T + 1 to T + 58. The later
engine activates its new job in cycle T + 59 at the latest, before the first sample at T + 64, and the bank
is busy for at most 58 consecutive cycles, within the 64 that the register port's starvation guard allows.

.. list-table:: Initial state
   :header-rows: 1
   :widths: 40 60

   * - field
     - value
   * - taps
     - w_4 = 2^18 + 0j, every other tap 0
   * - delay line
     - 0
   * - mode, acq, run_dd, run_nd, DIV_COUNT, level
     - 0 (CMA)

Configuration words
-------------------

Bits not listed are reserved, written as zero and ignored.

.. list-table:: EQ bank configuration
   :header-rows: 1
   :widths: 10 18 14 58

   * - word
     - field
     - bits
     - format and meaning
   * - 0
     - CMA_R2
     - [31:0]
     - unsigned, CMA modulus in LSB^2 of the output
   * - 0
     - MU_CMA
     - [36:32]
     - right shift of the CMA update
   * - 0
     - CMA_EN
     - [37]
     - 1 lets CMA update the taps
   * - 0
     - DD_GATE
     - [39:38]
     - 0 updates on every error, n > 0 holds the updates with ``|e.re| + |e.im| >= 2^(10 + n)``
   * - 0
     - MU_DD
     - [44:40]
     - right shift of the decision-directed update
   * - 0
     - DD_EN
     - [45]
     - 1 allows the switch to DD mode
   * - 0
     - DIV_EN
     - [46]
     - 1 enables the divergence checks
   * - 0
     - DD_ON
     - [55:48]
     - consecutive locked symbols that start DD mode
   * - 0
     - DD_OFF
     - [63:56]
     - consecutive unlocked symbols that return to CMA
   * - 1
     - TAP_LIMIT
     - [31:0]
     - unsigned, tap energy bound in units of 16 LSB^2 of f
   * - 1
     - ERR_LIMIT
     - [63:32]
     - unsigned, bound of P
   * - 2
     - LEAK
     - [3:0]
     - 0 turns the leak off, n > 0 pulls the centre tap's imaginary rail towards zero by 2^-n an update

State words
-----------

.. list-table::
   :header-rows: 1
   :widths: 14 22 14 50

   * - word
     - field
     - bits
     - format
   * - 0 to 7
     - taps
     - [21k+20:21k]
     - rail r = 3 x word + k (k = 0 to 2, r = 0 to 21): w_(r/2).re for even r, w_(r/2).im for odd r,
       21 bits signed
   * - 7
     - mode
     - [21]
     - 1 = DD
   * - 7
     - acq
     - [22]
     - CMA after a divergence
   * - 7
     - run_dd
     - [30:23]
     - consecutive locked symbols
   * - 7
     - run_nd
     - [38:31]
     - consecutive unlocked symbols
   * - 7
     - DIV_COUNT
     - [54:39]
     - divergences of the carrier, saturating
   * - 7
     - level
     - [55]
     - ok of the job's last quarter
   * - 8 to 12
     - delay line
     - [31:0], [63:32]
     - word 8 + i holds x[-(2i+1)] in [31:0] and x[-(2i+2)] in [63:32], each nzc_cplx_t

Unused bits of a state word are written as zero.

Loop settings
-------------

The recommended step sizes, gates and leak are those of Loop settings (Symbol engine). DD_GATE = 2
holds errors beyond about half of REF = 8,000, which a QPSK symbol within 15 degrees of the real axis, or
45 degrees or more off its point, always has and a payload symbol at an Es/N0 of 16 dB or more rarely
has. LEAK = 10 pulls the centre tap's phase back with a time constant of 1,024 updates (four jobs). With
the recommended setting a 50 Msym/s QPSK carrier at an Es/N0 of 16 dB with echoes at T/2 (-6 dB, 180
degrees) and T (-6 dB, 0 degrees) delivers 14 records over 70 jobs, 12 of them unflagged, and its 13 frames
matched to the transmitted ones carry 1 symbol error in 13,312 payload symbols (7.5 x 10^-5). The C model
of the same jobs without the equalizer delivers 2 frames with 157 wrong symbols in 2,048
(``dv/top/engine_model_eq:multipath``).

The leak was measured at the unit level (``dv/unit/eq:drift_leak``). With MU_DD = 12 there, the centre
tap's phase wandered to 4.2 degrees without the leak and stayed within 1.0 degree with LEAK = 10, at the
same MER of 20.5 dB. The leak does not make a larger step usable. With MU_DD = 13 on a channel with echo
phases of 40 and -70 degrees the taps wandered in DD mode and the symbol error rate was 0.30, and that
case has not been run with the leak. At MU_DD = 16 the engine-level runs below print the same symbol
error counts with LEAK = 10 as with LEAK = 0 (measured with the engine testbench's LEAK changed), so at
that step the drift was too slow to cost symbols.

Pipeline
--------

The filter takes one cycle for the delay line, one for the 44 products, five for the adder tree, one for
the rounding add and one for the shift and saturation, and the output register makes ten. The update
pipeline starts from the error port in cycle q + 22: the slot rules and the regressor select (q + 23),
then for update position u the products, the sums, the shift and clamp of the step, the leak and the tap
add (u + 28). The update shares 22 multipliers over two cycles. The first cycle (u + 24) forms e.im x.re
and e.re x.im for every tap, the second (u + 25) forms e.re x.re and e.im x.im with the error rails
swapped in their operand register, and one adder per tap takes the difference and then the sum, so the
imaginary half of the gradient runs one stage ahead of the real half through the sums and the shift. The
imaginary step passes the leak stage, and the real step goes from the shift straight to the tap add, which
adds both rails in cycle u + 28. An OQPSK Q-rail slot waits one cycle in a holding register and takes its
regressor one entry deeper in the delay line (34 entries), so it runs as the slot of position u = q + 1.
The rounding half h is not added. The step is truncated and the bit below its shift enters the tap add as
its carry, which gives the same d_j with one add fewer. The leak stage reads v from the tap register,
shifts it by LEAK and subtracts it from the step of w_4.im as its complement, with the inverted rounding
bit as the carry. The new taps are in the register from cycle u + 29, their rounded copy from u + 30,
where they meet the products of output u + 29. The level sum takes five cycles from the input (an input
register, squares, their sum, the accumulation and the comparison), and the slot rules read the flag of each quarter from a
register of its own, which the next job's activation clears. Each stage holds one 16 by 16 multiply or one
add of at most 36 bits and a select. The tap energy of a check is summed in a tree of the same depth from
the rounded taps of output p_d, and the check is decided in cycle p_d + 7, so the reset of the taps is
written at the end of cycle p_d + 8. Each E_j is compared with E_4 in the cycle after it is formed, and
the OR of the comparisons waits in two registers to meet the sum.

Assertions
----------

The bound checker ``nzc_eq_sva`` checks: exactly ten cycles from every input beat to its output beat
with the same control bits, exactly 512 samples after an ordinary token and none after a close token,
context requests held stable until accepted, writes to state words 0 to 12 only, no sample before the
job's context is active, an error only twelve cycles after an output sample, a saved report only for a
carrier whose job ended in the stage, no wrap of the error power, tap energy and input level sums, no update started
in two consecutive cycles, and no update arriving in the cycle in which a late Q-rail update starts.

Verification
------------

The unit testbench in ``dv/unit/eq`` streams jobs of two carriers through the stage as nzc_timing sends
them (a token, 63 idle cycles, 512 samples, the next token at once) and stands in for the context bank and
for nzc_carrier. The C model runs each job when its token enters. The testbench compares every output
sample with its event bits, the tap register in the cycle each sample enters (so every tap update is
checked at the position where it must first apply), every state word written back, the saved reports and
the saturation count. At every check of a carrier with DIV_EN, eq_div must be set when a tap of the tap
register holds more energy than the centre tap, by the rule of Divergence computed in the testbench.
The decision-directed error is formed from the model's output with the ideal carrier phase and driven
twelve cycles after each output sample, also for samples 500 to 511, which the stage must ignore. The errors of the last 8 of every 128 symbols carry known = 1, as a known span
would, and their updates must be held. The stimulus is a PSK stream at two samples a symbol through a channel with echoes at
T/2 and T (the second carrier has none) at an Es/N0 of 20 dB.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - run
     - stimulus and checks
   * - cma
     - QPSK, CMA only, 16 jobs
   * - dd
     - CMA, then DD once the lock flag has been set for 24 symbols, a 40-symbol gap in the lock flag that
       returns the stage to CMA, 24 jobs, DD_GATE = 1; at least 1,000 updates in DD mode and 10 held
   * - oqpsk_dd
     - OQPSK with per-rail errors at odd and even positions, no CMA updates, DD from symbol 100
   * - div_step
     - a step shift of 4 on the first carrier drives the tap energy over TAP_LIMIT: divergence, reset
       and CMA restart in every half, with eq_div and eq_acq compared; the second carrier keeps its taps
   * - div_channel
     - DD tracking with DD_GATE = 2, then a change of the echoes at sample 2,400 drives the error power
       over ERR_LIMIT; at least 10 held updates
   * - clamp_bpsk_8psk
     - BPSK and 8PSK with step shifts of 1, which clamp taps and count the clamps
   * - swap_events
     - context bank ready 60% of cycles, a fresh job, a double-bit error on a state read (whole initial
       state) and a close job among 20 back-to-back jobs
   * - one_carrier_gaps
     - one carrier, 100 idle cycles between jobs, bank ready 80%
   * - reset_mid
     - reset for five cycles at sample 300 of job 5: no output, request, saved report or saturation while
       reset is asserted, the next token in the first cycle after it, and every carrier restarted with a
       fresh job and compared again (the saturation total is not compared in this run, because the model
       does not predict the count of the cut job)
   * - drift_leak
     - both carriers on the same channel, symbols and noise, with a carrier loop in the testbench (PI, gains
       2^-6 and 2^-13 a symbol) whose error is rotated back into the stage's output frame, MU_DD = 12, a
       40 degree phase step at symbol 1,600 in DD mode, 200 jobs each; LEAK = 0 on the first carrier and
       10 on the second. The centre tap's phase at the end of every job from job 12 on must stay within
       2 degrees on the second carrier and must exceed 3 degrees at some job on the first
   * - oqpsk_div
     - the channel change and settings of div_channel on OQPSK, DD from symbol 100 and ERR_LIMIT =
       0x00100000: divergences in DD mode, including the dropped late Q-rail update of slot p_d - 21
   * - los_restart
     - the run dd with jobs 10, 12 and 14 of the first carrier flagged LOS: the tap register must hold the
       centre tap at every sample of those jobs and at the first sample of the carrier's next job, and the
       errors driven during them must be ignored
   * - level
     - CMA on QPSK with the first carrier's amplitude starting 8 dB high and falling by 15% a job to its
       nominal value, as the gain of an AGC would: at least 500 CMA slots that wait for the level and
       1,000 CMA updates
   * - oqpsk_los, div_los
     - the same on the OQPSK stimulus of oqpsk_dd (jobs 6 and 8) and on the stimulus of div_step (jobs 4
       and 6), where no divergence may fire in a flagged job
   * - main_tap
     - QPSK on channels without echoes, DD from symbol 200 with MU_DD = 10 and both limits at their
       maximum; one sample of the first carrier's stream is left out at sample 3,000, as a stream gap
       shifts it, and the updates move the main tap: at least one check finds it off the centre, and
       every divergence has it off the centre
   * - dd_leak, oqpsk_leak, div_channel_leak
     - the runs dd, oqpsk_dd and div_channel with LEAK = 4 and 9, 5 and 11, 7 and 15 on the two carriers:
       held updates, the OQPSK leak source and the reset after a divergence with the leak on

At the engine level the test ``dv/top/engine_model_eq`` runs the engine testbench with the equalizer
(both engines, the context store and the C model of the whole engine, decision-directed errors from
nzc_carrier), with every carrier-input sample, LLR entry, record, status and saturation count compared
with the model. Through the whole block, the default build with the equalizer is run by the system,
load, fault and reconfiguration folders of dv/top.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - run
     - stimulus and checks
   * - multipath
     - the channel of Loop settings beside a clean 5 Msym/s QPSK carrier; the symbol error rate of the
       payload against the transmitted frames is printed with and without the equalizer (the second from
       the C model on the same jobs), and the run fails unless the equalizer lowers it
   * - qpsk_two_eq
     - the two carriers of the engine-model test ``qpsk_two`` without multipath, and close jobs
   * - oqpsk_eq
     - the OQPSK carriers of ``oqpsk_slow``, with per-rail errors from nzc_carrier
   * - events_eq
     - ``qpsk_two`` with a discontinuity, a context reset (fresh job), a loss-of-signal flag and close
       jobs, and register reads of the context store during the run

On the channels without multipath these runs print the following symbol errors with the equalizer and
without it at the settings above. The first carrier of ``qpsk_two_eq`` has 0 in 5,120 symbols (5 matched frames) with it and 1
without it. The second carrier of ``events_eq`` has 3 against 0 in 1,024 symbols, and the first 1 against 0
in 5,120.

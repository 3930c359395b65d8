Frame stage
===========

nzc_frame is stage 5 of the symbol engine. It takes the derotated symbol centres of nzc_carrier, finds
and tracks the unique word, checks the phase of every unique word and pilot block, estimates the signal
amplitude and the noise variance, and turns the payload symbols into 6-bit max-log LLRs. It writes LLR
entries, frame records and one JOB_END per job to the DMA and one status word per job to the registers.
The frame position, the record of the current frame and the correlator window are part of the carrier's
context, so a frame, and a unique word, may straddle any number of job boundaries.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 40 8 52

   * - port
     - dir
     - meaning
   * - ``carrier_frame_valid``, ``carrier_frame_sample``, ``carrier_frame_token``
     - in
     - derotated stage stream with its event bits (Stage events), and the token sideband
   * - ``frame_carrier_fb_valid``, ``frame_carrier_fb``
     - out
     - rotation found at a check and the next known span, tagged with the carrier
   * - ``frame_ctx_req_valid``, ``frame_ctx_req``, ``ctx_frame_req_ready``
     - out, out, in
     - requests on the FRAME bank
   * - ``ctx_frame_rsp_valid``, ``ctx_frame_rsp``
     - in
     - read responses, three cycles after acceptance
   * - ``frame_dma_valid``, ``frame_dma_out``
     - out
     - output entries (LLR, REC_LO, REC_HI, JOB_END), at most one a cycle
   * - ``frame_engine_saved_valid``, ``frame_engine_saved_carrier``
     - out
     - the carrier's state has been written back
   * - ``frame_regs_status_valid``, ``frame_regs_status``
     - out
     - one status word per job, with the JOB_END entry
   * - ``frame_regs_sat``
     - out
     - values saturated this cycle

Only symbol centres (sym = 1) are processed. Positions p = 0 to 511 are the sample indices of the job, so
the symbols of a job are the odd positions. Symbol n below is the symbol at position n.

Modules
-------

nzc_frame is built from the modules below. Every module sits directly under nzc_frame unless the table
names its parent. The package nzc_frame_pkg holds the types and tail cycle numbers that they share.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - module
     - function
   * - nzc_frame_align
     - sample position in the job, the seven-cycle alignment of the symbol stream to the synchronizer
       step, and the events of a mid sample carried to the next symbol
   * - nzc_frame_head
     - job head (wait for the previous tail, load, scale, closing step), configuration words, decoding
       of state responses, the saved block sum and the job start actions
   * - nzc_frame_corr
     - sign history, unique-word correlator with the angle of its window (nzc_frame_cordic), and the
       unique-word block sum (an nzc_frame_pilot instance)
   * - nzc_frame_sync
     - frame synchronizer (SEARCH, VERIFY, LOCK, FLYWHEEL)
   * - nzc_frame_pilot
     - pilot block sum and its angle (nzc_frame_cordic)
   * - nzc_frame_feedback
     - rotation and pilot feedback to nzc_carrier, and the rotation of the symbols in flight
   * - nzc_frame_llr
     - derotation, amplitude and power measures, and the LLRs
   * - nzc_frame_scale
     - per-job LLR scale, SNR and noise variance, from the tables of nzc_frame_tables
   * - nzc_frame_stamp
     - timestamp of the first unique-word symbol
   * - nzc_frame_record
     - record holding, the closing slot and the output entries
   * - nzc_frame_estimate
     - amplitude and power estimators
   * - nzc_frame_tail
     - job tail (estimator update, JOB_END, capture), job status and the saturation count
   * - nzc_frame_save
     - packing of the ten state words that are written back
   * - nzc_frame_ctx
     - FRAME bank requests for the loads and the write-back

Frame format
------------

A frame is a unique word of N BPSK symbols, then P payload symbols in chunks of PILOT_SPACING symbols,
each chunk except the last followed by a pilot block of Lp BPSK symbols (also the last when
PILOT_AFTER_LAST is 1). With Lp = 0 there are no pilots. A known symbol with bit 0 is +1 and with bit 1 is
-1 on the real axis. The payload uses the constellations below, labels Gray coded, bit b0 sent first.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - modulation
     - point of label b (b0 the most significant bit)
   * - BPSK
     - (1 - 2 b0)
   * - QPSK, OQPSK
     - ((1 - 2 b0) + j (1 - 2 b1)) / sqrt 2
   * - 8PSK
     - exp(j 2 pi k / 8) with b = k xor (k >> 1)

Correlator
----------

Every symbol shifts its signs into two 128-bit history registers, before anything else happens to it:

.. code-block:: text

   sI = (z.re < 0), sQ = (z.im < 0)                        (z as received from nzc_carrier)
   HI = {HI[126:0], sI}, HQ = {HQ[126:0], sQ}              (bit j: the symbol j places back)
   HC = min(HC + 1, 255)                                   (symbols in the window)

Against the unique word UW (bit j: the UW symbol j places before its last symbol) and the pilot word PW
(the same for the pilot block):

.. code-block:: text

   C_I = N  - 2 popcount((HI ^ UW) & mask(N))              (mask(n): bits 0 .. n-1 set)
   C_Q = N  - 2 popcount((HQ ^ UW) & mask(N))
   P_I = Lp - 2 popcount((HI[63:0] ^ PW) & mask(Lp))
   P_Q = Lp - 2 popcount((HQ[63:0] ^ PW) & mask(Lp))

A pair (X, Y) of sign correlations is found at a threshold when its stronger rail reaches it:

.. code-block:: text

   found(THR) = max(abs(X), abs(Y)) >= THR

The rails are compared and never added. A block turned by 45 degrees carries the same symbols on both
rails, so a sum of the rails would count every symbol twice, and a received word that agrees with the
unique word in 25 of 32 signs on each rail would pass a threshold of 24. Every detection threshold
applies to these sign correlations.

The rotation comes from the angle of a soft sum instead, because for any turn within a quadrant the
signs of both rails agree with the known symbols, and the signs alone cannot tell a turn of 10 degrees
from one of 45 degrees. A pilot or unique-word check uses the sum of its block (Known-block sums). A
detection in SEARCH, where the position of the word is not known before it is found, uses the window
sum WS of the last symbols of the job against the last bits of the unique word:

.. code-block:: text

   WS = sum for j = 0 .. min(8, J) - 1 of (UW bit j ? -z[n - j] : z[n - j])    (each rail, 20 bits signed)

z[n - j] is the symbol j places before symbol n, as received, and J is the number of symbols of the job
up to and including n. WS is formed for every symbol and its angle is formed as for the block sums, so
it is ready when the synchronizer steps on the symbol. The window is not part of the context, so a word
found at the start of a job takes its rotation from fewer symbols, at least from symbol n itself.

All rotations are allowed for 8PSK and the multiples of 90 degrees for the other modulations. Rotation r
means the known symbols arrived turned by +45 r degrees. With S the step of the allowed rotations (8192
for 8PSK and 16384 for the other modulations, in units of 2^-16 turn), the rotation of an angle a is the
nearest allowed one:

.. code-block:: text

   rot(a) = (((a + S/2) mod 2^16) div S) * (S / 8192)

No band of angles near a sector edge is read as no rotation. The pilot residual of nzc_carrier is the
angle less 8192 r, taken modulo the symmetry angle (Carrier stage, Feedback from nzc_frame), and the
decision-directed loop settles on the nearest point, so with any other rotation the loops would complete
the turn without a SLIP flag. The soft sum averages the noise of both rails over the block, so the angle
is off by more than S/2 only when the phase of the block itself is.

An OQPSK unique word found one symbol away from its place (OQPSK, Word one symbol away) has no block
sum. It takes the sign rotation sr of (C_I, C_Q), the stronger rail and its sign, which is a multiple of
90 degrees and is all that a rail swap needs. On a tie the lower rotation is taken:

.. code-block:: text

   sr = 0  if C_I >= 0 and abs(C_I) >= abs(C_Q)
        2  else if C_Q >= 0 and abs(C_Q) >= abs(C_I)
        4  else if abs(C_I) >= abs(C_Q)
        6  otherwise

Frame synchronization
---------------------

The synchronizer has four states (SEARCH, VERIFY, LOCK, FLYWHEEL) and, outside SEARCH, a segment (UW, DATA,
PILOT) with a position pos, a chunk count ch and a payload count pay. Outside SEARCH there is always one
frame record: open while the segment is DATA or PILOT, held while it is UW (the frame has ended and its
record waits for the phase check at the end of the next unique word). For every symbol, after the
correlator:

.. code-block:: text

   SEARCH:
     if HC >= N and found(SEARCH_THR) on (C_I, C_Q):
       r = rot(angle of WS); if r != 0: feedback(r)          (ambiguity, no flag)
       open(ACQUIRE); state = VERIFY; span_feedback
   DATA:
     LLR entry, frame_start = (pay == 0); pay += 1; ch += 1
     if pay == P:     if Lp > 0 and PILOT_AFTER_LAST: seg = PILOT, pos = 0 else seg = UW, pos = 0
     elif Lp > 0 and ch == PILOT_SPACING: seg = PILOT, pos = 0, ch = 0
   PILOT:
     if pos + 1 < Lp: pos += 1
     else:
       r = rot(angle of PS) if found(PILOT_THR) on (P_I, P_Q) else 0
       if r != 0: flags |= SLIP; slip event
       pilot_feedback(r)
       pos = 0, ch = 0
       if pay == P: seg = UW else seg = DATA
       span_feedback
   UW:
     if pos + 1 < N: pos += 1
     else:
       pos = 0
       if found(CHECK_THR) on (C_I, C_Q):                    (OQPSK: also one symbol away)
         r = rot(angle of US)
         if r != 0: flags |= SLIP; feedback(r); slip event
         check_release(0); open(swap); state = LOCK; miss = 0    (swap: OQPSK section)
       else:
         check_release(UNCHECKED)
         if state == VERIFY or miss + 1 >= MAX_MISS: state = SEARCH; miss = 0; frame loss event
         else: miss += 1; open(FLYWHEEL); state = FLYWHEEL
       span_feedback

   open(f):    seq = NEXT_SEQ; NEXT_SEQ += 1; flags = f | job flags; ts = stamp(n);
               pay = 0; ch = 0; seg = DATA
   release(f): send the record with flags | f (if its LLR count is not zero)
   check_release(f): move the record, with flags | f, into the closing slot (Stage events)

The checks therefore look at exactly the expected position, except that an OQPSK unique word is also
accepted one symbol away (OQPSK). A rotation found at a check is a slip and
is flagged on the frame whose symbols were decided since the last good check (the open frame at a pilot,
the held frame at a unique word), then corrected from the next symbol on. In SEARCH a rotation resolves
the ambiguity of the carrier loop and flags nothing. A slip is any rotation other than 0, so 8PSK slips
of every multiple of 45 degrees and the other modulations' slips of every multiple of 90 degrees are
corrected and flagged.

Job flags are ORed into the record's flags when a frame opens and at the start of every job during which
the frame is open (DATA or PILOT at the job start): DISC (flags.disc), LOS (flags.los), OVR (flags.ovr),
OVERFLOW (flags.overflow), TIMING_UNLOCK (token timing_lock is 0) and ACQUIRE (the job's carrier lock is
0, that is its SNR is below its LOCK_SNR, see Status). Because the token's timing_lock and the job's SNR
are decisions over the carrier's earlier jobs, a held record (UW at the job start, outside SEARCH) also
gets TIMING_UNLOCK and ACQUIRE under the same conditions, since the held frame ended within those jobs.
The other job flags are about the job's own samples and are not ORed into a held record.

A frame opened by a detection in SEARCH always gets ACQUIRE, because frame lock is only confirmed at its
closing unique word and the carrier loop may still be settling while its symbols are decided. Together
with TIMING_UNLOCK, every frame that is not wholly covered by timing, carrier and frame lock is
therefore flagged. Such frames are sent, not suppressed.

OQPSK
-----

nzc_carrier delivers an OQPSK carrier at every odd position as a realigned symbol, which this stage
reads like a QPSK symbol. The unique word and the pilots are BPSK on the I rail, as for every
modulation. A 90-degree carrier step on OQPSK equals a half-symbol shift with the rails swapped, and
the loops can settle on it by moving the timing half a symbol. The realigned symbols are then clean
points again, but each pairs the Q centre of one symbol with the I centre of the next, so the unique
word appears on the Q rail, turned by +90 or -90 degrees. Where the timing has moved before the
check, the correlator finds it there as r = 2 or r = 6 at the expected position. The check handles
it like any rotation (flag, feedback), and nzc_carrier takes r = 2 or 6 on OQPSK as a rail swap: from
position n + 17 on it pairs each I centre with the Q centre half a symbol later again and turns the
pair back (Carrier stage, Rail swap).

The 16 symbols in flight (n + 1 to n + 16) are turned by -90 r / 2 degrees as for any rotation, which
puts the I rail right but leaves the Q rail of the symbol before. At a unique word these are the first
eight payload symbols of the frame that opens there, so on OQPSK a rotation of 2 or 6 found at a unique
word outside SEARCH also flags that frame:

.. code-block:: text

   swap = (OQPSK job and (r in {2, 6} or (shift and r != 0))) ? SLIP : 0

At a pilot block the symbols in flight belong to the open frame, which is flagged already. In SEARCH
the rotation resolves the ambiguity and the frame opened there is flagged ACQUIRE.

Word one symbol away
~~~~~~~~~~~~~~~~~~~~

A swap does not always keep the symbol positions. A swap back to the unswapped pairing takes the I
centre half a symbol before the sample on which the word was seen, so the symbols arrive one symbol
later. A swap found while the timing is still moving can also be followed by the rest of the
half-symbol move in the direction opposite to the one the pairing assumes, and the symbols then arrive
one symbol earlier. On an OQPSK job the unique-word check therefore also accepts the word one symbol
before or after its expected last symbol, and moves the frame onto it in place:

.. code-block:: text

   UW, OQPSK job, symbol with pos = N - 2:
     early = found(CHECK_THR) on (C_I, C_Q), er = sr              (kept in the state)
   UW, OQPSK job, symbol with pos = N - 1 and late = 0:
     found(CHECK_THR):  check as above, r = rot(angle of US)
     else early:        check as above with r = er, shift = 1, the frame opened here is stamped
                        stamp(n - 2), and this symbol is its first payload symbol (LLR entry,
                        pay = 1, ch = 1)
     else:              late = 1, pos stays N - 1, no check in this symbol
     early = 0
   UW, OQPSK job, symbol with late = 1:
     late = 0
     found(CHECK_THR):  check as above with r = sr, shift = 1
     else:              missed word as above; a FLYWHEEL frame opened here is stamped stamp(n - 2),
                        and this symbol is its first payload symbol (LLR entry, pay = 1, ch = 1)

A check with shift = 1 flags the held frame SLIP, reports a slip event and opens the new frame with
SLIP when r is not 0. An early word ended two positions before the check, so the frame it opens is stamped
there. The check symbol of an early word is payload of the new frame, so a rotation found
there turns it as well as the symbols in flight (Feedback and symbols in flight). The rotation of a
shifted word is the sign rotation sr (Correlator), because the block sum covers the expected symbols
only.

A late check that misses is a missed word. In VERIFY, or when the miss reaches MAX_MISS, the state
returns to SEARCH as after any other miss. Otherwise the FLYWHEEL frame is opened at the word's expected
place, whose last symbol was two positions before the late check, so its stamp is stamp(n - 2) and the
symbol of the late check is its first payload symbol. At the first symbol of a job n - 2 is -1 (for an
early word as well), and the
stamp is formed from the current job's descriptor like that of any word that started in an earlier job.

early, er and late are part of the state, so a word may end at a job boundary. A close, disc, fresh or
lost-context job clears them. BPSK, QPSK and 8PSK jobs never set early or late.

The span feedback follows the moved frame. A word found early, and a FLYWHEEL frame opened by a late
check, send the span from the check one payload symbol shorter (Feedback and symbols in flight). A
symbol that waits for a late word sends no pulse, and the late check sends the span of a frame that
opens after it, as any check does. The span announced before the move covers the expected positions of
the word, so around a move one symbol of the word is taken as payload and one payload symbol as known.

Since the frame is moved at the unique word, the payload of the held frame after the move of the
symbols is wrong, and that frame carries SLIP. The pilot blocks between the move and the next unique
word are read one symbol off, so their checks rarely find the block. A timing slip of more than one
symbol is not covered, and the word is then missed and searched for again.

The unit tests ``shift_oqpsk``, ``shift_late_job_end`` and ``shift_early_job_end`` of nzc_frame
(``make test``) send one symbol twice or leave one out before a unique word of an OQPSK job, the last two
with the word's expected last symbol at a job boundary, so that late and early are carried in the state.
They compare every entry and state word with the C model and require exactly the frames that carry the
move to be flagged SLIP. ``shift_oqpsk_quarter`` and ``shift_oqpsk_half`` add a phase step of 90 or 180
degrees at the symbol left out, so that the word is found early with a rotation, and require the first
payload symbol of every frame to carry the transmitted bits. ``flywheel_late``, ``flywheel_late_pilot``
and ``flywheel_late_job_end`` replace one unique word in LOCK by random symbols, so that it is missed at
its place and one symbol late, the last with the late check at the first symbol of a job. They require
the FLYWHEEL frame to carry the transmitted payload, and the stamp of every frame whose word does not end
a job to lie within one input period before the instant of the word's first symbol.

A step that the loops absorb without moving the timing (back to 0 degrees, or to 180 degrees, which is
found as r = 4 and handled like any slip) leaves wrong symbols while the phase turns. Those are
caught by the short-window carrier lock metric of nzc_carrier (Stage events, carrier_drop). On an OQPSK
carrier nzc_carrier also reports a large turn of its own loops as a slip (Carrier stage, Cycle slips),
which flags the frame SLIP (Stage events).

Stage events
------------

Every sample of the stage stream carries four event bits (``nzc_stage_evt_t``). eq_div marks the sample
at which nzc_eq detected a divergence over the NZC_EVT_WINDOW = 128 symbols ending there, eq_acq every
sample while nzc_eq runs CMA after a divergence, carrier_drop the sample at which the short-window
lock metric of nzc_carrier (at most 128 symbols ending there) dropped, and carrier_slip the sample at
which nzc_carrier found a cycle slip of its own loops (Carrier stage, Cycle slips). The bits reach
nzc_frame at a fixed latency with their sample, so the rules below are applied by position. In the NZC_HAS_EQ = 0 build
eq_div and eq_acq are always 0.

A frame's symbols are its payload and pilot symbols. A frame is flagged EQ_RESET when one of its symbols
lies in the window of an eq_div sample or carries eq_acq, and CARRIER_DROP when one of its symbols lies in
the window of a carrier_drop sample. An event is taken at the symbol k at or after its sample (k is the
sample itself for a symbol centre and the next symbol of the job for a mid sample). The window of an event
taken at k covers symbols k - 127 to k when the event was on the symbol centre and k - 128 to k when it
was on the mid sample before k, which contains the 128 symbols ending at that mid sample. Events of a
suppressed job are ignored. The status of a job reports eq_reset when any of its samples has eq_div or
eq_acq.

Because a window can reach 128 symbols back, a frame's record is held until the symbol 128 places after
its last symbol has been seen, as well as until its closing unique-word check. At the check
(check_release) the record moves into a closing slot with its distance d = N from the frame's last
symbol. Every later symbol first adds 1 to d (d stops at 129) and then adds the flags of every window that
reaches d symbols back. When the job's last symbol has been processed and d >= 128, the record is sent
after the job's last LLR entry, before its JOB_END. The slot is part of the context (state words 8 and
9), so the wait may span a job boundary. A frame is at least 1,056 symbols long, so the slot is always
free again before the next check.

For every symbol, before the synchronizer steps on it:

.. code-block:: text

   reach(bit) = 128 if the mid sample before k had the bit, else 127 if k had it, else none
   open frame (not SEARCH, segment DATA or PILOT):   any eq_div or carrier_drop window, or eq_acq, flags it
   held frame (not SEARCH, segment UW):              a window flags it when reach >= pos + 1
   closing slot (valid):                             d = min(d + 1, 129); a window flags it when reach >= d
   carrier_slip on k or the mid sample before it:    the open or held frame (not SEARCH) gets SLIP, and
                                                     the job's status reports a slip event; in SEARCH
                                                     the bit is ignored

A carrier_slip bit that arrives while the synchronizer is in SEARCH raises no slip event, because no frame
can carry it and the unique-word check that ends the search finds the rotation anyway.

The closing step of a close, disc, fresh or lost-context job sends the slot's record as it is, before the
record of the loaded frame, because the stream is interrupted and no later window applies. In the
other row of the closing table the slot's record gets TIMING_UNLOCK and ACQUIRE under the same
conditions as a held record. A job that reads a FRAME state word with a double-bit error sends the
slot's record by the rules of Lost FRAME state.

Feedback and symbols in flight
------------------------------

feedback(r) for the check ending at symbol n drives ``frame_carrier_fb_valid`` in the cycle in which
position n + 8 enters nzc_frame, with the job's carrier, rotate = 1, rotation = r, pilot = 0 and phase = 0.
pilot_feedback(r) drives the same pulse at every pilot check, whether or not a rotation was found, with
rotate = (r != 0), rotation = r, pilot = 1 and phase = the angle of the block's correlation sum (Known-block
sums, below). span_feedback drives the pulse at every detection and unique-word check as well, with
rotate = 0, rotation = 0, pilot = 0 and phase = 0 where no feedback(r) was sent, so that every
detection, pilot check and unique-word check sends exactly one pulse.

At a check, gap and span of the pulse name the next known span, the symbols that nzc_carrier leaves
out of its decision-directed paths (Carrier stage, Known symbols). They are counted from the first
symbol after the pulse lands, 8 symbols after n, or the first symbol of the next job when fewer than
8 symbols of the job follow n. With the state, pay, ch and seg as they stand after the detection or
check:

.. code-block:: text

   R    = P - pay                                          (payload symbols still to come)
   if seg == UW after a pilot check:             D = 0,            S = N
   elif Lp > 0 and R > PILOT_SPACING - ch:       D = PILOT_SPACING - ch, S = Lp
   else:                                         D = R,            S = N + (Lp > 0 and PILOT_AFTER_LAST ? Lp : 0)
   k    = min(8, (511 - n) / 2)                            (symbols of the job after n before the landing)
   gap  = max(D - k, 0),  span = S - max(k - D, 0)
   gap  = span = 0 when the state after the check is SEARCH

D is the number of payload symbols between the check and the next known symbol, and S the length of the
span that follows. pay and ch are 0 after a unique-word check, except after an OQPSK word found one
symbol early and after an OQPSK late check that opens a FLYWHEEL frame (OQPSK, Word one symbol away).
The check symbol is then the first payload symbol of the new frame (pay = ch = 1), so D is one less and
the span describes the frame as moved. A pilot block after the last chunk and the unique word behind it are one span, so the
pilot check in between finds the carrier already inside it and sends the rest of the unique word.
In SEARCH and after a frame loss no span is sent, and the carrier takes every symbol as a payload
symbol. Spans are sent from the detection on, before the check that confirms frame lock, because the
unique word of that check would otherwise count as 64 bad symbols and drop the short-window metric on
the first frame after lock. A false detection announces spans for at most one frame, until its check
fails. A span that starts less than k symbols after the check (a last chunk
shorter than 8 symbols) is shortened by the symbols that the carrier has already taken as payload. nzc_carrier applies the residual wrap(phase - 8192 r) and the rotation r from position
n + 17 on (Carrier stage, Feedback from nzc_frame), so a slip found at a pilot block is corrected once.
When r is not 0, nzc_frame turns the symbols at positions n + 1 to n + 16 of the same job by -45 r
degrees after the correlator and before everything else. The check symbol of an OQPSK word found early
is payload, and it is turned in the same way from position n on:

.. code-block:: text

   w = z turned by -90 (r >> 1) degrees                    (17 bits, -90 is (re, im) -> (im, -re))
   if r odd:  z' = (h(w.re + w.im), h(w.im - w.re))       else z' = (sat16(w.re), sat16(w.im))
   h(x) = sat16((x * 23170 + 2^14) >>> 15)                  (x is 18 bits signed)

Saturations of z' count in ``frame_regs_sat`` and set the SATURATION flag of the frame record when the
synchronizer is not in SEARCH. All symbol processing after the correlator (LLRs and estimators) uses z'.
The correlator history keeps the unturned signs.

Known-block sums
----------------

Every pilot symbol of the job (outside SEARCH, segment PILOT) adds its sample z as received, multiplied
by the conjugate of its known symbol, to the pilot sum PS, and every unique-word symbol of the job
(outside SEARCH, segment UW) adds it to the unique-word sum US in the same way:

.. code-block:: text

   k   = PW bit (Lp - 1 - pos)                           (the symbol's known bit)
   PS += k ? -z : z                                      (each rail, 23 bits signed, exact)
   k   = UW bit (N - 1 - pos)
   US += k ? -z : z                                      (each rail, 24 bits signed, exact)

PS is cleared after every pilot check and US after every unique-word check. A block may straddle any
number of job boundaries, so the sum of the block that is open at the end of a job is saved in the state
(block re and block im) and the block is summed over all its symbols. The saved sum is PS when the
synchronizer is outside SEARCH in segment PILOT, US when it is outside SEARCH in segment UW with late at 0,
and zero otherwise. An open block has at most 127 symbols behind it, so 23 bits signed hold its sum
exactly. A job starts with both sums at zero, and the sum of the loaded segment then takes the saved
value, under the same conditions, when the job has no close, disc, fresh or lost context. A closing step
leaves the synchronizer in SEARCH, so its job starts from zero.

At a check, the angle of its sum is formed by the vectoring CORDIC of the carrier's phase detector
(Carrier stage, Phase detector), the same eleven iterations and table, with x and y two bits wider than
the sum. The angle is in units of 2^-16 turn and is about 8192 r plus the residual phase of the block.
Both angles give the rotation of their check (Correlator), and the pilot angle is also the phase of the
pilot feedback.

The angles must be ready at the check, 8 positions after the block's last symbol entered. The stage
therefore accumulates the block symbols that the synchronizer has already stepped, and adds the last
symbols of the block (at most four, whose known bits are PW[3:0] or UW[3:0]) as they enter, when the
synchronizer state shows that the entering symbol ends a block. Each CORDIC then runs two iterations a
cycle, and the rotation of an angle is read from its four most significant bits in the cycle of the
check.

LLRs
----

For every DATA symbol of a job that is not suppressed, the distance metrics D_b are formed from z' (17 or
18 bits signed):

.. code-block:: text

   BPSK:         D_0 = z.re
   QPSK, OQPSK:  D_0 = z.re, D_1 = z.im
   8PSK:         c_0 = z.re, c_2 = z.im, c_4 = -z.re, c_6 = -z.im,
                 c_1 = g(z.re + z.im), c_3 = g(z.im - z.re), c_5 = -c_1, c_7 = -c_3
                 g(x) = (x * 23170 + 2^14) >>> 15
                 D_0 = max(c_0, c_1, c_2, c_3) - max(c_4, c_5, c_6, c_7)
                 D_1 = max(c_0, c_1, c_6, c_7) - max(c_2, c_3, c_4, c_5)
                 D_2 = max(c_0, c_3, c_4, c_7) - max(c_1, c_2, c_5, c_6)

The hard decision of bit b is 1 when D_b < 0. With the job's scale (Km, Ks) from the per-job computation:

.. code-block:: text

   t   = D_b * Km                                          (signed, exact)
   v   = (Ks == 0) ? t : (t + 2^(Ks-1)) >>> Ks
   v   = clamp(v, -31, 31)                                  (a clamp counts in frame_regs_sat)
   llr = (v == 0) ? (D_b < 0 ? -1 : 1) : v

so every LLR has a magnitude of at least 1 and its sign is the hard decision (positive for bit 0). The LLR
entry carries count = 1, 2 or 3 and llr[0] = b0, llr[1] = b1, llr[2] = b2, unused LLR fields zero,
frame_start on the first LLR entry of each frame. Unique-word and pilot symbols produce no LLRs.

Estimators
----------

For every symbol of a job that is not suppressed (every state and segment), with the radial projection r
onto the decided point:

.. code-block:: text

   known symbol: r = |z.re|
   BPSK:         r = |z.re|
   QPSK, OQPSK:  r = max(|c_1|, |c_3|)
   8PSK:         r = max(c_0 .. c_7)
   SA += r                                                  (32 bits)
   SP += (z.re^2 + z.im^2) >> 8                             (32 bits)

A known symbol is a unique-word or pilot symbol of the frame, that is a symbol on which the synchronizer
steps outside SEARCH in segment UW or PILOT and which produces no LLR entry (an OQPSK word found early,
or a late check that opens a FLYWHEEL frame, makes its check symbol a payload symbol). Known symbols are
BPSK on the real axis for every modulation, and the projection of the payload constellation would read
them at 1/sqrt 2 of their amplitude on QPSK and OQPSK. In SEARCH every symbol takes the projection of its
modulation, because the position of the word is not known there.

SA and SP start at zero with every job. After the last symbol of a job that has samples and is not
suppressed:

.. code-block:: text

   if not EST_VALID:  A_EST = SA, P_EST = SP, EST_VALID = 1
   else:              A_EST = A_EST + ((SA - A_EST) >>> EST_SHIFT)
                      P_EST = P_EST + ((SP - P_EST) >>> EST_SHIFT)

With the 256 symbols of a job, A_EST is the mean amplitude in Q16.8 and P_EST the mean power in LSB^2.

Per-job computation
-------------------

Once per job, from the estimator word as loaded (before a fresh job initializes it, and zero when the word
reads with a double-bit error), the stage computes
the LLR scale, the SNR and the noise variance. There is no divider: the reciprocal of the noise power uses
a table and one Newton step.

.. code-block:: text

   A   = max(A_EST >> 8, 1)                                 (16 bits)
   A2  = A * A
   N2  = (P_EST > A2 + 1) ? P_EST - A2 : 2                  (noise power N0 = 2 sigma^2)
   e   = floor(log2 N2)
   m   = (e >= 15) ? N2 >> (e - 15) : N2 << (15 - e)        (16 bits, 2^15 <= m < 2^16)
   y0  = TR[m[14:9]],  TR[i] = round(2^15 / (1 + (i + 0.5) / 64))   (generated table, 64 entries)
   t   = (m * y0) >> 15
   y1  = (y0 * (65536 - t)) >> 15                           (1 / N2 = y1 * 2^-(15 + e))
   G   = 32768 (BPSK), 23170 (QPSK, OQPSK), 16384 (8PSK)    (2 c in Q3.13, c = 2, sqrt 2, 1)
   g   = (y1 * G) >> 13
   Q   = A * g
   b   = floor(log2 Q)
   Km  = (b > 15) ? Q >> (b - 15) : Q
   Ks  = max(15 + e - LLR_FRAC - max(b - 15, 0), 0)
   NOISE_VAR = min(N2 >> 11, 65535)                         (sigma^2 / 1024; a clamp counts)
   SNR = see below

The scale gives LLR = c A D / sigma^2 in units of 2^-LLR_FRAC, which is the max-log LLR of every
modulation above. The SNR is Es/N0 in dB, Q8.8 signed, from a base-2 logarithm in Q.6:

.. code-block:: text

   L(x) = 64 floor(log2 x) + TL[f],  f = the 6 bits below the leading one of x (zero-filled)
   TL[f] = round(64 log2(1 + f / 64))                       (generated table, 64 entries)
   SNR  = ((L(A2) - L(N2)) * 3083 + 128) >>> 8

The job's SNR and NOISE_VAR go into every record sent during the job and the SNR into the job's status.

Timestamp
---------

stamp(n) is the timestamp of the first symbol of the unique word that ends at symbol n, in input sample
periods, computed from the job's descriptor (base_ts, sample_number, hb_count k) and the nominal
interpolator position. Output position n of a job lies n x STEP filtered samples after the job's resume
sample, and the unique word started 2 (N - 1) positions earlier:

.. code-block:: text

   O        = zext64(sample_number) + sext64(TS_OFFSET)                         (64 bits, mod 2^64)
   B        = base_ts + (O << (k + 2))                                           (64 bits, mod 2^64)
   D        = n * STEP - 2 (N - 1) * STEP                                        (43 bits signed, exact)
   stamp(n) = B + sext64(D >>> (28 - k))                                         (mod 2^64)

sample_number is 32 bits unsigned and TS_OFFSET 16 bits signed. Their sum is formed in 64 bits before the
shift, so a negative sum moves B back in time. The shift by 28 - k is arithmetic, which rounds the offset
of the stamp toward minus infinity.

Stamps are in the time base of ``ingest_all_timestamp``, in which the beat taken in cycle c after reset
is at 2 (c + 7), because the ingest stage labels a beat when it leaves (Ingest, Beats and timing).
TS_OFFSET removes the constant delays, so that the stamp is the input instant of the first unique-word
symbol. In filtered samples they are:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - delay
     - filtered samples
   * - tuner latency and filters, 2 L(k) - 1 + D(k) input periods (Tuner, Latency and timestamps)
     - (2 L(k) - 1 + D(k)) / 2^(k+2), which is 13.06, 13.28, 12.89, 12.20, 11.85, 11.67, 11.59 and 11.54
       for k = 1 to 8
   * - matched filter group delay
     - 20
   * - equalizer centre tap, two symbols into its delay line (builds with the equalizer)
     - 2 s, where s is the carrier's samples a symbol
   * - OQPSK realignment, which takes a symbol's I centre two positions before the symbol (Carrier stage,
       OQPSK)
     - s

TS_OFFSET is the negated sum, rounded to the nearest integer. The base_ts of a segment is taken when its
sample 0 reaches the buffer, so without the tuner's share every stamp is late by about 13 filtered
samples. A unique word that started in an earlier job is stamped from the current job's descriptor, which
is exact when the jobs belong to one epoch, the only case in which the window can hold it.

The stamp follows the nominal interpolator positions from the job's resume sample, so it leaves out the
fractional position at the job start and the timing loop's deviation from STEP. With TS_OFFSET set as
above, the stamp of a frame with none of TIMING_UNLOCK, ACQUIRE and SLIP lies within the bounds
below of the input instant of the word's first symbol. f = 2^(k+2) input periods is one filtered sample
and T is the symbol period.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - source
     - early by up to
     - late by up to
   * - fractional interpolator position at the job start
     - f
     - 0
   * - rounding of TS_OFFSET
     - f / 2
     - f / 2
   * - deviation of the timing loop from STEP over a job at 100 ppm
     - f / 10
     - f / 10
   * - rounding of the stamp toward minus infinity
     - 1 input period
     - 0
   * - phase error allowed for the locked timing loop
     - T / 8
     - T / 8
   * - OQPSK carrier whose loops settled half a symbol away with the rails swapped, after a quarter-turn
       ambiguity or step (OQPSK)
     - T / 2
     - T / 2
   * - multipath channel, over whose span of paths the timing loop and the equalizer can place the
       symbol
     - the span
     - the span

The bounds add up. A CTX_ERROR record can carry a zero stamp (Lost FRAME state).

Job start and closing
---------------------

After the loads, the stage closes and initializes as the token requires, before the first sample of the
job arrives. The rows below are in order of precedence. The first row that applies decides the new state
and whether a record is sent, and a record that is sent gets the flags of every row that applies.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - job
     - record of the loaded state (if any)
     - then
   * - FRAME state word read with a double-bit error
     - the closing slot's and the loaded frame's, built from the words that read correctly (Lost FRAME
       state)
     - initial state, the job is suppressed
   * - context lost
     - sent with UNCHECKED if held, TRUNCATED if open, plus CTX_ERROR
     - initial state, the job is suppressed
   * - fresh (token fresh)
     - sent with UNCHECKED if held, TRUNCATED if open
     - initial state (all zero)
   * - close (flags.close)
     - sent with UNCHECKED if held, TRUNCATED if open
     - state SEARCH, miss = 0
   * - flags.disc
     - sent with UNCHECKED if held, TRUNCATED if open
     - state SEARCH, miss = 0, HC = 0
   * - other
     - none
     - job flags ORed into an open record, TIMING_UNLOCK into a held record

The record of the loaded frame also gets DISC when the job has flags.disc and OVERFLOW when it has
flags.overflow, whether the frame is held or open and whichever row sets the state, because the
discontinuity takes either the rest of its payload or its closing unique word. The closing slot's record
is sent without them (Stage events). The first job of a segment after START or RETUNE has flags.disc and
flags.epoch, so the fresh row sets its state (initial state, in SEARCH with HC = 0), and a held or open
record of the old segment is sent with DISC as well as UNCHECKED or TRUNCATED. The initial state is zero
in every field of the state words, except that prev_timing_lock takes the token's timing_lock as in every
job.

At the closing step, a close or disc job that is not fresh and has no lost context changes only the
synchronizer fields named in the table and prev_timing_lock, which takes the token's timing_lock. seg,
pos, ch, pay, the sign histories, the estimator word, NEXT_SEQ, flags and ts keep their loaded values, and
so does HC on a close job. A close job has no samples, so it saves them as loaded. In SEARCH none of
seg, pos, ch and pay is used before the next detection, which opens a new frame.

The context is lost when the token has ctx_lost, or when a FRAME configuration or state word of the job
reads with a double-bit error. A configuration word with a double-bit error is used as read, and a state
word with one is not loaded and its fields count as zero. A record is sent only when its LLR count is not
zero, because the DMA places a record at the frame of its first LLR entry. Lost FRAME state gives the one
exception. A suppressed job updates no state: no correlator shift, no synchronizer step, no LLRs and no
estimator update. A close job has no samples, so it also updates no estimator. After reset every context
word is zero, so an unused carrier loads SEARCH and has nothing to close.

The closing step of every job waits until its per-job computation has finished, so its records and its
status carry the SNR (and NOISE_VAR) computed from its own loaded estimator word, and its carrier lock is
known when the job flags are ORed in.

Lost FRAME state
----------------

The DMA has placed the LLRs of every frame that is open, held or in the closing slot in a ring slot, and
it waits for their records in frame order. A job that reads a FRAME state word with a double-bit error
therefore still closes these frames. Its closing step builds the records from the state words that read
correctly and takes every field of a damaged word as zero. It sends at most two records, in this order:

.. list-table::
   :header-rows: 1
   :widths: 16 30 30 24

   * - record
     - sent when
     - fields
     - flags added
   * - closing slot
     - closing valid is 1, or word 9 is damaged
     - seq NEXT_SEQ - 1 - newer, the slot's flags, ts and count
     - CTX_ERROR when word 6, 8 or 9 is damaged
   * - loaded frame, word 5 damaged
     - always
     - seq NEXT_SEQ - 1, flags and ts of words 6 and 7, llr_count 0
     - CTX_ERROR, TRUNCATED
   * - loaded frame, word 5 read correctly
     - the state is not SEARCH and the LLR count is not zero
     - as for any record
     - CTX_ERROR, and UNCHECKED if held or TRUNCATED if open

The loaded frame's record also gets DISC and OVERFLOW as in Job start and closing. The closing slot's record
with word 9 damaged and the loaded frame's record with word 5 damaged are sent whatever their LLR count,
because that word alone says whether the frame exists. A record that finds no frame of its carrier at the
DMA is discarded there (DMA, Frames). With word 9 damaged and the slot empty, the closing slot's record
therefore closes the open or held frame, and the loaded frame's record is discarded. Every frame of the
carrier that holds a ring slot thus gets exactly one record, in frame order, and a frame whose record is
built from a damaged word carries CTX_ERROR. A damaged word 5 leaves the frame's LLR count unknown, so the
record reports 0 and the slot's LLRs count as lost. The job then starts from the initial state and is
suppressed, as for any lost context.

Records
-------

A record is two entries, REC_LO then REC_HI in the next cycle:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - field
     - value
   * - frame_seq
     - the seq given at open
   * - flags
     - NZC_FLAG_* bits collected as above
   * - timestamp
     - stamp(n) of the unique word that opened the frame, stamp(n - 2) for a FLYWHEEL frame opened by
       an OQPSK late check
   * - llr_count
     - pay x bits per symbol
   * - snr, noise_var
     - SNR and NOISE_VAR of the job that sends the record
   * - modulation
     - the job's modulation

FLYWHEEL marks a frame opened at a missed unique word, SLIP a frame with a phase slip, UNCHECKED a frame
whose final phase check never happened, TRUNCATED a frame closed before its last payload symbol, CTX_ERROR
a frame closed by a lost context or whose record was built from a damaged state word, SATURATION a frame
with a saturated rotation and ACQUIRE a frame not wholly covered by carrier and frame lock (Frame
synchronization). DISC, LOS, OVR, OVERFLOW and
TIMING_UNLOCK copy the job flags. EQ_RESET and CARRIER_DROP come from the stage events.

A record sent at the end of a job is not flagged by that job's own timing or SNR decision, because the
decision reaches this stage only with the next job's token. Such a frame ended at least 128 symbols
before the end of the job and passed its unique-word check, or carries UNCHECKED.

Output order
------------

Within a job the entries follow the symbols: LLR entries in symbol order, the records of the closing step
(the closing slot's first, then the loaded frame's) before the first LLR entry, the closing slot's record
after the last LLR entry, and JOB_END as the last entry. An LLR entry leaves 20 cycles after its symbol
entered the stage, and JOB_END 23 cycles after the job's last sample, later only while a record is being
sent. A close job sends at most two records and its JOB_END, all after its closing step. A job sends at
most 256 LLR entries, two records and one JOB_END.

Every entry carries the job's carrier and seq. The data of a JOB_END entry is zero, and so are the pad of
LLR and REC_HI entries and the LLR fields beyond count.

Status
------

``frame_regs_status_valid`` pulses with the JOB_END entry:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - field
     - value
   * - carrier
     - the job's carrier
   * - lock.timing_lock
     - token timing_lock
   * - lock.carrier_lock
     - snr >= LOCK_SNR of the job, both signed (the carrier stage has no status path of its own)
   * - lock.frame_lock
     - state LOCK or FLYWHEEL once every symbol of the job has left the synchronizer (21 cycles after
       the last sample), or after the closing step for a close job, so a close job reports 0
   * - evt.slip
     - a slip was found in the job
   * - evt.timing_unlock
     - token timing_lock is 0, the previous job of the carrier had it 1, and the job is not fresh (not
       reported when a FRAME state word read with a double-bit error)
   * - evt.frame_loss
     - the synchronizer went to SEARCH on a missed word in the job, or the loaded state is not SEARCH
       and the job has flags.disc or a lost context (not reported when a FRAME state word read with a
       double-bit error; flags.close and a fresh token alone never report it)
   * - evt.ctx_error
     - the context was lost
   * - evt.los
     - flags.los
   * - evt.eq_reset
     - a sample of the job, not suppressed, has eq_div or eq_acq (Stage events)
   * - snr
     - the job's SNR, from the per-job computation on its own loaded estimator word (a close job too)

Context swap
------------

The state of a job is captured 21 cycles after its last sample entered the stage, when every symbol of
the job has left the synchronizer and the estimators are updated (one cycle after the closing step of a
close job). There is one save register, so a capture waits while the write-back of the previous job is
unfinished. The captured words are written back starting 40 cycles after the capture and, unless a
capture is waiting for them, never while a load of this stage is pending or expected, so both engines'
loads of a swap go first. ``frame_engine_saved_valid`` pulses with the carrier in the cycle after the last
state write is accepted.

The loads of the next job are issued one a cycle while the bank is ready, from 5 cycles after the previous
job's last sample on, in this order: configuration words 0, 1, 2, 3, 5 and 4, then state words 4, 0, 1, 2,
3, 5, 6, 7, 8 and 9. A state word is not requested before the previous job's capture, so every state response
lands after it. Every configuration response lands after the last use of the word by the correlator,
synchronizer and stamp of the previous job. EST_SHIFT and LOCK_SNR are used later, by the estimator
update and by the status at the JOB_END, so both are kept per job from the closing step on. A fresh job
also loads its state, because the old record must be closed. The closing step follows the last load,
the previous job's JOB_END and the end of the job's per-job computation. The per-job computation starts
when state word 4 arrives and takes 15 cycles.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - words per job
     - configuration loaded
     - state loaded
     - state saved
     - bank accesses
   * - FRAME
     - 6
     - 10
     - 10
     - 26

With back-to-back jobs the configuration loads are issued from cycle 4 of the 63 idle cycles in front of
the first sample and the state loads from cycle 18. Engine 1 waits for up to 26 accesses of engine 0.
The unit tests hold the bank for 26 cycles at every swap (``dv/unit/frame:swap_second_engine``), and
with that hold the closing step of engine 1, which also waits for its per-job computation, precedes the
first sample. The same test with the bank held for 28 cycles passes and with 29 cycles fails the
no-sample-before-closing assertion, so the margin is 2 cycles. The unit tests also run with a random ready
of 45 to 70 percent.

.. list-table:: FRAME bank configuration
   :header-rows: 1
   :widths: 10 22 14 54

   * - word
     - field
     - bits
     - format and meaning
   * - 0
     - UW
     - [63:0]
     - unique word bits 0 to 63, bit j the symbol j places before the last UW symbol
   * - 1
     - UW
     - [63:0]
     - unique word bits 64 to 127
   * - 2
     - PW
     - [63:0]
     - pilot word, bit j the symbol j places before the last pilot symbol
   * - 3
     - UW_LEN
     - [7:0]
     - N, 32 to 128
   * - 3
     - PAYLOAD_LEN
     - [24:8]
     - P, 1,024 to 65,536
   * - 3
     - PILOT_LEN
     - [31:25]
     - Lp, 0 or 8 to 64
   * - 3
     - PILOT_SPACING
     - [44:32]
     - 256 to 4,096
   * - 3
     - PILOT_AFTER_LAST
     - [45]
     - 1 puts a pilot block after the last chunk too
   * - 4
     - SEARCH_THR
     - [7:0]
     - correlation needed to detect the word in SEARCH, in symbols
   * - 4
     - CHECK_THR
     - [15:8]
     - correlation needed at an expected word
   * - 4
     - PILOT_THR
     - [23:16]
     - correlation needed to act on a pilot block
   * - 4
     - MAX_MISS
     - [27:24]
     - consecutive missed words that end the flywheel
   * - 4
     - EST_SHIFT
     - [30:28]
     - estimator smoothing shift, 0 to 7
   * - 4
     - LLR_FRAC
     - [35:32]
     - LLR units of 2^-LLR_FRAC
   * - 4
     - LOCK_SNR
     - [63:48]
     - Q8.8 dB, carrier lock threshold of the status
   * - 5
     - STEP
     - [31:0]
     - UQ2.30, the TIMING bank's STEP
   * - 5
     - TS_OFFSET
     - [47:32]
     - signed, filtered samples added to the stamp

.. list-table:: FRAME bank state
   :header-rows: 1
   :widths: 10 22 14 54

   * - word
     - field
     - bits
     - format
   * - 0, 1
     - HI
     - [63:0]
     - I sign history bits 0 to 63, 64 to 127
   * - 2, 3
     - HQ
     - [63:0]
     - Q sign history bits 0 to 63, 64 to 127
   * - 4
     - A_EST
     - [23:0]
     - unsigned Q16.8
   * - 4
     - P_EST
     - [55:24]
     - unsigned
   * - 4
     - EST_VALID
     - [56]
     - the estimators hold a value
   * - 4
     - block im
     - [63:57]
     - bits 16 to 22 of the imaginary part of the saved block sum (Known-block sums)
   * - 5
     - state
     - [1:0]
     - SEARCH 0, VERIFY 1, LOCK 2, FLYWHEEL 3
   * - 5
     - seg
     - [3:2]
     - UW 0, DATA 1, PILOT 2
   * - 5
     - pos
     - [10:4]
     - symbols done in a UW or pilot segment
   * - 5
     - ch
     - [23:11]
     - payload symbols in the current chunk
   * - 5
     - pay
     - [40:24]
     - payload symbols in the frame
   * - 5
     - miss
     - [44:41]
     - consecutive missed words
   * - 5
     - HC
     - [52:45]
     - symbols in the window, saturating at 255
   * - 5
     - prev_timing_lock
     - [53]
     - timing_lock of the carrier's previous job
   * - 5
     - early
     - [54]
     - OQPSK, the word was found one symbol before its expected end
   * - 5
     - er
     - [57:55]
     - rotation of that early word
   * - 5
     - late
     - [58]
     - OQPSK, the check waits one symbol after the expected end
   * - 5
     - block re
     - [61:59]
     - bits 20 to 22 of the real part of the saved block sum, signed 23 bits in all
   * - 6
     - NEXT_SEQ
     - [31:0]
     - seq of the next frame; the record's seq is NEXT_SEQ - 1
   * - 6
     - flags
     - [47:32]
     - flags of the record
   * - 6
     - block im
     - [63:48]
     - bits 0 to 15 of the imaginary part of the saved block sum, signed 23 bits in all
   * - 7
     - ts
     - [63:0]
     - timestamp of the record
   * - 8
     - closing ts
     - [63:0]
     - timestamp of the record in the closing slot
   * - 9
     - closing flags
     - [15:0]
     - flags of the record in the closing slot
   * - 9
     - closing count
     - [33:16]
     - its LLR count
   * - 9
     - closing d
     - [41:34]
     - symbols since its frame's last symbol, 0 to 129
   * - 9
     - closing valid
     - [42]
     - the slot holds a record
   * - 9
     - closing newer
     - [43]
     - a frame has been opened since, so its seq is NEXT_SEQ - 2 (else NEXT_SEQ - 1)
   * - 9
     - block re
     - [63:44]
     - bits 0 to 19 of the real part of the saved block sum

Assertions
----------

The bound checker ``nzc_frame_sva`` checks: every LLR's sign equals its hard decision and its magnitude is 1
to 31, one JOB_END per job as its last entry and no entry outside a job, REC_HI directly after REC_LO, no
record pushed while one is waiting, status only with JOB_END, JOB_END only after the job's per-job
computation, no state response before the capture of the previous job, a single-cycle capture, no sample
before the job's closing step, context requests held stable until accepted, writes to state words 0 to 9
only, single-cycle saved pulses, rotate set exactly when the fed-back rotation is not 0, a phase only on
a pilot pulse, a gap only with a span, a pilot angle ready in exactly the cycle of every pilot check, a
unique-word angle ready in exactly the cycle of every unique-word check at its expected position, a window
angle ready in the cycle of every synchronizer step, a check symbol taken as payload that starts its
frame and is turned by the rotation fed back at its check, and the synchronizer's progress properties of
the next section.

Formal proof
------------

``formal/nzc_frame.sby`` checks the synchronizer (``nzc_frame_sync``) for every frame setting with N of 2 to
4, P of 2 to 6, Lp of 0 to 2, PILOT_SPACING of 1 to 3 and MAX_MISS of 1 to 3, from reset, with free symbols,
correlator results, modulation and job-start commands. It proves that while a frame is tracked a unique-word
check follows within N + P + Lp (P + 1) + 1 symbols, that FLYWHEEL never holds MAX_MISS misses, that the
position, payload count and segment stay inside the frame, that VERIFY ends at its first check and that
SEARCH is left only through a detection. The task bmc is bounded at a depth of 26 cycles (reset and one
whole frame of the largest setting). The task prove is unbounded (PDR). The same properties run as
concurrent assertions in ``nzc_frame_sva`` in every unit test.

Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and read only the
requirements and the plan. Each finding below came with a concrete failing case. The plan was fixed as
shown, and the last column names the test or run that covers the case. A second review of the plan added
the cases S1 to S6. Test names are ``dv/<unit|top>/<dir>:<run>`` entries of ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 5 33 7 30 25

   * - case
     - failing case
     - severity
     - fix
     - test or run
   * - R1
     - One carrier's job k on engine 0 and job k+1 on engine 1 while AWREADY is held low. The DMA
       alternates between the FIFOs and writes job k+1's LLRs at job k's offsets, unflagged.
     - high
     - Per-carrier job sequence tag. The DMA drains the FIFOs in per-carrier job order, a FIFO head waiting
       while an older job of its carrier is in the other FIFO.
     - ``dv/unit/dma:dma_r1_order`` (long AWREADY and WREADY stalls, one fast carrier alternating engines, every burst compared with the model); ``dv/top/engine_model:top_qpsk_two``
   * - R2
     - Ring of four slots, read index 0, write index 2. Frame 2's B response is late and frame 3's first
       LLR passes the full test on the stale index, so frame 2 is overwritten or the ring looks empty.
     - high
     - Separate allocation index for the full test. The visible write index advances in slot order on OKAY
       responses. A DMA restart waits for outstanding responses and takes effect at the next frame start.
     - ``formal/nzc_dma_ring.sby`` (pointers never overtake, records once and in slot order, by k-induction); ``dv/unit/dma:dma_r2_full``; ``dv/top/faults:ring_full`` (a ring of four slots held full in traffic, two frames dropped and counted, recovery when the read index moves)
   * - R3
     - STOP is issued and the copy select flips only at the carrier's next grant, which never comes. The
       command stays pending and the carrier's registers stay locked. Likewise after a configuration
       double-bit error with UPDATE pending.
     - high
     - A command completes at the flip, or at once when the carrier has no job queued or running and its
       write-back is done. A pending bit. A second command or a shadow write while pending gets PSLVERR.
       A carrier stop cancels its pending command.
     - ``dv/unit/regs:restart``, ``dv/unit/regs:own_job``, ``dv/unit/regs:cfg_error``; ``dv/top/faults:ctx_dbe_cfg`` (a configuration double-bit error with UPDATE pending during the carrier's own job, in traffic); ``dv/top/reconfig:add_retune_remove_idle`` (STOP between two jobs of the carrier)
   * - R4
     - QPSK without pilots slips by 90 degrees at payload symbol 600. Frame F's record is written unflagged
       at its end and only frame F+1's unique word shows the rotation.
     - high
     - nzc_frame holds each frame's record until the next unique word's phase check or a flywheel miss,
       and flags the frame that carried the slipped symbols.
     - ``dv/unit/frame:slip_qpsk``, ``dv/unit/frame:slip_8psk`` and the pilot variants; ``dv/top/engine_model:events_slips``
   * - R5
     - 28.125 Msym/s at exactly 4 samples a symbol with a 100 ppm slow clock needs an advance of 3 once in
       5,000 outputs, and at exactly 2 with a fast clock an advance of 0. An advance of 1 or 2 only lets
       timing drift half a symbol within a frame.
     - high
     - Interpolator advance of 0 to 3 from a lead FIFO kept full by the matched filter, which runs ahead
       during the swap gap. The job threshold includes the cubic look-ahead of 3.
     - ``dv/unit/timing:r5_sps4_slow``, ``r5_sps4_fast``, ``r5_sps2_slow``, ``r5_sps2_fast`` (80 jobs each) and the same four runs of ``dv/unit/engine``; advance bounds asserted in ``rtl/sva/nzc_timing_sva.sv``
   * - R6
     - START after reset primes the filter from the H samples before the resume index, never written (X in
       simulation, garbage in silicon). After a retune or a gap they are stale samples of the old epoch.
     - high
     - After a discontinuity the resume index is the H-th new sample, so history always comes from the new
       epoch.
     - ``dv/unit/buf:start_prime``; ``dv/top/system:reset_start`` with RAM models that read X before the first write
   * - R7
     - A 50 Msym/s carrier loses signal in mid-job. With a long grant wait, a once-a-job judgment reports
       after about 900 symbols.
     - high
     - Loss of signal is detected in each tuner from its output power over at most 128 symbols,
       independently of grants.
     - ``dv/unit/tuner:los`` and ``dv/unit/tuner:los_neighbours`` (report latency in symbols); ``dv/top/load:events`` (a 50 Msym/s carrier fades out for 3,000 cycles under full load and must be reported within 512 symbols) and ``dv/top/load:los_slow`` (250 ksym/s)
   * - R8
     - Seven carriers at 50 Msym/s and nine at 1.111 Msym/s. Granting the oldest eligible carrier first
       delays carrier 6 a little at every burst of slow jobs until its buffer overflows, with no overrun
       flagged.
     - high
     - Grant by data age, computed by the buffer from the exactly periodic tuner output. The wait bound is
       derived in the scheduler specification. Longest wait and buffer high-water mark are reported.
     - ``dv/unit/sched:r8``; ``formal/nzc_sched.sby``
   * - R9
     - 360 Msym/s nominal with a +100 ppm symbol clock gives 90.009% occupancy against a limit of 90%.
     - medium
     - The aggregate is the sum of the actual symbol rates, clock offsets included. Occupancy is measured
       over at least 2\ :sup:`24` cycles.
     - ``dv/unit/sched:occupancy``; ``make load-long`` (the review mix at the top level over one 2^24-cycle window: 89.93% for the pair of engines)
   * - R10
     - Two 32-bit adds take 2.2 ns of the 2.222 ns period at the slow corner, so two adds a stage cannot
       close timing.
     - medium
     - One multiply, or one add and a select, per pipeline stage. Every loop latency is fixed in the
       specification and the C model before its RTL.
     - ``make synth`` timing report at the slow corner (see the implementation section)
   * - S1
     - nzc_timing runs the Gardner detector on samples not yet derotated or realigned. For OQPSK the Q
       rail is half a symbol late, so the mean errors of the two rails cancel at every timing offset and
       the loop sees only noise.
     - high
     - For OQPSK the timing error is formed in nzc_carrier from derotated samples, as the I-rail error
       minus the Q-rail error, and fed back to nzc_timing with a fixed latency.
     - ``dv/unit/carrier:oqpsk_errors``, ``pullin_oqpsk_5pct``, ``acq_oqpsk_14db``; ``dv/unit/timing:oqpsk_sps4_slow``, ``oqpsk_sps2_fast``; ``dv/top/engine_model:top_oqpsk_slow``; ``dv/unit/carrier:acq_oqpsk_1pct``, ``acq_oqpsk_40db`` and the ``*_block`` runs, which pass since the phase detector takes each rail at its own instant.
   * - S2
     - A slipped carrier's unique word ends on the last symbol of a job. nzc_frame finds the rotation after
       nzc_carrier has saved that carrier and loaded the next one, so the correction is lost or applied to
       the wrong carrier.
     - high
     - Feedback carries its carrier. A result arriving after the token is written into that carrier's
       carrier-stage context before the carrier is released. nzc_frame rotates the symbols in flight.
     - ``dv/unit/carrier:feedback_rotations``, ``dv/unit/frame:slip_at_job_end``, ``dv/unit/frame:slip_near_job_end``
   * - S3
     - STOP or RETUNE while frame F's record is held. The next job loads initial state, slot F never gets
       its record, and the write index, which advances in slot order, is stuck for good.
     - high
     - nzc_frame closes before the context is lost. A close job after STOP, and the first job of a new
       epoch, send the held record flagged UNCHECKED and close a partial frame flagged TRUNCATED.
     - ``dv/unit/frame:close_open``, ``close_held``, ``fresh_open``, ``ctx_lost``, ``close_after_other``
   * - S4
     - An 8PSK loop slips by 45 degrees just after a pilot block. The next pilot shows 45 degrees, which is
       not counted as a slip, so up to 4,096 symbols of wrong LLRs go out unflagged.
     - high
     - A slip is any nonzero rotation, in multiples of 45 degrees for 8PSK and 90 degrees otherwise. Each
       is corrected and flagged.
     - ``dv/unit/frame:slip_8psk`` (every multiple of 45 degrees), ``dv/unit/frame:slip_qpsk``
   * - S5
     - A job of carrier A is ready at cycle 1,000 and a stream gap comes at 1,200. With a free engine the
       job runs, with busy engines it is discarded, so A's output depends on other carriers' load. An
       overrange sample after job n's data but before its grant flags job n.
     - high
     - Discontinuities and flags are recorded against sample indices. Every job whose threshold samples
       were written before the discontinuity runs, and each job carries only its own samples' flags.
     - ``dv/unit/buf:gap_pending``, ``dv/unit/buf:flags`` (two buffers with different grant timing must form the same jobs, ctx_reset included), ``dv/unit/buf:ctx_seq`` (a context report lands on the job after the lost one in both buffers, one of which has not yet granted the lost job).
   * - S6
     - A 250 ksym/s carrier at k = 8 between two carriers 6 dB stronger at 300 kHz spacing. About half of
       each neighbour's power lies in the tuner passband, so the measured power falls by only 1 dB when
       the wanted carrier disappears, and loss of signal is not reported reliably.
     - medium
     - Loss of signal is measured through a 23-tap low-pass filter whose coefficients software sets per carrier from the samples per symbol and roll-off. For two neighbours of roll-off 0.2, 6 dB stronger at 1.2 times the symbol rate, their power through the filter lies 57.9 dB (3 samples a symbol) to 39.2 dB (4 samples a symbol) below that of the wanted carrier.
     - ``dv/unit/tuner:los_neighbours``, ``dv/unit/tuner:los_neighbours_near`` and, at 3.5 samples a symbol through the top level, ``dv/top/load:los_neighbours`` (all pass)

Equalizer, OQPSK, pilots and loss of signal
-------------------------------------------

A later review read the requirements and the plan's section on the equalizer, OQPSK, pilots and loss of
signal, and reported the five cases below. Each was fixed in the plan before the RTL.

.. list-table::
   :header-rows: 1
   :widths: 5 33 7 30 25

   * - case
     - failing case
     - severity
     - fix
     - test or run
   * - E1
     - OQPSK on a flat channel with the taps at the centre. The decision-directed error taken at the on-time
       instant includes the Q rail half-way through its transition, so the update settles near 0.54 on two
       taps and self-interference is about -9 dB.
     - high
     - Each rail is updated at its own instant: the I error with the on-time regressor, the Q error with the
       mid-symbol regressor.
     - ``dv/unit/eq:oqpsk_dd`` (every tap update compared with the model); ``dv/top/engine_model_eq:oqpsk_eq``
   * - E2
     - An OQPSK carrier in lock takes a 90-degree step. The loops return to 0 degrees, go to 180 degrees or
       move timing by half a symbol with the rails swapped, and the frame is not flagged.
     - high
     - Once the timing has moved, the rail-swapped alignment lies on the symbol positions and the
       unique-word and pilot checks find it as a rotation of 90 or 270 degrees. On OQPSK nzc_carrier
       takes that rotation as a rail swap (the output pairing moves half a symbol and the rails swap from
       the landing position on) instead of a quarter turn of the phase, and nzc_frame flags the held frame
       and the frame it opens. A swap back to the unswapped pairing moves the symbols one symbol later, and
       a swap found while the timing still moves can be followed by a move one symbol earlier, so on OQPSK
       the unique-word check also accepts the word one symbol either side and moves the frame there in
       place, with the held frame flagged SLIP. The phase detector takes each rail at its own instant, so
       90 degrees is no stable point for given timing. A frame during which a short-window carrier lock
       metric dropped is flagged CARRIER_DROP, its record held until the window has closed. The metric
       counts bad payload symbols only, because nzc_frame tells nzc_carrier where the unique words and
       pilot blocks fall once a unique word is found, also after a move, so it runs at DROP_THR = 40 in
       every testbench without flagging clean frames. A step that the timing does not follow leaves the
       rails crossed, and nzc_carrier turns such a carrier back itself (OQPSK quarter turns and words one
       symbol away).
     - ``dv/unit/carrier:drop_qpsk_step``, ``drop_8psk_step``, ``oqpsk_errors``; ``dv/unit/frame:carrier_drop``, ``shift_oqpsk``, ``shift_late_job_end``, ``shift_early_job_end``; ``dv/top/engine_model:oqpsk_steps``, ``oqpsk_quarter_back_1`` to ``3``, ``oqpsk_quarter_twice_1`` to ``3``; ``dv/top/system:oqpsk_steps_1``, ``oqpsk_steps_2``, ``oqpsk_steps_3`` (90, 180 and -90 degree steps after slips, payload check: every frame with wrong data flagged), ``oqpsk_quarter_back_1`` to ``3`` and ``oqpsk_quarter_twice_1`` to ``3`` (+90 then -90 and +90 then +90 degrees, frame lock held, at most one frame lost per step); ``dv/top/load:drop_step`` (a 44-degree step inside a QPSK payload at 20 dB that the loop absorbs without a slip: the frame is flagged CARRIER_DROP); ``dv/top/load:mix`` and ``dv/top/system`` (payload check: no error-free frame flagged by the drop alone); ``dv/unit/carrier:turn_oqpsk_90``, ``turn_oqpsk_neg90`` (quarter turns); ``dv/unit/frame:flywheel_late``, ``shift_oqpsk_quarter``; ``dv/top/system:oqpsk_quarter_827`` and ``oqpsk_quarter_return`` (at most one frame lost per step, every step flagged SLIP).
   * - E3
     - QPSK with pilots, a 90-degree step just before a pilot block. The pilot estimate applies -90 degrees
       and the slip correction another -90, so the phase alternates at every pilot.
     - high
     - nzc_carrier applies only the pilot residual, wrapped to half the symmetry angle. The multiple of the
       symmetry angle comes only from the slip decision of nzc_frame.
     - ``dv/unit/carrier:pilot_step_qpsk_90``, ``pilot_step_qpsk_180``, ``pilot_step_8psk_45``; ``dv/unit/frame:pilot_phase_slip_qpsk``
   * - E4
     - OQPSK at 10 dB in lock. The lock detector of nzc_timing works before derotation, where on-time and
       mid-symbol energies are equal at every timing offset, so the carrier toggles between lock and unlock.
     - high
     - The OQPSK timing lock metric is formed in nzc_carrier from the derotated rails at their own instants
       and returned on the timing-error path.
     - ``dv/unit/timing:oqpsk_sps4_slow``, ``oqpsk_sps2_fast`` (80 jobs each, 20,480 symbols, at 14 dB: no loss of timing lock once it is reached); ``dv/top/system:oqpsk_fade`` (a real loss of timing on OQPSK after a fade is reported and flagged, and the carrier reacquires within its limit)
   * - E5
     - A divergence at payload symbol 1,016 crosses the threshold at symbol 1,059, after the frame's record
       was released at 1,056, so the frame goes out unflagged.
     - high
     - Every frame overlapping the detection window is flagged EQ_RESET, and every frame until decision-directed
       mode resumes. A record is held until the window covering its last symbol has closed.
     - ``dv/unit/frame:eq_div_end``, ``eq_div_end_acq``, ``eq_div_next``, ``eq_acq_frame``; ``dv/unit/eq:div_step``, ``div_channel``; ``dv/top/equalizer:diverge`` (a channel change at payload symbol 1,016 through nzc_top: that frame and the next flagged EQ_RESET, no frame lost, the other carriers bit-exact)

Shared equalizer update, OQPSK slip detection and 8PSK acquisition
------------------------------------------------------------------

Three later changes altered the plan: the equalizer update shares its multipliers over two cycles, so an
OQPSK symbol updates one rail (the I rail at positions 4k + 1, the Q rail at 4k + 2); nzc_carrier reports
a quarter turn that the OQPSK loops make on their own from the loop phase's movement over 128-symbol
windows; and 8PSK carriers acquire with the block frequency estimate instead of the FLL. A reviewer who had
no part in them read the requirements, the plan and the changed specification sections. No fault was shown
in the equalizer rules: the delayed-LMS pairing of each rail with its own regressor, the dropped slots
around a divergence, the discard of errors after the token and the bank budget of 58 cycles were worked
through, and case E1 still holds because each rail keeps its own regressor. The cases below were shown.

.. list-table::
   :header-rows: 1
   :widths: 5 33 7 30 25

   * - case
     - failing case
     - severity
     - fix
     - test or run
   * - U1
     - An 8PSK carrier with the block estimate loses its signal for many jobs. A block sum of noise passes
       BLK_MIN in about 4% of jobs and raises the gear, only a fall of timing lock resets the gear, and
       after the return each estimate reads the residual modulo the gear's range, so the carrier can stay a
       multiple of that range off and never reacquire.
     - high
     - A job flagged LOS applies no block term, restarts the gear and sets a recover bit (CARRIER state
       word 1), which the first job that ends in lock clears. While it is set, a job whose samples carry
       eq_div or eq_acq also applies no block term and restarts the gear, because the block sums taken
       while the equalizer reacquires after the fade read false residuals at full power. In the same jobs
       the AGC keeps its gain and the equalizer restarts from the centre tap in CMA mode, so the
       reacquisition after the return starts from the settings held before the fade.
     - ``dv/unit/carrier:los_8psk_block``, ``dv/unit/eq:los_restart``, ``dv/unit/mf:los_hold``;
       ``dv/top/equalizer:8psk_fade_block`` (first error-free frame 1,452 symbols after the return, no
       frame lost)
   * - U2
     - A quarter turn whose response of about 60 symbols straddles two windows moves each window about
       -22 and -24 (2^-8 turn), below the one-window threshold of 36, and the pair about -46, below the
       pair threshold of 48, so the slip is not reported.
     - medium
     - The pair test takes the excursion over the window and the one before it (entered by its end value)
       against 40. Through the top level the responses to a quarter step lasted 120 to 250 symbols and
       summed to 47 or more, so a split step was caught by the earlier rule as well.
     - ``dv/unit/carrier:slip_oqpsk_straddle``, ``slip_oqpsk_straddle_job``;
       ``dv/top/system:oqpsk_quarter_split`` (step 46 symbols into a window, SLIP flag and interrupt)
   * - U3
     - The loops turn +90 degrees and back within one window, with no unique word or pilot between. The
       window measures only the net movement, so nothing is reported, and the symbols in between are
       decided on swapped rails.
     - medium
     - Each window tests its excursion (highest less lowest point of the movement, the start counting as
       0) against 36. Through the top level a +90 and a -90-degree step 60 symbols apart moved the loops by
       at most 22 degrees, so no slip is found there and the frame is flagged CARRIER_DROP only. Listed in
       the known issues.
     - ``dv/unit/carrier:slip_oqpsk_return``; ``dv/top/system:oqpsk_quarter_return`` (fails, known issue)
   * - U4
     - A stream gap on a locked OQPSK carrier. The carrier keeps lock and its loop state while the true
       phase after the gap is random, so the first window can move 51 degrees or more and report a slip
       that no frame carries.
     - low
     - nzc_frame ignores a slip found by nzc_carrier while frame sync is in SEARCH, because no frame can
       carry it and the unique-word check that ends the search resolves the rotation.
     - ``dv/top/system:oqpsk_gap`` (every SLIP cause carried by a frame flagged SLIP)
   * - U5
     - The trials behind the block-estimate setting counted a carrier as pulled in with up to 100 errors in
       its second frame, 2.4 times theory, which does not show the 0.3 dB target at 1% offset.
     - low
     - The setting is measured against the symbol error rate target itself at 0.2% and 1% offset.
     - ``dv/top/load:ser_8psk``, ``ser_8psk_1pct``
   * - U6
     - The context store's budget table gave the EQ bank 2 configuration loads (56 accesses for both
       engines) and the CARRIER bank 2 state words, against 3 and 3 in the stage specifications.
     - low
     - The table gives 58 and 16 accesses for both engines.
     - ``dv/unit/eq:swap_events``; ``dv/top/equalizer:load_mix`` (longest swap of each engine at full load
       with the equalizer, asserted within 64 cycles)


Frequency hold
--------------

A later change keeps the FLL and the block estimate of nzc_carrier off once the carrier has locked while
nzc_frame holds its frame position (Carrier stage, Frequency hold). A reviewer read that section and ran
the C model of the whole chain with and without the hold, making a frequency step out of phase steps
because the generator had none. A short fade, a fade that outlasts the flywheel, a loss of signal in the
first frame, a false detection, START, STOP, RETUNE, a lost context and phase steps of QPSK and 8PSK were
worked through without a fault. The cases below were shown.

.. list-table::
   :header-rows: 1
   :widths: 5 33 7 30 25

   * - case
     - failing case
     - severity
     - fix
     - test or run
   * - F1
     - A carrier frequency step while frame sync holds. The unique-word checks still pass on a carrier that
       turns by less than a half turn over the word, so nzc_frame never searches and held is never
       released. With a step of 0.5% of the symbol rate on QPSK at 20 dB, and of 0.3% on 8PSK at 24 dB,
       every frame after the step carried wrong data, against one frame without the hold.
     - high
     - The hold applies to OQPSK alone, and it ends at the capture of the second job in a row that ends
       held with the lock flag down (a 2-bit count in CARRIER state word 2, jobs flagged LOS not
       counted). A count short enough for the QPSK step gave up most of the OQPSK quarter-step gain.
     - ``dv/top/equalizer:qpsk_freq_step`` and ``8psk_freq_step`` (runs_long, at most one frame lost or
       with wrong data from the frame of the step on); ``make chain-sweep`` (``top_qpsk_freq_step`` and
       ``top_8psk_freq_step``, seeds 1 to 4, 28 of 28 trials each); ``dv/unit/carrier:hold_oqpsk_freq_step``
       (an OQPSK step of 0.5% under synthetic spans, the hold ended by the count)
   * - F2
     - The PLL's integral term is the only frequency path while held, and its pull range was not given.
       A symbol-rate model of the loop filter (KP = 6, KI = 13, FLL off, 5 seeds) pulled in QPSK steps of
       up to 0.4% at 10 dB in every seed and failed at 0.5% in 4, and pulled in 8PSK steps of 0.2% at
       16 dB in 4 and failed at 0.25% in 4.
     - low
     - Frequency hold gives the range of OQPSK while held, measured on the C model of the chain with the
       hold and no count (0.2% of the symbol rate at 20 dB relocked in 24 of 26 trials, 0.3% took 1,302
       symbol centres or more), and the 512 symbols that a larger step costs with the count.
     - ``make chain-sweep`` (``top_oqpsk_freq_step``, 0.2% at 20 dB, 2 of 28 trials pass with the count
       and 0 without the hold; the OQPSK loops lose 2 to 8 frames after the step either way)
   * - F3
     - Lost FRAME state. The section said that held stays set through the search that follows a FRAME state
       word read with a double-bit error. That error pulses ``ctx_buf_reset``, so the carrier's next job is
       fresh and loads held, framed and nu as in the initial state.
     - low
     - The paragraph is corrected. The rule is unchanged.
     - A fault-injection run with a double-bit error in a FRAME state word that compares CARRIER state
       word 1 and nu of the next job with the C model: not run.
   * - F4
     - On the first quarter-step row of the sweep, 2 of 294 trials wrote one unflagged frame with wrong
       data (7 and 1 of 2,048 bits) with the hold and none without it.
     - low
     - None for the rule. On the second row 2 trials did so with the hold and 2 without it, and one of
       them falls before the first step, so the difference is not shown to come from the hold.
     - The sweep logs of ``make chain-sweep`` name the seeds and start beats (Verification, Frequency
       hold). A rerun with the slip excursions and drop counts traced around the wrong bits: not run.

OQPSK quarter turns and words one symbol away
---------------------------------------------

nzc_carrier now turns a held OQPSK carrier back by a quarter turn when a window of its rail metric shows
the rails crossed, and nzc_frame opens a FLYWHEEL frame after a late word check at the word's place and
turns and stamps the check symbol of an early word. A reviewer who had no part in these changes read the
requirements, the plan and the changed sections (Carrier stage: OQPSK, Frequency hold, Loop latency,
Feedback from nzc_frame, State words; Frame stage: OQPSK, Feedback and symbols in flight, Timestamp) and
worked the cases below through them. A feedback rotation and a turn landing together, a turn of the job's
last window, a 180-degree step, a fresh job or a context error between, and early and late words at a job
boundary checked out.

.. list-table::
   :header-rows: 1
   :widths: 5 33 7 30 25

   * - case
     - failing case
     - severity
     - fix
     - test or run
   * - Q1
     - A +90-degree step at the first symbol of a 32-symbol unique word. The window that holds it is 11 of
       16 crossed and does not turn, the next one turns, and the turn lands after the word. The word's
       check still finds the quarter rotation on half correlations and toggles the rail swap, so the
       carrier is corrected twice, the next words are found one symbol away and three frames are flagged.
     - medium
     - While the turn flag is set, a quarter rotation leaves the rail swap alone and turns theta by the half
       turn left between it and the direction of the turn, which CARRIER state word 2 keeps (Carrier stage,
       Rail swap). A check that finds the rotation before the turn is decided still toggles the swap, and
       that case is listed in the known issues.
     - ``dv/unit/carrier:turn_oqpsk_check``, ``turn_oqpsk_check_neg`` (fail without the rule); the sweeps of
       Verification, Frames after an OQPSK quarter step (21 of 462 quarter-step trials of the C model of
       the chain fail, against 32 without the rule)
   * - Q2
     - A rail swap back at one word moves the symbols one symbol later, so the next word ends late. When
       that word is missed at its place and one symbol late, the FLYWHEEL frame is opened at its place, one
       symbol early against the moved symbols, and carries wrong data until the next word is found late.
     - low
     - None. nzc_frame does not know the direction of the last swap. The frame is flagged FLYWHEEL.
       Listed in the known issues.
     - Not run
   * - Q3
     - The sections disagreed: Loop latency had no term for the quarter turn in theta and theta_save, the
       table of state words gave the hold count as 0 to 2 against 0 and 1, and Rail swap turned the kept
       samples of every quarter turn by -90 degrees.
     - low
     - The turn T_q is in Loop latency, the hold count reads 0 or 1, and Rail swap turns the kept samples
       the same way as theta.
     - ``dv/unit/carrier:turn_oqpsk_90``, ``turn_oqpsk_neg90`` (every output and saved word, theta_save
       included, equal to the C model)
   * - Q4
     - Two readings: whether a centre whose score reaches 255 clears the turn flag before its own turn
       test, and whether the phase errors of known symbols count in the direction sum.
     - low
     - Quarter turns says both: the flag is cleared first, and known symbols count, as the OQPSK loop
       takes them.
     - ``dv/unit/carrier:turn_oqpsk_90``, ``turn_oqpsk_neg90``, ``turn_oqpsk_clean*`` (model comparison)
   * - Q5
     - late is cleared only by a close, disc, fresh or lost-context job. A late check pending at the end of
       an OQPSK job, followed by an UPDATE that changes the modulation, takes the late check in the first
       symbol of a job of another modulation.
     - low
     - None. Listed in the known issues.
     - Not run

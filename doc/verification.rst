Verification
============

The block is verified against one transaction-level reference model in C, written from this specification
without reference to the RTL. The model has one function per unit, and its transfers between units are the
RTL's transfers: ingest beats to tuner samples, tuner samples to buffer samples and job descriptors, engine
outputs per job, and DMA bursts and ring commits. At the top level every unit boundary that the model covers
is checked transfer for transfer by a checker bound into the unit, so a fault is reported at the unit that
made it and in the cycle it became visible. Because a carrier's output depends only on its own samples,
context and resume indices, results are compared per carrier and the order between carriers is free.

Stimulus comes from a NumPy generator that writes the ADC stream of each run and the transmitted frames on a
seed given on the run's command line. A floating-point receiver in NumPy and SciPy holds the tracking loops
and the symbol error rate to theory.

Testbench
---------

The testbench is built from plain classes, interfaces and modules. There is no UVM layer.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - component
     - function
   * - ``nzc_tb_adc`` (dv/tb/nzc_tb_pkg.sv)
     - plays a beat file (hex, or little-endian binary with the ``.bin`` suffix) onto the AXI4-Stream input,
       one beat a cycle from the first clock edge after ``rst_n`` rises, and never waits, as a link would
       not. Beats offered while ``rst_n`` is low are lost, and so are those of the two cycles after it
       rises, because the synchronized reset is held that long (one beat at the start of a run, where the
       first beat is offered one edge after the release). The latter are counted apart from the beats lost
       once the block is ready, which only a stream gap causes. A stream gap
       drops the beat of that cycle, as a broken link would. Gaps are placed at fixed stream cycles or
       drawn at random.
   * - ``nzc_tb_axi_mem``
     - AXI4 write slave with a sparse byte memory. AWREADY and WREADY are random with a programmable
       percentage and can be held low in periodic windows. B responses get a random delay and may leave out
       of order between IDs, never within one ID. SLVERR or DECERR is returned for an address range or for
       the n-th burst of an ID, and such a burst does not write memory.
   * - ``nzc_tb_apb``
     - APB4 requester with wait-state handling, PSLVERR capture and a wait limit.
   * - ``nzc_tb_watchdog``
     - fails the run after a cycle limit or a programmable number of cycles without progress.
   * - ``nzc_tb_report``
     - prints an ``NZC_ERROR`` line for every error, most of them starting with the name of their check and
       a colon (``frames:``, ``events:``, ``load:``), and exactly one ``NZC_RESULT`` line per run.
   * - ``nzc_tb_ingest_check``, ``nzc_tb_tuner_check``, ``nzc_tb_buf_check``, ``nzc_tb_sched_check``,
       ``nzc_tb_dma_check``
     - bound into ``nzc_ingest``, every ``nzc_tuner``, ``nzc_buf``, ``nzc_sched`` and ``nzc_dma`` by
       dv/tb/nzc_tb_binds.sv; each feeds the unit's observed inputs to the model and compares the unit's
       outputs. The DMA checker also compares every engine output entry with the engine model.
   * - ``nzc_tb_top``
     - instantiates ``nzc_top``, runs the generator, programs the carriers through the register header
       (sample-domain registers, the ring and every symbol-domain word, read back before START), consumes
       the rings as software would and checks the reset behaviour at the ports.
   * - events (``nzc_tb_top``)
     - a stream run can carry a list of events (``+events=kind:carrier:at``), each at a stream cycle or after
       the carrier's N-th job release (``jN``): context bits flipped in the RAM model of a context bank,
       a ring held full, a SLVERR or DECERR on one burst of a slot, a buffer overloaded on purpose, and
       START, STOP, RETUNE and UPDATE through the shadow registers. A carrier can also be stopped before the
       tuner's first sample reaches the buffer, or a set number of samples into a segment that a stream gap
       opened during one of its jobs. A carrier that ran before is started with its ring image dropped, so
       the payload check sees only frames after that START. Carriers can be left stopped at the start
       (``+carriers_on``), and the payload check can leave out carriers whose frames are judged by the
       event's own rules (``+frames_skip``)
   * - copy-select prediction (``nzc_tb_top``)
     - in runs with events, the cycle of every flip of a carrier's configuration copy is predicted from the
       flip request, ownership and sweep rule of the context store specification and compared with the copy
       select of the store. A configuration staged for UPDATE enters the engine model at that flip, so the
       job running at the command and the next one are both compared bit for bit. The flip also ends the
       model's double-bit marks on the old active copy, and a shadow word damaged by an event becomes a
       marked active word
   * - reference run (``nzc_tb_top``)
     - a run with ``+reference_drop`` runs the same simulation again as ``<run>_reference`` without the named
       plusargs (and with those of ``+reference_add``), and compares the ring image of every carrier in
       ``+reference_compare``, slot by slot, with the image of the reference run
   * - dv/tb/nzc_tb_cfg.c
     - the symbol-domain words software writes: root raised cosine taps for the carrier's roll-off at its
       tuner rate (41 taps, unit DC gain, rounded to Q1.15), unique word and pilot word, payload length,
       the loop, AGC and LLR settings, the EQ bank words and the reference radius REF (8,000 for the AGC
       target of 2^26) in builds with the equalizer, and the twelve loss-of-signal coefficients
       (TUNER_LOS_COEF0 to 5) from the carrier's samples a symbol and roll-off by the formula of the tuner
       specification. A scenario can choose the loop settings with ``cfg_`` keys. The testbench passes
       NZC_HAS_EQ and NZC_HAS_OQPSK to the engine model before the first job
   * - dv/gen/nzc_frames.py
     - reads the ring image that the testbench writes at the end of a run, finds the transmitted frame of
       every record by its unique-word timestamp and compares the sign of every LLR with the transmitted
       payload bit. A frame with any flag other than OVR and SATURATION is counted, not compared, and
       every other frame must match, the first frames of a carrier included. The stamp of every record
       without TIMING_UNLOCK, ACQUIRE, SLIP and CTX_ERROR, whatever its other flags and its data, must lie
       within the bounds of the Timestamp section (Frame stage) of the input sample at which the generator
       placed the first symbol of its unique word, the carrier's timing offset and clock offset included.
       This part of the check is named ``stamp``. dv/gen/nzc_events.py applies the same check to the
       carriers it watches. The testbench programs TS_OFFSET by the rule of that section.
       With ``+channel_errors`` (``--channel-errors``) an unflagged frame is correct when its record
       matches a transmitted frame, holds the whole payload, carries a stamp within those bounds and has
       at most K symbol errors. K is the count that a binomial over the frame's payload symbols at twice
       the theoretical symbol error rate of the carrier's Es/N0 exceeds with a probability of at most
       1e-6: 45 of 1,024 symbols at a rate of 1e-2 (mean 20.5), and 0 for QPSK at 20 dB. A wrong
       ambiguity or a frame misplaced by one symbol leaves about half or more of the symbols wrong.
       ``+first_frame=N`` (``--first-within N``) requires of the first carrier a correct unflagged frame
       whose unique word begins at most N symbol periods after the stream beat at which the carrier's
       START write completed
   * - ``nzc_tb_load_cover`` (dv/tb/nzc_tb_load_cover.sv)
     - bound into ``nzc_buf`` by dv/tb/nzc_tb_load_binds.sv in the default top-level build. Its cover
       properties count the cycles in which ``buf_sched_ready`` rises for two carriers (``ready_same_cycle``) and those in
       which two of the rising carriers also have equal data ages, so both buffers reached their job
       threshold in the same cycle (``threshold_same_cycle``).
   * - dv/gen/nzc_events.py
     - reads the status log that the testbench writes for the carriers named by ``+watch`` (STATUS and the
       carrier interrupt causes, polled every 256 cycles and logged against the stream beat) and the ring
       image, and checks them against the scenario's fades and phase steps (see Channel events).

The memory slave checks the AXI rules that the DMA relies on and that the interface promises: INCR bursts of
16-byte beats, at most 16 beats, no burst across a 4 KB or a 256-byte boundary, 16-byte aligned addresses,
AWID below the carrier count, AWLOCK and AWQOS at zero, AWCACHE and AWPROT as programmed, W handshakes only
for an address already accepted and in AW order, WLAST on exactly the last beat, WSTRB all ones inside a
burst and contiguous from byte 0 on the last beat, valid and payload held while stalled, no read request,
and RREADY and BREADY high out of reset.

The memory slave is reset with the block, as the interconnect in front of a real memory would be. A burst
whose AW was accepted and a B response not yet given are dropped at the reset, and a W beat or a B handshake
after it is not matched to anything issued before it. Nothing is expected of memory written before a reset
of the block. Beats already taken stay written, but the testbench discards its memory image when it asserts
the reset, so the frame check sees only frames written after the restart. The model of every unit returns to
its state after initialization at the same time. The block counts timestamps from the first beat it takes
after its last reset and stamps the beat taken in cycle c at 2 (c + 7), so the ring image adds twice the
stimulus file index of that first beat and subtracts 14, which puts record timestamps in the generator's
time base.

Reference model
---------------

.. list-table::
   :header-rows: 1
   :widths: 26 36 38

   * - unit
     - model function (dv/model)
     - transfer checked
   * - nzc_ingest
     - ``nzc_model_ingest``
     - every cycle: output beat, timestamp, gap pulse, saturation count and status
   * - nzc_tuner
     - ``nzc_model_tuner``
     - every cycle: output sample and flags, loss-of-signal level and power
   * - nzc_buf
     - ``nzc_model_buf_sample``, ``_epoch``, ``_enable``, ``_ready``, ``_grant``, ``_done``
     - every grant: the job descriptor; every cycle: ready only for a job the model offers, with its data age
   * - nzc_dma
     - ``nzc_model_dma``
     - every W beat: burst address, length, strobes and data per carrier in issue order; every commit: the
       write index and a preceding OKAY record response
   * - nzc_sched
     - ``nzc_model_sched_cycle``
     - every cycle: grant valid, carrier and engine (snapshot by data age, decision log2(N) + 1 cycles
       later, ownership and queued flags); at the end: the job count of every carrier since the last clear
   * - engine stages
     - ``nzc_model_engine_job`` with one file per stage (nzc_model_mf.c and the others)
     - run at every grant on the model buffer's contents; every engine output entry (kind, data) in job
       order per carrier, the entry count up to JOB_END, and the resume index the engine returns
   * - nzc_regs
     - none yet
     - 

The ingest, tuner, buffer and DMA functions compute their outputs cycle by cycle where the specification
fixes the cycle, so their checkers compare exact cycles. The buffer checker compares the ready output with a
lag of up to eight cycles, because the chain settling rules are not modelled. The tuner's FIR and halfband
taps are read at run time from the tables that dv/gen/nzc_tuner_coef.py designs, which the generator writes
beside each run.

Two behaviours are not predicted by the model, so the tests avoid them where bit-exact comparison is
required:

* the ready output of a carrier whose buffer overflows, and which sample the full buffer drops. After an
  overflow a resume report often leaves a closed head record whose next job cannot complete. The lane
  removes that record when it judges the chain again and raises ready for the next record's job nine cycles
  after the model offers it, one cycle past the buffer checker's lag. The model frees the removed record's
  samples in the cycle after the report, four cycles before the lane does, so a sample taken in between
  could be written by the model and dropped by the lane. With the overflowing carriers compared,
  faults:overflow and faults:overflow_flag match the model on every job descriptor, overflow count and
  engine output after the overflow and fail only that lag;
* the ring-full decision at a frame start while software moves the read index, because the frame start is
  judged in the cycle the allocator handles it, which the specification leaves open. Tests either keep the
  ring from filling or hold the read index still.

Stimulus
--------

``dv/gen/nzc_gen.py <scenario> --seed N --out DIR`` reads a scenario from dv/tests/cases and writes, for a
run named after the scenario:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - file
     - content
   * - ``<run>.beats.hex`` or ``.bin``
     - 64-bit beats, I0 [15:0], Q0 [31:16], I1 [47:32], Q1 [63:48], sample 0 first
   * - ``<run>.cfg``
     - per-carrier settings for the testbench (NCO word, k, samples per symbol, UW, pilots, ring sizing)
   * - ``<run>.carrier<c>.json``
     - transmitted frames: first symbol, UW sample time, payload labels and bits, pilot offsets
   * - ``<run>.taps``
     - tuner sine, FIR and halfband tables for the model

Each carrier is an exact sum of RRC pulses evaluated at its own symbol clock (clock offset in ppm), generated
at a power-of-two fraction of 900 MSps with at least four samples per occupied bandwidth and interpolated to
900 MSps with a Kaiser window of beta 10. Its centre is placed on the NCO word, so the carrier offset is the
only frequency error the demodulator sees. Phase noise is a Wiener process given as its variance per symbol.
Fades are gain steps, ramps in dB and loss-of-signal intervals, and phase steps are given in degrees, both at
symbol times. White noise is set by each carrier's Es/N0 against one noise floor for the whole band. The sum
is scaled so that its nominal complex RMS sits ``backoff_db`` below 32,768, then rounded and saturated to
16 bits, and saturated rails are reported.

.. list-table:: Scenario keys per carrier
   :header-rows: 1
   :widths: 28 72

   * - key
     - meaning
   * - ``modulation``
     - bpsk, qpsk, oqpsk or 8psk
   * - ``symbol_rate``, ``rolloff``, ``span``
     - 250e3 to 50e6, 0.05 to 0.35, pulse span in symbols either side
   * - ``frequency`` or ``nco_word``
     - carrier centre in Hz or as the tuner word
   * - ``offset`` or ``offset_fraction``
     - carrier offset in Hz or as a fraction of the symbol rate; a pair [low, high] draws the fraction
       uniformly from the carrier's own seed
   * - ``ppm``
     - symbol clock offset
   * - ``esn0_db`` or ``power_db``
     - level against the noise floor, or absolute when the scenario has no noise
   * - ``phase_noise``
     - phase variance per symbol in rad^2
   * - ``fades``, ``phase_steps``
     - lists of events at symbol times
   * - ``frequency_steps``
     - list of carrier frequency steps, each a change ``fraction`` of the offset in units of the symbol
       rate from symbol ``at`` on
   * - ``echoes``
     - multipath: copies of the carrier, each with a ``delay`` in symbols, a level ``db`` and a
       ``phase_deg``
   * - ``uw_length``, ``uw``
     - 32 to 128 BPSK symbols, random from the seed unless given
   * - ``payload_length``
     - 1,024 to 65,536 symbols, or a range drawn per frame
   * - ``pilot_length``, ``pilot_spacing``, ``pilot``
     - 8 to 64 symbols every 256 to 4,096 payload symbols
   * - ``hb_count``
     - halfband count, otherwise the largest k that leaves at least 2 samples a symbol
   * - ``start_cycle``, ``stop_cycle``
     - when the carrier is on the air
   * - ``cfg_...``
     - settings passed to the testbench as they are, in place of the recommended setting of the carrier's
       modulation (Loop settings, Symbol engine): loop gains and shifts, the timing loop's tracking shifts
       ``cfg_timing_kp_track`` and ``cfg_timing_ki_track``, ``cfg_carrier_fll_en``, ``cfg_carrier_blk_en``,
       ``cfg_carrier_kb``, ``cfg_carrier_blk_min``, ``cfg_timing_lock_shift``, ``cfg_timing_unlock_shift``,
       the unique-word thresholds ``cfg_search_thr`` and ``cfg_check_thr``, ``cfg_carrier_ref``, the
       equalizer's ``cfg_eq_cma_en``, ``cfg_eq_dd_en``, ``cfg_eq_mu_cma``, ``cfg_eq_mu_dd`` and
       ``cfg_eq_leak``, the carrier lock threshold ``cfg_lock_snr`` (LOCK_SNR, in 2^-8 dB),
       ``cfg_agc_init_gain`` (AGC_INIT_GAIN, UQ6.10, 1,024 unless given), ``cfg_tuner_los`` (TUNER_LOS,
       written before START) and ``cfg_tuner_gain_shift`` (the gain shift of TUNER_CTRL, 0 unless given)
   * - ``comment``
     - the reason for a ``cfg_`` value outside the recommended setting, read by no program

``--trials N`` writes N runs on consecutive seeds, named after the run and the seed, in one process.

Theory
------

``dv/gen/nzc_theory.py`` gives the coherent symbol error rate of BPSK, QPSK and 8PSK (Craig's integral for
8PSK), inverts it for the Es/N0 of a target rate, converts a measured rate into an implementation loss in dB,
and derives second-order loop gains from a noise bandwidth and damping. Its floating-point receiver tunes
and decimates a generated stream, applies the matched filter and either samples at the generator's symbol
instants or tracks with a Gardner detector, cubic interpolator and PI loop followed by a decision-directed
PLL that is data-aided on unique words and pilots. ``check`` prints the symbol error rate against theory and
the loop's phase error variance against the linear estimate Bn T / (Es/N0).
``rings`` measures the symbol error rate of a top-level run from its ring image.

Symbol error rate
~~~~~~~~~~~~~~~~~

QPSK and 8PSK are measured by one rule. The records of a carrier are taken in timestamp order. Counting
starts at the first frame whose record carries neither ACQUIRE nor TIMING_UNLOCK, the first frame that the
block itself reports as wholly covered by timing, carrier and frame lock (Frame stage, Frame
synchronization). That frame and every later whole frame are counted, flagged frames included, and a frame
whose record does not match a transmitted frame or whose LLR count differs from the payload is left out. A
symbol is wrong when any of its bits has the wrong sign or a zero LLR. A point is a fixed scenario on a
fixed seed, and it needs at least 20,000 counted symbols. ``rings`` prints the errors of every whole frame
by pilot interval, marking the frames before the first frame in lock, and for each point the measured rate,
the theory at the carrier's Es/N0 and the measured Es/N0 offset (the implementation loss). The point fails
when fewer symbols were counted or the offset is larger than 0.3 dB.

Tests
-----

Top-level runs are listed in the runs files of the folders in dv/top and are started with ``make top``.
Every run starts from random initial state with assertions on.

.. list-table::
   :header-rows: 1
   :widths: 18 42 20 20

   * - run
     - stimulus and checks
     - requirement
     - review
   * - reset_start
     - noise only; ports in reset (``s_axis_tready``, AXI valid and ``pready`` low), ``s_axis_tready`` high
       within four cycles of the release and never low again, a beat offered from the first cycle after
       the release and taken in the first ready cycle, an APB read of NZC_ID in the first cycle after reset
       that must complete with the ID and no PSLVERR, ``irq`` low and no burst with no carrier started;
       ingest checker on every beat. At the end every RW, SH, W1C and context register of the global
       window and of carriers 0 and 15, and ID and VERSION, are read and compared with the reset values of
       the register header. The context words of the EQ bank read zero in builds with the equalizer and
       get PSLVERR in builds without it
     - interface, Reset
     - 
   * - reset_mid
     - as reset_start with a reset of 23 cycles in mid-traffic and a stream gap of 40 beats; the first beat
       and the APB read are checked after both resets
     - interface, Reset
     - 
   * - qpsk_two
     - the end-to-end test. QPSK at 50 Msym/s (k = 1, 2.25 samples a symbol) and QPSK at 3.2 Msym/s (k = 5,
       2.197 samples a symbol), both with 1% carrier offset, 100 ppm (+ and -), Es/N0 20 dB, 64-symbol
       unique word, 1,024-symbol payload and 16-symbol pilots every 256 symbols, over 600,000 cycles.
       Software writes every symbol-domain word, reads it back and issues START right after reset. Every
       unit checker runs, the engine model runs every job, and every engine entry and every memory burst
       is compared bit for bit per carrier. At the end at least three frames of the fast carrier must
       carry LLR signs equal to the transmitted payload, and no unflagged frame may differ
     - use case 1, build order
     - R6
   * - start_after_reset
     - the carriers of qpsk_two on another stimulus seed and another random initial state of every flop
       and RAM word. START in the first cycles after reset; engine entries compared bit for bit with the
       model, whose buffer holds zeros where the RAM was never written, so any random RAM word that reached
       a matched filter shows as a mismatch; the model also fails a job whose filter history was never
       written
     - use case 2
     - R6
   * - reset_traffic
     - the carriers of qpsk_two on stimulus seed 33 over 1,000,000 cycles, with WREADY at 70% and B
       responses held 20 to 120 cycles. After the first committed frame and no earlier than cycle 40,000,
       ``rst_n`` is asserted for five cycles in the first cycle in which a job runs on an engine, a burst
       has its AW accepted and its W beats not all taken, and a B response waits in the memory slave. The
       port checks of reset_start apply during and after this reset (ready and valid low, the first beat
       and the NZC_ID read after the release), then every register is compared with its reset value,
       ``irq`` must be low and no burst may be issued before software programs and starts both carriers
       again. The frame checks of qpsk_two apply to the frames written after the restart. The stream runs
       long enough for the 3.2 Msym/s carrier to use the 4,096 symbols allowed for frame lock after its
       START (about 576,000 cycles) and still write one whole frame (1,136 symbols) and the job that closes it
     - interface, Reset
     - 
   * - qpsk_single
     - one QPSK carrier at 10 Msym/s with pilots, 0.2% offset and 50 ppm; programmed through the register
       header and started; ingest, tuner, buffer, scheduler, engine and DMA checkers; rings consumed by
       polling the write index
     - build order, first step
     - R6
   * - qpsk_single_bus
     - as qpsk_single with AWREADY at 40%, WREADY at 60%, AW held low 2,500 of every 4,000 cycles and B
       delays of up to 300 cycles reordered between IDs
     - use case 1
     - R1, R2
   * - clear
     - the sixteen carriers of top_mix16 on stimulus seed 65 over 150,000 cycles, with a stream gap of 12
       beats, a corrected error in a state word of carrier 0 and carrier 0's ring held full for two frames.
       Once each of JOBS, SCHED_LONGEST_WAIT, INGEST_GAP_COUNT, CTX_SBE and DMA_DROPPED is non-zero, 1 is
       written to CLEAR and the counter is read in the transfer whose setup cycle follows the write's
       PREADY cycle, and must read 0. The scheduler and buffer models zero their counts on the units' clear
     - registers, Timing (CLEAR)
     - 
   * - oqpsk_1pct
     - two OQPSK carriers, 25 Msym/s at +1% and +100 ppm and 20 Msym/s at -1% and -100 ppm, Es/N0 20 dB
       (dv/tests/cases/top_oqpsk_1pct.json); model comparison and payload check, four error-free frames
       required of each carrier
     - use case 1
     - 
   * - oqpsk_steps_1 to oqpsk_steps_3
     - one OQPSK carrier at 50 Msym/s, 1%, +100 ppm and 20 dB with steps of 90, 180, -90, 90 and 180
       degrees every 5,000 symbols, each after the slip of the one before
       (dv/tests/cases/top_oqpsk_steps.json), stimulus seeds 25 to 27; model comparison and payload check,
       six error-free frames required, so every frame with wrong data must be flagged and the frames
       after each correction must be right. oqpsk_steps_2 and 3 are in ``runs_long``
     - use case 3, OQPSK ambiguity after a slip, design review E2
     - 
   * - oqpsk_quarter_back_1 to 3, oqpsk_quarter_twice_1 to 3
     - the carrier of oqpsk_steps with the recommended timing setting, a 90-degree step at symbol 6,000 and a
       -90 or a second +90-degree step at symbol 12,000 (dv/tests/cases/top_oqpsk_quarter_back.json and
       top_oqpsk_quarter_twice.json), stimulus seeds 61 to 63 each; model comparison, payload check with
       four error-free frames, and the channel-event checks with the hold-lock option.
       oqpsk_quarter_back_1 and oqpsk_quarter_twice_2 and 3 are in ``runs_long``, so CI runs one
       quarter-step run of each seed
     - use case 3, OQPSK ambiguity after a slip, design review E2
     - 
   * - oqpsk_quarter_split
     - oqpsk_quarter_back on stimulus seed 64 with the -90-degree step moved from symbol 12,000 to 12,040
       (dv/tests/cases/top_oqpsk_quarter_split.json), 46 symbols into slip window 0 of job 46
       (``--last-step-at 36 56``). In the C model, run by hand with the movement of every slip window
       printed, the step at symbol 12,000 (6 symbols into that window) moved the loop phase by -47 (2^-8
       turn) inside the window and reached half of it 82 symbols after the step, so the step at 12,040
       splits its response between windows 0 and 1 (-28 and -31, each below the one-window threshold of 36).
       Checks as oqpsk_quarter_back: model comparison, payload check with four error-free frames, each step
       flagged SLIP with the SLIP cause, and the hold-lock option
     - use case 3; interface, Record flags (SLIP)
     - U2
   * - oqpsk_quarter_return
     - the carrier of oqpsk_quarter_back on stimulus seed 62 with a 90-degree step at symbol 6,110 and a
       -90-degree step at symbol 6,170 (dv/tests/cases/top_oqpsk_quarter_return.json). Both steps lie in slip
       window 0 of job 23, 3 and 63 symbols into it, and no unique-word or pilot symbol follows the first step
       in that window (``--one-window 60``), so the 60 symbols between the steps are decided turned by 90
       degrees and no check sees them. Model comparison, payload check with four error-free frames, and the
       channel-event checks with the hold-lock option, so each step needs a frame flagged SLIP and the SLIP
       cause
     - use case 3; interface, Record flags (SLIP)
     - U3
   * - oqpsk_gap
     - the carrier of oqpsk_quarter_back with no phase step (top_oqpsk_gap.json), stimulus seed 62, and a
       stream gap of 199 beats from beat 76,500, at payload symbol 484 of frame 7 with the carrier locked.
       The job after the gap resumes 119.1 symbols later than a continuous stream would, a carrier phase jump
       of 68.8 degrees at the 1% offset with the symbol timing 0.12 symbol from its old phase. Model
       comparison, payload check with four error-free frames, and the channel-event checks with a
       reacquisition limit of 4,096 symbols and the slip-carried option: frame 7 flagged DISC, frame lock
       again within the limit of the end of the gap, at most one frame lost, and no SLIP cause that no frame
       carries. nzc_frame ignores a slip found in SEARCH, so the search after the gap raises no SLIP cause
     - use case 3; interface, Record flags (DISC, SLIP)
     - U4
   * - acquire_bpsk, acquire_qpsk, acquire_oqpsk, acquire_8psk
     - a new carrier of each modulation at 50 Msym/s (k = 1), roll-off 0.25, 1% offset and +100 ppm, at
       the Es/N0 of a symbol error rate of 1e-2 from theory (4.3232, 8.2154, 8.2154 and 13.5512 dB), with
       a 64-symbol unique word, a 1,024-symbol payload and 16-symbol pilots every 256 symbols
       (dv/tests/cases/top_acquire_<modulation>.json), stimulus seeds 91 to 94, over 60,000 beats. The
       signal is on the input from the first beat, and the START write completes at beat 1,908. The loop
       and frame settings are the recommended setting of the modulation (Symbol engine, Loop settings),
       which the testbench takes by default, with no ``cfg_`` key in the case.
       Model comparison, frame lock reported with at most 16 jobs (4,096 symbols) granted, and the payload check
       with the channel-error rule and a first correct unflagged frame whose unique word begins within
       4,096 symbols of START (``+channel_errors +first_frame=4096``). acquire_oqpsk fails (Known
       failing runs)
     - use case 2
     - 
   * - qpsk_static
     - a new QPSK carrier at 50 Msym/s and 20 dB exactly on its NCO frequency of +0.25 of the input rate,
       with no offset and no symbol clock error, sent at a carrier phase of 45 degrees
       (dv/tests/cases/top_qpsk_static.json), stimulus seed 95, over 80,000 beats. The tuner adds a
       multiple of 90 degrees, so the constellation stays on the axes before derotation, where a timing lock
       metric that depends on the angle reads about zero. START at beat 1,908 and the checks of
       acquire_qpsk with three correct frames, so a carrier whose frames are all flagged TIMING_UNLOCK fails
     - use cases 1 and 3
     - 
   * - oqpsk_acquire_45
     - a new OQPSK carrier at 45 Msym/s (k = 1, 2.5 samples a symbol), roll-off 0.25, -0.68% offset and
       -9 ppm, 24 dB, started at beat 1,908 with NU_INIT 0 (dv/tests/cases/top_oqpsk_acquire_45.json),
       stimulus seed 27, over 110,000 beats. Model comparison, frame lock with at most 16 jobs granted, and
       the payload check with four error-free frames and a first correct unflagged frame within 4,096
       symbols of START
     - use cases 1 and 3
     - 
   * - oqpsk_quarter_827
     - an OQPSK carrier at 50 Msym/s, 24 dB, offset drawn within 0.5% and +50 ppm, with a 90-degree step
       at symbol 7,643, payload symbol 827 of frame 6 (dv/tests/cases/top_oqpsk_quarter_827.json), stimulus
       seed 14. Model comparison, payload check with four error-free frames, and the channel-event checks
       with the hold-lock option
     - use case 3
     - 
   * - qpsk_alias, block_frequency_new_carrier
     - a new QPSK carrier at 22.5 Msym/s (k = 2), roll-off 0.25, 1% offset, +69 ppm and 20 dB, beside two
       and one other QPSK carriers at 20 dB (dv/tests/cases/top_qpsk_alias.json and
       top_qpsk_block_trap.json), stimulus seed 181, at 616 and 424 rms per rail, far below the AGC target
       at the initial gain. The block estimates taken before timing lock settle 6.25% of the symbol rate
       from the offset, and the restart of the estimate (Carrier stage, Block frequency estimate) must
       bring the carrier to frame lock. Model comparison and the payload check with 3 and 2 error-free
       frames of the carrier
     - use cases 1 and 2
     - 

System faults
~~~~~~~~~~~~~

The runs in dv/top/faults inject the faults of use case 4 into a stream of sixteen carriers
(dv/tests/cases/top_mix16.json): QPSK at 50 Msym/s (k = 1) as carrier 0 and fifteen QPSK carriers at
3.2 Msym/s (k = 5), all at Es/N0 20 dB. A slow carrier's frame takes about 160,000 cycles, and its first
frame is written only at the unique word after the one it locks to. Most runs play the first 150,000 to
320,000 cycles of the stream (``+stimulus_cycles``), enough for their events, so only carrier 0 must have
error-free frames (``+min_other=0``); every frame that is written is still compared. The runs whose checks
need frames of the slow carriers play longer streams: mix16 and ctx_dbe_cfg all 600,000 cycles and
ctx_reset_load 720,000. Every carrier runs through every unit checker and is compared with the model
chain bit for bit, whether or not a fault touches it, except for an overflowing carrier. A corrected error
leaves the model untouched. For an uncorrectable error the testbench tells the model which word it damaged
and which data bits flipped (``nzc_model_ctx_damage``). The model keeps a damaged state word marked until
a save writes it, and uses a damaged configuration word as read, bits in error included, until the
carrier's copy select flips. A job that reads a marked word is run as the specification prescribes for a
double-bit error (Symbol engine, Context swap, and Frame stage, Job start and closing), so its records,
its JOB_END and its resume index are compared with the model like those of any other job. The model
flags the carrier's next job ctx_reset itself, and the store's ``ctx_buf_reset`` report must name the job
that the model lost before the carrier is granted again. The rules of the specification are checked as
well. The model cannot say which sample a full buffer drops, so for an overflow the carrier's engine
output and buffer are left out of the model comparison from the fault on, and only the rules are checked.
In every top-level run the testbench also follows each carrier's engine entries (check ``record_disc``). A
frame is pending from its first LLR entry to its record. A job with flags.disc that is not the first job
of an epoch (a stream gap or dropped jobs) must close every pending frame before its first LLR entry, and
the record of the newest one, open or held, must carry DISC, and OVERFLOW after dropped jobs. The older
record is the closing slot's. A frame whose first LLR entry is in a disc job must carry that job's DISC and
OVERFLOW. A carrier is no longer followed from its first CTX_ERROR record or ctx_reset job, and
``+disc_framed`` names the carriers that must have had a frame at each such job.
The DMA model takes the RTL's engine output, so every burst of every carrier is still compared, up to a
DMA halt of that carrier. Context errors are injected between clock edges by flipping bits of the code
word in the RAM model of the bank, in the cycle in which the carrier's job is released, so the next job
loads the word. A shadow word damaged while a command is pending reaches the model at the flip that makes
it active.

.. list-table::
   :header-rows: 1
   :widths: 16 64 20

   * - run
     - stimulus and checks
     - requirement
   * - ctx_sbe
     - single-bit errors in state word 0 of the TIMING bank and in configuration word 2 of the MF bank (the
       active copy), on carrier 0 after its 20th and 40th jobs and on carriers 6 and 11. Every carrier
       bit-exact with the model, CTX_SBE of each carrier equal to the errors injected into it, CTX_DBE zero,
       no job flagged ctx_reset, and every configuration word holds its original code word again at the end
       (written back)
     - use case 4
   * - ctx_dbe_state
     - a double-bit error in TIMING state word 0 of carrier 0 after its 30th job and of carrier 9 after its
       5th. Those carriers keep running without CTX_ERROR status, CTX_DBE is counted, the CTX_ERROR cause is
       set, the job that read the word and every later job of the carrier are bit-exact with the model
       (the lost job's CTX_ERROR record and the ctx_reset of the next descriptor included), the
       ``ctx_buf_reset`` report names the lost job, a record is flagged CTX_ERROR and the carrier's later
       frames pass the payload check
     - use case 4
   * - ctx_dbe_cfg
     - a double-bit error in MF configuration word 2 of carrier 0 (active copy) after its 30th job, and one
       in the shadow copy of carrier 4 written while UPDATE is pending during carrier 4's first own job after
       cycle 150,000. Each carrier stops with
       CTX_ERROR and nothing pending, a shadow write is refused while the command pends and taken after the
       cancel, and software then rewrites the whole set and issues START, which clears CTX_ERROR and runs
       the carrier again. The jobs that read the damaged word, with its bits in error, and the jobs after
       the restart are bit-exact with the model
     - use case 4, R3
   * - ctx_dbe_banks
     - double-bit errors in CARRIER state word 1 of carrier 0 after its 30th job and of carrier 3 after its
       6th, and in MF state word 0 of carrier 6 after its 6th (``dbe_word`` events). An error in a CARRIER
       state word restarts that stage from its initial state and loses no context, so carriers 0 and 3
       write no CTX_ERROR record and set no CTX_ERROR cause, while carrier 6 loses the context of one job
       and sets it. Every carrier counts CTX_DBE, carries ctx_reset on a later descriptor, keeps running
       and is bit-exact with the model
     - use case 4
   * - ctx_dbe_frame
     - a double-bit error in FRAME state word 5 of carrier 0 after its 30th job, in frame lock. The job
       that reads it closes the open frame with a record flagged CTX_ERROR and TRUNCATED (Frame stage,
       Lost FRAME state), starts from the initial state and is suppressed, and the next job carries
       ctx_reset. The carrier must reacquire with every entry bit-exact with the model, the DMA's
       record-order assertion holding, a record flagged CTX_ERROR in the ring and its later frames passing
       the payload check
     - use case 4
   * - ctx_reset_load
     - the double-bit state error of ctx_dbe_state on carrier 0 after its 40th job, with carrier 0 alone,
       against a reference run with all sixteen carriers started: carrier 0's ring image must be equal in
       both (second review, S5). The stream runs for 720,000 cycles, so that every 3.2 Msym/s carrier of
       the reference run can use the 4,096 symbols allowed for frame lock after its START and still write
       the next whole frame
     - use case 4
   * - mix16
     - the sixteen carriers with no fault: every unit checker and the engine model on every carrier
     - use case 1
   * - ring_full
     - carrier 0 with a ring of four slots whose read index software holds from cycle 60,000 until two
       frames are dropped, then advances within about 100 cycles of the second drop, far from the next
       frame start. DMA_DROPPED counts both. The record of the last slot filled before the ring was full
       and the record of the first slot after the recovery carry drop counts that add up to 2, the second
       at least 1 (a drop before the earlier record arrives is counted in it), and the model compares
       every burst
     - use case 4, R2
   * - bus_error_a, bus_error_b
     - SLVERR on an LLR burst and then DECERR on a record burst of carrier 0 (bus_error_a), and DECERR on an
       LLR burst and then SLVERR on a record burst (bus_error_b), at cycles 80,000 and 200,000, B responses
       delayed 20 to 300 cycles. The
       carrier halts with DMA_HALTED, the DMA_ERROR cause and ``irq``, its write index stays still for
       30,000 cycles, and DMA_RESTART is written either after its outstanding bursts have drained or at
       once with bursts outstanding (``early``). The halt ends, the first record after it counts the frames
       dropped while halted (equal to DMA_DROPPED) and the ring moves on
     - use case 4, R2
   * - overflow
     - dv/tests/cases/top_overload.json: carrier 0 at 50 Msym/s (k = 1) and fifteen carriers at 27 Msym/s
       (k = 2), 2.275 engine loads against the budget of 1.8 and the capacity of 2.0. Carrier 0, whose
       buffer holds the least time, overflows; eight of the others are stopped at cycle 200,000 so it
       recovers. BUF_DROPPED and the
       OVERFLOW cause of carrier 0, every job after an overflow starts a segment at sample 48 with disc and
       overflow set, and a record flagged DISC and OVERFLOW; every other carrier has no overflow and is
       bit-exact with the model. The scheduler's wait bound assertion is off (``+nzc_no_wait_bound``)
     - use case 4, R8
   * - overflow_held
     - three QPSK carriers at 50 Msym/s (k = 1), 20 dB, offsets within 0.5% and 50 ppm, and one at 5 Msym/s
       (top_qpsk_three_50.json), stimulus seed 90. WREADY is held low from cycle 54,800 for 35,000 cycles,
       so every QPSK carrier overflows once. The last job of carrier 1 before the drop ends after the last
       payload symbol of a frame and before its closing unique word, so the first job after the drop
       closes a held frame. Its record must carry DISC and OVERFLOW (``record_disc``), and the other two
       close open frames
     - use case 4
   * - gap_held
     - the carriers of overflow_held over 100,000 beats with a stream gap of 4 beats at cycle 62,600, which
       finds carriers 0 and 2 with a held frame and carrier 1 with an open one. Each record that the first
       job after the gap sends must carry DISC
     - use case 4

Reconfiguration in operation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The runs in dv/top/reconfig use the same sixteen carriers, except stop_before_sample and stop_rounds. These
use the two QPSK carriers of top_qpsk_gap_start (50 and 40 Msym/s at k = 1), so that the stopped carrier
writes frames again within the run.

.. list-table::
   :header-rows: 1
   :widths: 16 64 20

   * - run
     - stimulus and checks
     - requirement
   * - add_retune_remove
     - carrier 5 is started at cycle 40,000, carrier 7 is retuned to -100 MHz at cycle 200,000 and carrier 9
       is stopped at cycle 230,000, while the others run. Every carrier is bit-exact with the model in the
       run and in a reference run without the three commands, and carrier 0's ring image equals the
       reference run's. Within the 300,000 cycles only carrier 0 writes frames, so the slow carriers'
       images are empty in both and are not compared
     - use case 2, R3
   * - add_retune_remove_idle
     - as add_retune_remove on another seed, with carrier 9 stopped in the cycle after one of its jobs is
       released
     - use case 2, R3
   * - add_retune
     - carrier 5 started at cycle 40,000 and carrier 7 retuned at cycle 200,000 on a third seed, with no
       STOP, compared as add_retune_remove
     - use case 2
   * - own_job
     - UPDATE with a new LLR scale (LLR_FRAC 3) written to the shadow set, issued while carrier 0's job is
       in an engine, and RETUNE issued while carrier 2's job is in an engine. Each command is pending while
       the job runs, a second command and a shadow write are refused, the copy select flips where the
       context store rule predicts, the engine model takes the new set at that flip so the running job is
       compared with the old set and the next one with the new, and one of the two records after the RETUNE
       is flagged UNCHECKED or TRUNCATED
     - use case 2, R3, S3
   * - commands
     - STOP, RETUNE, UPDATE, START and DMA_RESTART each in the first cycle after a reset, and every command
       and a shadow write while RETUNE, UPDATE or START is pending: refused with PSLVERR exactly where the
       register specification says, pending until the store's sweep and copy-back are done. START, RETUNE
       and UPDATE of a carrier whose MODULATION is OQPSK are taken in a build with OQPSK and refused in a
       build without it
     - use case 2, use case 5
   * - stop_before_sample
     - carrier 0 is started with k = 8 and stopped as soon as its START has completed, before the tuner's
       first sample reaches the buffer: at cycles 20,000 and 25,000 before it ever ran, and at 80,000 after
       it ran from 30,000 to 70,000. No sample may be taken before the STOP, and each STOP must give exactly
       one job, a close job, whose descriptor is compared with the model. Carrier 0 is started with its own
       settings at 30,000 and, with its ring image dropped, at 90,000, and must write at least three
       error-free frames after that. Both carriers are bit-exact with the model, and carrier 1's ring image
       equals that of a reference run without the commands
     - use case 2
   * - stop_rounds
     - carrier 0 is stopped and started 48 times. In each round a stream gap of four beats is placed at a
       grant of carrier 0, which is stopped 96 samples into the segment the gap opened while the granted job
       still runs, so the STOP removes the short record and the close job of the record before it must free
       the samples of both. After every 16 rounds BUF_DROPPED and BUF_HIGH_WATER of the stopped carrier are
       read and compared with the model, and BUF_HIGH_WATER again after a CLEAR. Both carriers are bit-exact
       with the model throughout, carrier 0 must write at least three error-free frames after its last
       START, and carrier 1 at least three
     - use case 2

Full load, channel events and acquisition
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The runs of dv/top/load use the testbench of the system, fault and reconfiguration runs. Each run
programs every carrier of its scenario through the registers and compares every grant, job descriptor,
engine output entry and AXI burst with the C model chain, as the system runs do.

.. list-table::
   :header-rows: 1
   :widths: 18 42 20 20

   * - run
     - stimulus and checks
     - requirement
     - review
   * - mix
     - sixteen carriers summing to 360 Msym/s of actual symbol rate: BPSK, QPSK, OQPSK and 8PSK from
       250 ksym/s to 50 Msym/s, every symbol clock at +100 ppm, carrier offsets of 0.2% to 1% of the symbol
       rate, Es/N0 20 dB (16 dB for BPSK, 24 dB for 8PSK), and a 250 ksym/s carrier at k = 8 placed 3 MHz
       from the band edges of two 50 Msym/s carriers. 560,000 cycles, so that the 250 ksym/s carrier gets a
       job. AWREADY at 50%, WREADY at 60%, AW held
       low 800 of every 5,000 cycles, B responses delayed up to 200 cycles and reordered. At the end,
       through the registers: no stream gap, no global cause, no late grant, no dropped job or frame and no
       OVERFLOW cause on any carrier, every carrier granted; ``s_axis_tready`` never falls and no beat is
       lost after the first ready cycle; longest wait, high-water mark and long jobs reported; the
       ``threshold_same_cycle`` cover point must be hit; frames of the first carrier checked against the
       payload. Carriers 0 and 15 (QPSK at 50 Msym/s) are started with ``+start_aligned=0,15``. The
       testbench follows the data ages of carrier 0 and holds the START of carrier 15 until the tuner
       sample of carrier 0 at which a later job of carrier 0 is predicted to begin (576 samples a job).
       The two tuners then sample on one grid, and the first job of carrier 15 reaches its threshold in
       the same cycle as that job of carrier 0. Without this the EQ bank words written before each START
       move the start beats so that no two buffers of the scenario reach their threshold together
     - use case 1
     - R8
   * - review
     - the same checks on the review mix over 200,000 cycles: seven QPSK carriers at 50 Msym/s (-100 ppm)
       and nine at 1.111 Msym/s (+100 ppm), 359.965 Msym/s in all; the cover point is reported, not
       required
     - use case 1
     - R8, R9
   * - events
     - the carriers of mix over 150,000 cycles with a loss of signal of 3,000 symbols on carrier 0
       (50 Msym/s, TUNER_LOS assert 50 and release 100), a 45 degree step on carrier 2 (8PSK), a 180 degree
       step on carrier 8 (BPSK) and steps of 90 and 180 degrees on carrier 15 (QPSK). The full-load checks
       of mix apply, and the channel events are checked (see below) with a loss-of-signal limit of 512
       symbols, a reacquisition limit of 4,096 symbols and timing unlock required
     - use case 3
     - R4, R7
   * - ser_qpsk, ser_8psk, ser_8psk_1pct
     - the scenarios top_ser_qpsk and top_ser_8psk (50 Msym/s, roll-off 0.2, 0.2% offset, 100 ppm, at the
       Es/N0 of SER 1e-2 from theory) and top_ser_8psk_1pct (the same at 1% offset) over 350,000 cycles on
       seed 7, with the equalizer on, as in every carrier of the default build, and with the recommended loop
       setting of the modulation. Symbol error rate by the rule of Theory (Symbol error rate)
     - use case 1
     - 
   * - acquire_1 to acquire_5
     - the first five trials of ``make acquisition`` (top_acquire, seeds 1 to 5) through the RTL. STATUS and
       JOBS of the carrier are polled every 256 cycles from START, and frame lock must be reported with at
       most 16 jobs (4,096 symbols) granted. acquire_1 runs in CI and the other four in ``runs_long``
     - use case 2
     - 
   * - acquire_low
     - trial 23 of the second case of ``make acquisition`` (top_acquire_low, the carrier of top_acquire 9.3
       dB lower, TUNER_POWER about 35) through the RTL, with the checks of acquire_1. The carrier needs an
       AGC gain of about 6.4 from AGC_INIT_GAIN 1.0, so with steps of 1/16 alone it reaches the loops at the
       target level only in its fifth job, and frame lock came after 18 jobs
     - use case 2
     - 
   * - los_slow
     - a QPSK carrier at 250 ksym/s (k = 8, 3.5 samples a symbol) that loses its signal at symbol 100 for
       2,000 symbols, beside a QPSK carrier at 50 Msym/s and 12 dB that keeps the DMA busy, over 560,000
       cycles; TUNER_LOS assert 10 and release 14, half and 0.7 of the level of 20 that the carrier
       gives through the loss-of-signal filter programmed for 3.5 samples a symbol and roll-off 0.2. Loss of
       signal reported within 512 symbols of the fade and never while the carrier is on the air
     - use case 3
     - R7
   * - drop_step
     - a QPSK carrier at 50 Msym/s and 20 dB (0.4% offset, 100 ppm) with a 44 degree phase step at symbol
       9,300, inside a payload, over 200,000 cycles, DROP_THR = 40. Payload check, and a frame with wrong
       data whose only excusing flag is CARRIER_DROP is required
     - use case 3
     - E2
   * - drop_fade
     - the carrier of drop_step without the step, faded by 20 dB for symbols 9,300 to 9,347. Payload check
       (no error-free frame flagged CARRIER_DROP alone)
     - use case 3
     - E2
   * - los_neighbours
     - the review case S6: the carriers of los_slow, the slow one between two QPSK carriers 6 dB stronger at
       1.2 times the symbol rate (300 kHz), with the TUNER_LOS levels of los_slow. The filter holds the
       neighbours to about 0.2 after the fade. Loss of signal reported within 512 symbols of the fade and
       never while the carrier is on the air
     - use case 3
     - S6

``make acquisition`` generates the 100 trials of dv/tests/cases/top_acquire.json (QPSK at 50 Msym/s, k = 1,
Es/N0 6 dB, offset drawn from -5% to +5% of the symbol rate, +100 ppm, 64-symbol unique word, 1,024-symbol
payload, 16-symbol pilots every 256 symbols) and the 100 trials of top_acquire_low.json, the same carrier
with the input 9.3 dB lower (TUNER_POWER about 35 against about 300, an AGC gain of about 6.4 against
2.1). It runs each trial through the ingest, tuner, buffer and engine functions of the C model
(dv/top/load/nzc_acq.c), with the symbol-domain words of dv/tb/nzc_tb_cfg.c and every job granted as soon
as the buffer offers it. A trial locks when the status of one of its first 16 jobs reports frame lock.
The cases set no loop value, so every loop runs the recommended QPSK setting of Loop settings (Symbol
engine), the testbench default, with AGC_INIT_GAIN 1.0. Misses are printed with their offsets, and the
target fails when either case locks fewer than 95 trials.

The ingest takes the stream from beat 1, because the top-level testbench offers beat 0 in the cycle
before the first ready cycle, where it is lost, and the carrier starts at stream beat 1,908, where that
testbench completes START. On these terms the program and the RTL agree in every trial run through both.
24 trials were run through the RTL top level, each with the run line of load:acquire_low changed only in
its case and seed (top_acquire seeds 1, 19, 26, 32, 41, 46, 82 and 94, top_acquire_low seeds 5, 23, 24,
26, 31, 32, 35, 40, 41, 42, 46, 55, 65, 81, 94 and 97). Each reached frame lock after the same number of
jobs as in the program (9, 13 or 18), or reached none in either within the 20 jobs of its stimulus.
Figures that compare other settings or rules, here and in Carrier stage, were measured before the program
dropped stream beat 0, and were not measured again unless this document says so.

``make load-long`` runs dv/top/load_long, which is not part of ``make test``: the review mix over
16,850,000 cycles, so one occupancy window of 2^24 cycles completes. SCHED_BUSY0 and SCHED_BUSY1 are read
against SCHED_WINDOW_COUNT, and their sum must be at most 90% of twice the window, the occupancy of the pair
that the budget bounds (Scheduler, Statistics). Each engine's figure is printed.

Builds
~~~~~~

The system, load, fault and reconfiguration folders run the default build (rtl/nzc.f), with the
equalizer and OQPSK. Their ``sim.f`` files are identical, so the four folders and dv/top/load_long share
one build, and the load cover checker is bound in all of them. The testbench programs the equalizer of
every carrier from the scenario's settings (CMA and decision-directed updates on, LEAK 10, unless a
scenario says otherwise), takes the equalizer's centre tap into TS_OFFSET and runs the engine model with
the equalizer stage. No scenario of these folders turns the equalizer off. Each reduced build has a
folder of its own, built once, which holds the use case 5 subset: the OQPSK commands (commands), traffic
(qpsk_two), a context error (ctx_sbe), a bus error (bus_error_a) and reprogramming during a carrier's own
job (own_job).

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - folder
     - file list
     - runs
   * - dv/top/system, load, load_long, faults, reconfig
     - rtl/nzc.f
     - every run above
   * - dv/top/lean
     - rtl/nzc_lean.f
     - the subset in ``runs``, so it is run by ``make test``. commands checks that OQPSK is refused
   * - dv/top/no_eq
     - rtl/nzc_no_eq.f
     - the subset in ``runs_long``, run by ``make test-long``. commands checks that OQPSK is taken
   * - dv/top/no_oqpsk
     - rtl/nzc_no_oqpsk.f
     - the subset in ``runs_long``, run by ``make test-long``. commands checks that OQPSK is refused

The default and lean builds between them take both values of NZC_HAS_EQ and NZC_HAS_OQPSK, so CI runs
these two, and all four builds are linted and elaborated in CI. The ``runs`` files of dv/top/no_eq and
dv/top/no_oqpsk hold only a comment, so that ``make test-long`` finds the folders.

dv/top/gate also reads rtl/nzc.f, with flat functional copies of synthesized units in place of their RTL,
and runs ``review`` of dv/top/load. It is run by ``make gate`` outside CI, after every netlist has been
run from X in Icarus under its testbench in dv/gate (Implementation, Gate level). Gate level, below, gives
the units copied, the units that stay RTL and the results.

Channel events
~~~~~~~~~~~~~~

dv/gen/nzc_events.py checks, for every watched carrier:

* every loss-of-signal fade: STATUS.LOS or the LOS cause seen within the limit, counted in symbols from
  the fade to the poll that saw it;
* no rise of STATUS.LOS while the carrier is on the air, that is outside a fade and the report limit after
  its return;
* with the unlock option, the TIMING_UNLOCK cause, STATUS.TIMING_LOCK low and a frame flagged
  TIMING_UNLOCK around the fade;
* with a reacquisition limit, STATUS.FRAME_LOCK low after the fade and high again within the limit after
  the signal returns. When the flywheel holds frame lock across the fade, the first error-free frame that
  starts after the return must end within the limit instead;
* every phase step: a frame flagged SLIP at or after the step and the SLIP cause;
* every phase step: from the frame that holds it up to the frame that holds the next event, at most one
  frame for each step in that frame lost on the air or carrying more wrong bits than the symbol errors of
  the carrier's Es/N0 explain (the binomial limit of the payload check), flagged or not;
* every frequency step: at most one frame lost or with wrong data, flagged or not, from the frame that
  holds the step to the last record;
* with the hold-lock option, STATUS.FRAME_LOCK never low again once it was high, so every step was
  corrected in place;
* every stream gap that the testbench drives: the frame that the gap fell in written and flagged DISC, and,
  with a reacquisition limit, frame lock again within the limit of the end of the gap;
* with the slip-carried option, every SLIP cause carried by a record flagged SLIP whose frame had opened
  at least one job duration (576 cycles) before the poll that saw the cause and was still open, closing
  unique word included, within three jobs of that poll;
* every unflagged frame equal to the transmitted payload (saturation and overrange flags do not excuse a
  frame), and no unflagged record whose timestamp matches no transmitted frame;
* at most one frame lost per event (fade, phase step, frequency step, channel change or stream gap) among
  the frames on the air between the first and the last record.

While a cause is set the testbench also checks that ``irq`` is high, then clears the cause.

The testbench also writes, for every job of a watched carrier, the stamp of position 0 computed from the
model's job descriptor as nzc_frame computes stamp(n) (Frame stage, Timestamp). The median offset of the
records from the unique words they matched removes the delays that TS_OFFSET leaves in both, so each job's
symbol centre 0 is placed on the transmitted symbols to within about one symbol. The script prints the job,
the slip window of nzc_carrier (Carrier stage, Cycle slips) and the symbols into that window of every phase
step and stream gap. For a gap it also prints how much later than a continuous stream the job after it
resumes and the carrier phase jump that this gives at the scenario's offset. Two options fail a run whose
stimulus no longer falls where it was placed: ``--last-step-at FIRST LAST`` requires the last phase step
FIRST to LAST symbols into its slip window, and ``--one-window TAIL`` requires every phase step in one
slip window, at least TAIL symbols before its end, with no unique-word or pilot symbol from the first step
to the end of that window.

Equalizer at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~

dv/top/equalizer runs the default build, in which both engines hold nzc_eq, with the testbench of the
other default-build folders, with which it shares one build. Every carrier starts with CMA and DD enabled and
the recommended settings of Loop settings (Symbol engine). As in every top-level run, each engine entry and
memory burst is compared with the C model per carrier, so the carriers beside the one under test are
checked bit for bit throughout.

.. list-table::
   :header-rows: 1
   :widths: 16 64 20

   * - run
     - stimulus and checks
     - requirement
   * - echo
     - QPSK at 50 Msym/s, 1% offset, +100 ppm and Es/N0 16 dB with echoes at T/2 (-6 dB, 180 degrees) and T
       (-6 dB, 0 degrees), beside 8PSK at 20 Msym/s, QPSK at 3.2 Msym/s and BPSK at 10 Msym/s
       (dv/tests/cases/top_eq_echo.json), 200,000 beats. The echo carrier sets LOCK_SNR to 14 dB, because
       the equalized channel leaves about 2 x 10^-4 of its symbols wrong, so frames with one wrong symbol
       are common, and its SNR estimate of about 12 dB flags them ACQUIRE only above the recommended 4 dB. The testbench then runs the same stimulus again
       with CMA_EN and DD_EN at 0 on the echo carrier (top_eq_echo_off.json), which leaves the centre tap
       alone. The rings of carriers 1 and 3 must be equal in both runs, and dv/gen/nzc_eq_compare.py counts
       the wrong payload symbols of carrier 0 in each. A transmitted frame that a run did not deliver counts
       every symbol as wrong. The run fails unless the equalizer lowers that count
     - use case 1
   * - diverge
     - QPSK at 50 Msym/s and Es/N0 20 dB with a 32-symbol unique word, a 1,024-symbol payload and no pilots,
       and an echo at T/2 of -6 dB whose phase changes from 180 to 0 degrees at payload symbol 1,016 of
       frame 6, beside two other carriers (top_eq_diverge.json). ERR_LIMIT is 10,000,000. On stimulus
       seed 71 the C model's error power reached 4,750,000 in a half job that holds a unique word and
       19,400,000 in the half of the change. The channel-event checks with the
       ``--eq-change`` option require the EQ_RESET cause after the change, frames 6 and 7 flagged EQ_RESET
       or lost, every frame from there to the last EQ_RESET frame flagged, and an unflagged error-free frame
       within 4,096 symbols of the change
     - use case 3, design review E5
   * - load_mix
     - the sixteen carriers of load:mix at 360 Msym/s with the equalizer on in every one and the same bus
       stalls: no input beat lost, no overflow, no dropped frame, no job past 576 cycles, every carrier
       granted, and every context swap within 64 cycles
     - use case 1
   * - qpsk_fade, 8psk_fade
     - the fade of system:oqpsk_fade (loss of signal for 1,500 symbols from symbol 5,000) on a QPSK carrier
       at Es/N0 20 dB and on an 8PSK carrier at 24 dB, each at 25 Msym/s beside a 20 Msym/s QPSK carrier
       (top_qpsk_fade.json and top_8psk_fade.json), with the checks of oqpsk_fade: loss of signal reported
       within 512 symbols, timing unlock reported and flagged, and frame lock again within 4,096 symbols of
       the return. The 8PSK carrier of 8psk_fade keeps the FLL (FLL_EN 1, BLK_EN 0)
     - use case 3
   * - 8psk_fade_block
     - 8psk_fade with the block frequency estimate of the recommended 8PSK setting (top_8psk_fade_block.json),
       which holds the estimate through the loss of signal and the equalizer's reacquisition after it, and
       whose AGC gain and equalizer taps are held in the jobs with loss of signal (design review U1)
     - use case 3
   * - level
     - QPSK at 50 Msym/s, BPSK at 45 Msym/s and 8PSK at 45 Msym/s, each at Es/N0 22 dB with about 4,000 at
       the input and TUNER_CTRL gain shift 2, so that the tuner output starts 6 dB above the AGC target with
       AGC_INIT_GAIN 1.0 (top_eq_level.json), 120,000 beats. At least three error-free frames on every
       carrier, each with its timestamp within the bounds of Frame stage, Timestamp, which a delay moved off
       the centre tap exceeds
     - use case 1
   * - gap_centre, gap_centre_8psk
     - QPSK at 50 Msym/s (k = 1), 22 dB, +0.8% offset and +90 ppm, started at cycle 4,000 beside 8PSK at
       45 Msym/s (top_qpsk_gap_centre.json), 70,000 beats on stimulus seeds 14 and 20, with stream gaps of
       4 beats at cycle 9,611 and 5 beats at cycle 23,790 while both carriers acquire (``+gaps``). Every
       frame without TIMING_UNLOCK, ACQUIRE and SLIP stamped within the bounds of Frame stage, Timestamp
       (``frames.stamp``)
     - use case 1

The six runs before level took 460 s of processor time together in the timing table (load_mix 171 s, echo
113 s with its reference run). The runs_long file repeats echo, diverge and the fades on other stimulus
seeds and holds load_mix_window, the mix of load_mix over 16,850,000 beats, so that one occupancy window
of 2^24 cycles completes. Its sum of SCHED_BUSY0 and SCHED_BUSY1 must be at most 90% of twice the window.
load_mix_window was not run on the present RTL.

The swap checker (dv/tb/nzc_tb_swap_check.sv) is bound to nzc_ctx in every top-level build and checks only
in runs given ``+swap_check``. For each engine and bank it takes the requests of one job boundary as one
burst, ended by 16 cycles without a request, since the boundaries of one engine are at least 576 cycles
apart. A burst lasts from its first request to the acceptance of its last, and a request still pending 64
cycles after the first one of its burst fails the run. The bank of a stage whose first request comes after
its token is measured from that request, so the figure can be shorter than the stage's swap. At the end
the longest burst of each engine on each bank is printed. ``+swap_limit=N`` lowers the bound. With
``+swap_limit=20`` the diverge run fails on the EQ bank of engine 0, whose swaps take up to 29 cycles in
that run.

Engine-level payload checks
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The engine-level testbench (dv/top/engine_model) decodes the LLR signs of every frame and matches each
record to the transmitted frame whose unique word is nearest to its timestamp, within three symbol periods.
It programs TS_OFFSET with every constant delay of the Timestamp section, the tuner's and the OQPSK
realignment included. The
tolerance allows for OQPSK steps, after which the timing can settle half a symbol away. Records are sent
in frame order, but only after the next unique-word check and its event windows, so they are matched to
the frames in the order of their first LLR entries. With ``+clean=N`` the run also requires, for every
carrier, that from the first error-free unflagged frame on no record is flagged SLIP and no unflagged
frame differs from the transmitted payload, and that at least N such unflagged frames were checked. With
``+steps`` the run requires, for every carrier, that no record without a flag other than SATURATION or
OVR differs from the transmitted payload, that at most one frame per phase step of the carrier's scenario
has no record between the first and the last frame with one, and that no job status reports a frame loss
after the first status with frame lock. The runs oqpsk_quarter_back_1 to 3 and oqpsk_quarter_twice_1 to
3 (dv/tests/cases/engine_oqpsk_quarter_back.json and engine_oqpsk_quarter_twice.json, stimulus seeds 31
to 36) apply it to the carriers of oqpsk_steps with a 90-degree step at symbol 5,000 and a -90 or a
second +90-degree step at symbol 9,000, over 64 jobs of the OQPSK carrier. The run pilots_8psk
(dv/tests/cases/engine_8psk_pilots.json) applies ``+clean`` to two 8PSK carriers at Es/N0 20 dB with 1%
offset and 100 ppm: 50 Msym/s with a 32-symbol unique word and 32-symbol pilot blocks every 256 symbols,
also after the last chunk, and 12.5 Msym/s with a 48-symbol unique word and 16-symbol pilots. A detection
that adds both rails' sign correlations for an odd rotation is not used, because it finds the 50 Msym/s
carrier on a pilot block during acquisition. Without the tuner's share of TS_OFFSET the run fails, because
every stamp lies 5.5 symbol periods late.

.. list-table:: Planned runs
   :header-rows: 1
   :widths: 18 42 20 20

   * - run
     - stimulus and checks
     - requirement
     - review
   * - timing_4sps, timing_2sps
     - 28.125 Msym/s at k = 1 (4.0 samples a symbol) with -100 ppm and at k = 2 (2.0 samples a symbol) with
       +100 ppm, 20,000 symbols each; frames bit-exact, stuffing and skipping assertion
     - use case 1
     - R5
   * - acquire
     - 100 seeded trials of a QPSK carrier at 6 dB and up to 5% offset started in operation; frame lock
       within 4,096 symbols in at least 95, misses printed
     - use case 2
     - 
   * - los, phase_step
     - fades to loss of signal at 50 Msym/s under full load, report latency in symbols; 90 and 180 degree
       steps after the last pilot and in frames without pilots; no unflagged frame differs from the
       transmitted data
     - use case 3
     - R4, R7
   * - retune, start_stop
     - START, RETUNE, UPDATE and STOP during traffic and during the carrier's own job; STOP then START in
       the same slot; other carriers bit-identical to a run without the change
     - use case 2
     - R3
   * - phase_step_edges
     - 90 and 180 degree steps after the last pilot of a frame and in frames without pilots; no unflagged
       frame differs from the transmitted data
     - use case 3
     - R4, R7

R10 is covered by the timing report of ``make synth`` at the slow corner, not by simulation.

Review findings at the top level
--------------------------------

The design review lists unit tests and proofs for every finding. The table below gives what the top-level
runs add.

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - finding
     - top-level run
     - what it covers
   * - R1
     - qpsk_single_bus
     - stalled AW and W with reordered B; every burst compared with the model per carrier. One carrier
       only, so jobs of one carrier alternate engines but there is no second carrier competing.
   * - R2
     - qpsk_single_bus, faults:ring_full, faults:bus_error_a, faults:bus_error_b
     - slow B responses with the commit order checked; a ring held full and recovered, and SLVERR and DECERR
       on payload and record bursts, with every burst of the other carriers compared with the model
   * - R3
     - reconfig:own_job, reconfig:commands, faults:ctx_dbe_cfg
     - commands during the carrier's own job complete at the release; a configuration error cancels the
       pending command
   * - R4
     - qpsk_two (partly), load:events
     - no unflagged frame differs from the transmitted payload; 45, 90 and 180 degree
       steps under full load flagged SLIP with the interrupt; steps after the last pilot and in frames
       without pilots are planned (phase_step_edges)
   * - R5
     - qpsk_two (partly)
     - 2.25 samples a symbol with +100 ppm and 2.197 with -100 ppm over every job of the run, bit-exact;
       the 4.0 and 2.0 cases are planned (timing_4sps, timing_2sps)
   * - R6
     - qpsk_two, start_after_reset, qpsk_single
     - START right after reset on random RAM contents; any unwritten word reaching a filter breaks the
       bit-exact comparison
   * - R7
     - load:events, load:los_slow
     - loss-of-signal report latency in symbols at 50 Msym/s under full load and at 250 ksym/s
   * - R8
     - load:review, load:mix
     - the review mix and a mixed load at 360 Msym/s: no dropped job, no late grant, longest wait and
       high-water mark read from the registers
   * - R9
     - load_long:review_window (``make load-long``)
     - occupancy read from SCHED_BUSY0 and SCHED_BUSY1 over one 2^24-cycle window
   * - R10
     - none
     - synthesis timing report
   * - E2
     - load:drop_step, load:drop_fade, load:mix, system:oqpsk_steps_1 to oqpsk_steps_3
     - a frame with wrong data that only the short-window carrier lock metric flags (DROP_THR = 40), a fade
       flagged by the SNR estimate, and no error-free frame flagged by the metric alone under full load and
       through OQPSK steps
   * - E5
     - equalizer:diverge
     - a channel change at payload symbol 1,016 of a frame with a 32-symbol unique word and a 1,024-symbol
       payload makes the equalizer diverge. That frame, which carries a wrong bit, and the next are flagged
       EQ_RESET, and every record is compared with the model
   * - S3
     - reconfig:own_job, faults:ctx_dbe_frame
     - RETUNE during the carrier's own job, with the records that close the old configuration flagged.
       A double-bit error in the frame stage's own state while a frame is open, which the stage closes
       with a CTX_ERROR record built from the words it still trusts, with the DMA's record order holding
   * - S5
     - faults:ctx_reset_load
     - the output of a carrier with a double-bit state error does not depend on the other carriers' load
   * - S1 to S5
     - none
     - unit tests only; qpsk_two runs the frame feedback path of S2 on every unique word and pilot
   * - S6
     - load:los_neighbours
     - the review case itself: 250 ksym/s at k = 8, roll-off 0.2, between two carriers 6 dB stronger at
       1.2 times the symbol rate

Cover points
------------

The events of the test plan are counted by cover properties in the bound checkers of rtl/sva.
dv/coverage_plan.txt maps each point to the label of its cover property. ``make coverage`` reads the count
of every labelled cover from the merged coverage database, summed over the instances of the checker
(sixteen tuners, sixteen buffer lanes), because ``get_coverage()`` returns 0 in Verilator 5.052. A point
that is never hit, or whose label is missing from the checker or from the database, fails its group. A
label ending in ``*`` names one bin per cover whose label starts with the rest, and every bin must be hit.

.. list-table::
   :header-rows: 1
   :widths: 14 30 56

   * - group
     - checker
     - points
   * - ingest
     - nzc_ingest_sva
     - stream gap starting at each phase 0 to 3 of the four-beat DC group, overrange on sample 0 and on
       sample 1 of an output beat, DC removal saturating, end of a wideband power window
   * - tuner
     - nzc_tuner_sva
     - an output sample at each halfband count k from 1 to 8, an epoch while the tuner is stopped, output
       samples with the gap and the overrange flag, loss of signal rising and falling
   * - buffer
     - nzc_buf_lane_sva
     - the open segment closed by a gap, by an epoch and by a STOP, a record reused, a head record removed
       without a job, a close job granted, the first job of a segment, a grant at job seq 255, a grant with
       the context-reset flag
   * - dma
     - nzc_dma_sva, nzc_dma_order_sva
     - an AW of each length from 1 to 16 beats (``c_burst_length01`` to ``16``), a partial strobe on a last
       beat, a burst that ends at a 256-byte boundary without starting at one, a slot taken in the last
       ring slot (the allocation wraps), a dropped frame, the record of a frame taken after the next frame
       has started, a job end of a carrier on the other engine than its last one, a carrier halting,
       DMA_RESTART of a halted carrier
   * - bus
     - nzc_dma_sva
     - WVALID held while WREADY is low, no B response for 63 cycles while a burst waits for one, a B
       response for a burst other than the oldest one waiting, a SLVERR and a DECERR response

The test plan's error responses by address range and by burst count are modes of the memory slave that
the port cannot tell apart, so the bus group counts the two response codes instead. The buffer cover
points of ``nzc_tb_load_cover`` (``ready_same_cycle``, ``threshold_same_cycle``) are outside the plan and
are checked by the runs that name them with ``+require``.

Results
-------

The generator and the floating-point receiver were run on dv/tests/cases/top_ser_qpsk.json and
top_ser_8psk.json (50 Msym/s, 0.2% offset, 100 ppm, 200,000 beats) on seeds 7, 11, 12 and 13. Ideal timing
counts 20,480 payload symbols. Tracking leaves the first 2,000 symbols for acquisition and counts 18,432,
and its PLL starts from the generator's phase and frequency, as a converged FLL would leave it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - run
     - result (loss against theory at SER 1e-2)
   * - QPSK, Es/N0 8.2154 dB, ideal timing
     - 0.09, -0.09, -0.06, 0.02 dB
   * - 8PSK, Es/N0 13.5512 dB, ideal timing
     - 0.04, -0.03, 0.05, 0.07 dB
   * - QPSK, tracking loops
     - 0.21, -0.05, 0.10, 0.24 dB; phase error variance 1.8e-3 to 2.0e-3 rad^2 against 1.5e-3
   * - 8PSK, tracking loops
     - 0.25, 0.07, 0.14 dB on seeds 7, 11 and 12; on seed 13 the PLL slips and the SER is 0.21. Phase error
       variance 5.4e-4 to 5.9e-4 rad^2 against 4.4e-4

Every top-level run below runs the default build (rtl/nzc.f) unless its row names another build, and
in each of them every grant, job descriptor, engine output entry and AXI burst was equal to the C model.
A run is named by its folder in dv/top or dv/unit and its name in the folder's ``runs`` or ``runs_long``
file. Where a row gives "pass" alone, the run's own checks are its result.

.. list-table:: Reset and end-to-end traffic
   :header-rows: 1
   :widths: 20 30 34 16

   * - run
     - case
     - result
     - measured by
   * - system:reset_start, reset_mid, reset_traffic
     - resets at the start, in mid-traffic and with a job, a burst and a B response open
     - Ports quiet in reset, NZC_ID read without PSLVERR in the first cycle after each reset, the first beat
       taken in the first ready cycle. 360 registers read at their reset values, 64 of them EQ bank words
     - ``make test``
   * - reset_start on rtl/nzc_lean.f
     - the plusargs of system:reset_start, run by hand
     - 296 registers at their reset values, PSLVERR on all 64 EQ bank addresses
     - lean testbench
   * - system:reset_traffic
     - the carriers of qpsk_two, reset in mid-traffic
     - No burst before software starts both carriers again. Then 88 error-free frames and 1 flagged on the 50
       Msym/s carrier and 4 error-free frames on the 3.2 Msym/s carrier
     - ``make test``
   * - system:qpsk_two
     - QPSK at 50 Msym/s (k = 1) and 3.2 Msym/s (k = 5), 1% offset, 100 ppm, Es/N0 20 dB
     - 56 error-free frames and 1 flagged acquisition frame on the fast carrier, 2 error-free frames on the
       slow one
     - ``make test-long``
   * - lean:qpsk_two
     - the same on rtl/nzc_lean.f
     - 61,945 engine entries and 598 bursts equal to the model. 56 error-free frames and one in acquisition.
       Stamps -0.42 to 0.02 (carrier 0) and -0.51 to -0.39 (carrier 1) symbol periods from the unique words
     - ``make test``
   * - system:start_after_reset
     - START right after reset, RAM models that return random data before the first write
     - Every engine entry equal to the model, no job reading unwritten filter history
     - ``make test-long``
   * - system:qpsk_single_bus, qpsk_single
     - QPSK at 10 Msym/s with and without AW and W stalls and reordered B responses
     - pass
     - ``make test``, ``make test-long``
   * - every top-level run that scores frames
     - record stamps against the generator's unique-word instants, bounds of the Timestamp section (Frame
       stage)
     - -0.66 to +0.22 symbol periods on carriers that are not OQPSK, -0.83 to -0.10 on the echo carriers and
       -1.03 to -0.08 on OQPSK carriers, the rail swap included. The known failing runs stamp inside the
       bounds. The reduced builds and the runs_long files were not run with this check
     - ``make test``

.. list-table:: System faults
   :header-rows: 1
   :widths: 20 30 34 16

   * - run
     - case
     - result
     - measured by
   * - faults:ctx_sbe, lean:ctx_sbe
     - single-bit errors in state and configuration words of sixteen carriers
     - Every carrier bit-exact, CTX_SBE equal to the errors injected, configuration words written back
     - ``make test``
   * - faults:ctx_dbe_state
     - a double-bit error in TIMING state word 0 of two of sixteen carriers
     - The job that read the word closes its frame with CTX_ERROR and is suppressed, and the next job carries
       ctx_reset. Both carriers keep running, and every carrier is bit-exact, the lost jobs included
     - ``make test``
   * - faults:ctx_reset_load
     - that error on carrier 0 alone against a run with all sixteen
     - The faulted carrier's slots equal in both runs. Carrier 0 writes 68 error-free frames and 1 flagged
     - ``make test-long``
   * - faults:ctx_dbe_banks
     - double-bit errors in CARRIER state word 1 of two carriers and MF state word 0 of a third
     - The CARRIER errors restart that stage without a lost context or CTX_ERROR, and the MF error loses one
       job's context. Each next job carries ctx_reset. Carrier 0 writes 27 error-free frames and 1 flagged
     - ``make test``
   * - faults:ctx_dbe_frame
     - a double-bit error in FRAME state word 5 in frame lock
     - Record flagged CTX_ERROR and TRUNCATED, reacquisition bit-exact. Carrier 0 writes 16 error-free frames
       and 1 flagged
     - ``make test``
   * - faults:ctx_dbe_cfg
     - double-bit errors in one carrier's active configuration and in another's shadow copy with UPDATE
       pending in its own job
     - Each carrier stops with CTX_ERROR and nothing pending. A shadow write is refused while the command
       pends and taken after the cancel, and START after the rewrite runs the carrier again. Bit-exact
       throughout
     - ``make test``
   * - faults:overflow
     - sixteen carriers at 2.275 engine loads against a capacity of 2.0, eight stopped at cycle 200,000
     - Carrier 0 drops whole jobs, each followed by a job with disc and overflow set and a record flagged DISC
       and OVERFLOW, and sets the OVERFLOW cause. No other carrier overflows. 1,146 grants and 2,386 bursts
       equal to the model
     - ``make test``
   * - faults:ring_full
     - a ring of four slots whose read index is held until two frames are dropped
     - Both frames dropped whole and counted, the drop counts of the records around the full ring adding up to
       2. The ring moves on with the read index
     - ``make test``
   * - faults:bus_error_a, lean:bus_error_a, faults:bus_error_b
     - SLVERR and DECERR on LLR and record bursts, DMA_RESTART after drain and at once
     - Halt with status and interrupt, write index still while halted, first record after the restart counting
       the dropped frames. The other carriers bit-exact
     - ``make test``, ``make test-long`` (bus_error_b)
   * - faults:mix16
     - the sixteen carriers without a fault
     - pass
     - ``make test-long``

.. list-table:: Reconfiguration
   :header-rows: 1
   :widths: 20 30 34 16

   * - run
     - case
     - result
     - measured by
   * - reconfig:add_retune_remove
     - a carrier started, another retuned and another removed while the others run
     - Every carrier bit-exact, carrier 0's slots equal to a run without the commands
     - ``make test``
   * - reconfig:add_retune_remove_idle, add_retune
     - the STOP between two jobs, and no STOP on a third seed
     - pass
     - ``make test-long``
   * - reconfig:own_job, lean:own_job
     - UPDATE and RETUNE during the carrier's own job
     - Pending until the release, the running job bit-exact with the old set and the next with the new, a
       closing record flagged
     - ``make test``
   * - reconfig:commands, lean:commands
     - commands in the first cycle after reset and while pending
     - 24 outcomes each, PSLVERR as specified. OQPSK taken on the default build and refused on the lean build
     - ``make test``
   * - reconfig:stop_before_sample
     - STOP before the carrier's first sample reaches the buffer, three times, each followed by START
     - One close job and no data job per STOP, frames after the last START, every carrier bit-exact, the
       other carrier's slots equal to a run without the commands
     - ``make test``
   * - reconfig:stop_rounds
     - 48 rounds of a stream gap at a grant, STOP 96 samples into the new segment and START
     - BUF_DROPPED and BUF_HIGH_WATER equal to the model every 16 rounds and after CLEAR, frames after the
       last START, every carrier bit-exact
     - ``make test``

.. list-table:: Full load
   :header-rows: 1
   :widths: 20 30 34 16

   * - run
     - case
     - result
     - measured by
   * - load:mix
     - sixteen carriers at 360 Msym/s (BPSK, QPSK, OQPSK and 8PSK, 250 ksym/s at k = 8 to 50 Msym/s, +100
       ppm), 560,000 cycles, bus stalls, carrier 15 started on carrier 0's sample grid
     - No beat lost, stream gap, dropped job or frame or late grant, every carrier granted. Longest wait 613
       cycles, high-water mark 1,427 samples, no job past 576 cycles. 1,715 grants, 382,529 entries and 3,893
       bursts equal to the model. ``threshold_same_cycle`` hit 139 times. Every unflagged frame equal to the
       payload, no error-free frame flagged CARRIER_DROP alone (DROP_THR = 40)
     - ``make test``
   * - load:review
     - 7 QPSK carriers at 50 Msym/s and 9 at 1.111 Msym/s, stalled AW and W, delayed and reordered B, 200,000
       cycles
     - No beat lost, dropped job or frame or late grant. Longest wait 1,723 cycles, high-water mark 1,366
       samples, no job past 576 cycles
     - ``make test``
   * - equalizer:load_mix
     - the carriers of load:mix with the equalizer adapting in every one
     - No beat lost, overflow, dropped job or frame, no job past 576 cycles. Longest wait 506 cycles,
       high-water mark 1,427 samples. 1,715 grants, 384,565 entries and 3,913 bursts equal to the model.
       Longest context swaps of engines 0 and 1 are 56 and 57 cycles on the EQ bank (limit 64), 15 and 18 on
       MF, 20 and 21 on TIMING, 14 and 15 on CARRIER and 39 and 38 on FRAME
     - ``make test``
   * - sched:r8
     - the review mix at the scheduler unit, 2.1 M cycles, a 2^20-cycle window set by a parameter
     - Occupancy 90.0%, longest wait 670 cycles
     - ``make test``
   * - load_long:review_window, equalizer:load_mix_window
     - one occupancy window of 2^24 cycles
     - not run on the present RTL
     - ``make load-long``, ``make test-long``

.. list-table:: Channel events and loss of signal
   :header-rows: 1
   :widths: 20 30 34 16

   * - run
     - case
     - result
     - measured by
   * - load:events
     - sixteen carriers at full load, loss of signal at 50 Msym/s, 45, 90 and 180 degree steps
     - Loss of signal after 155 symbols, timing unlock after 811, one frame lost, frame lock again 2,668
       symbols after the return. Every step flagged SLIP with the interrupt. No unflagged frame with wrong
       data
     - ``make test``
   * - equalizer:qpsk_fade, 8psk_fade, 8psk_fade_block
     - loss of signal for 1,500 symbols at 25 Msym/s, 1% offset, 100 ppm
     - Loss of signal after 236 symbols, timing unlock after 804. Frame lock held, the first error-free frame
       ending 1,452 (QPSK), 2,588 (8PSK with the FLL) and 1,452 (8PSK with the block estimate) symbols after
       the return. No frame lost
     - ``make test``
   * - equalizer:qpsk_fade_2
     - qpsk_fade on another seed
     - First error-free frame 2,588 symbols after the return
     - ``make test-long``
   * - system:oqpsk_fade
     - the same fade on an OQPSK carrier beside a QPSK carrier
     - Loss of signal after 237 symbols, timing unlock after 804. Frame lock held, first error-free frame
       3,724 symbols after the return, no frame lost
     - ``make test``
   * - load:los_neighbours, load:los_slow
     - 250 ksym/s at k = 8, with and without two neighbours 6 dB stronger at 1.2 times the symbol rate (review
       case S6)
     - Reported 46 symbols after the fade and never on the air
     - ``make test``, ``make test-long`` (los_slow)
   * - tuner:los_neighbours_near
     - neighbours 6 dB stronger at +0.20 and -0.22 of the output rate
     - Asserted after 44.2 symbols, released after 107.2
     - ``make test``
   * - tuner:los
     - k = 3, window 128 symbols, 2 samples a symbol
     - Asserted after 216.4 symbols, released after 86.5
     - ``make test``
   * - mf:los_hold, eq:los_restart, oqpsk_los, div_los, carrier:los_8psk_block
     - AGC gain and equalizer held in jobs flagged LOS, CMA and the 8PSK block estimate restarted
     - Every output, tap and saved word equal to the model, the held gain and taps checked without the model
     - ``make test``
   * - load:drop_step
     - a 44 degree step that the loop absorbs without a slip
     - The frame with wrong symbols flagged CARRIER_DROP alone, no error-free frame flagged by the metric
       alone
     - ``make test``
   * - load:drop_fade
     - a 20 dB fade for 48 symbols
     - The frame flagged ACQUIRE through the SNR estimate, the metric not dropping
     - ``make test-long``

.. list-table:: OQPSK and phase steps
   :header-rows: 1
   :widths: 20 30 34 16

   * - run
     - case
     - result
     - measured by
   * - system:oqpsk_steps_1
     - 90, 180, -90, 90 and 180 degree steps at 50 Msym/s, 1%, +100 ppm, 20 dB
     - Every frame with wrong data flagged. 16 error-free frames, the 15 stamps checked -0.46 to -0.08 symbol
       periods from the unique words
     - ``make test``
   * - system:oqpsk_steps_2, oqpsk_steps_3
     - seeds 26 and 27
     - 18 and 16 error-free frames
     - ``make test-long``
   * - system:oqpsk_quarter_back_2
     - a 90-degree step, then a -90-degree step 6,000 symbols later, on seed 62
     - Every step flagged SLIP with the interrupt (210 and 353 symbols after the steps), frame lock held
       from symbol 2,628, no frame lost, only the steps' frames 5 and 10 with wrong bits (4 and 21 of
       2,048), flagged, 12 error-free frames
     - ``make test``
   * - system:oqpsk_quarter_twice_2
     - a 90-degree step, then a second one 6,000 symbols later, on seed 62
     - Only the steps' frames 5 and 10 with wrong bits (4 and 426), flagged, 12 error-free frames
     - ``make test-long``
   * - system:oqpsk_quarter_back_3
     - a 90-degree step, then a -90-degree step, on seed 63
     - Every step flagged SLIP (210 and 354 symbols), frame lock held from symbol 2,629, no frame lost, only
       the steps' frames 5 and 10 with wrong bits (263 and 20), flagged, 11 error-free frames
     - ``make test``
   * - system:oqpsk_quarter_twice_3
     - the two 90-degree steps on seed 63
     - Only the steps' frames 5 and 10 with wrong bits (263 and 412), flagged, 11 error-free frames
     - ``make test-long``
   * - system:oqpsk_quarter_twice_1
     - the two 90-degree steps on seed 61
     - Every step flagged SLIP with the interrupt (210 and 354 symbols after the steps), frame lock held
       from symbol 2,629, no frame lost, only the steps' frames 5 and 10 with wrong bits (507 and 414),
       flagged, 11 error-free frames
     - ``make test``
   * - system:oqpsk_quarter_back_1
     - a 90-degree step, then a -90-degree step, on seed 61
     - Only the steps' frames 5 and 10 with wrong bits (507 and 31), flagged, 11 error-free frames
     - ``make test-long``
   * - system:oqpsk_quarter_return
     - a 90 and a -90-degree step 60 symbols apart in frame 5
     - Both steps flagged SLIP with the interrupt (364 and 304 symbols after them), frame 5 with 280 wrong
       bits, flagged, frame lock held from symbol 2,630, no frame lost, 7 error-free frames
     - ``make test``
   * - system:oqpsk_quarter_split
     - a -90-degree step 46 symbols into a slip window
     - Both steps flagged SLIP with the interrupt (210 and 313 symbols after them), frame lock held, only the
       steps' frames 5 and 10 with wrong bits, flagged, 12 error-free frames
     - ``make test``
   * - system:oqpsk_gap
     - a stream gap of 199 beats on a locked carrier
     - The frame flagged DISC, frame lock again 1,910 symbols later, no frame lost, every SLIP cause carried
       by a frame flagged SLIP
     - ``make test``
   * - system:oqpsk_1pct
     - two OQPSK carriers, 25 Msym/s at +1% and 20 Msym/s at -1%
     - 12 and 9 error-free frames
     - ``make test-long``
   * - engine_model:oqpsk_quarter_back_1 to 3, oqpsk_quarter_twice_1 to 3
     - the two steps 4,000 symbols apart at the engine level, equalizer off
     - No frame lost after the first frame lock, no unflagged frame with wrong symbols. In
       oqpsk_quarter_back_1 the -90-degree step, 88 symbols before a unique word, leaves 63 wrong symbols in a
       frame that only CARRIER_DROP flags
     - ``make test`` (back_1, twice_3), ``make test-long``
   * - engine_model:top_oqpsk_slow
     - OQPSK at 50 Msym/s beside QPSK at 2 Msym/s
     - 28 records in 130 jobs, 11 without a flag, 11 flagged ACQUIRE only, 3 flagged ACQUIRE and CARRIER_DROP
       only
     - ``make test``
   * - carrier:acq_oqpsk_*, pullin_oqpsk_*
     - OQPSK at exact timing, 1% at 10 and 14 dB, -5% at 12 dB and 0% at 40 dB
     - Carrier lock in jobs 2, 1, 8 and 1 with the FLL, and 2, 3 and 0 with the block estimate
     - ``make test``
   * - carrier:slip_oqpsk_straddle, slip_oqpsk_straddle_job, slip_oqpsk_return, slip_oqpsk_clean_fast
     - 64-degree turns across the window and job boundaries, a 60-degree turn and back in one window, 40 dB
     - A slip event in each, none without a turn
     - ``make test``
   * - frame:shift_oqpsk, shift_late_job_end, shift_early_job_end
     - the symbol stream one symbol late or early before a unique word, also at a job boundary
     - The frame moved in place, exactly the frames that carry the move flagged SLIP
     - ``make test``
   * - timing:oqpsk_sps4_slow, oqpsk_sps2_fast
     - OQPSK at 4.0 (-100 ppm) and 2.0 (+100 ppm) samples a symbol, 40 jobs
     - Timing lock held in 40 and 39 jobs, no symbol errors
     - ``make test``
   * - carrier:pilot_step_qpsk_90, pilot_step_qpsk_180, pilot_step_8psk_45
     - steps just before a pilot block
     - Corrected once by one pilot block, no symbol error afterwards
     - ``make test``
   * - carrier:pilot_noise_8psk
     - 8PSK with phase noise, with and without the pilot residual
     - 41 against 120 symbol errors in 1,920
     - ``make test``
   * - frame:pilot_straddle
     - QPSK at 8 dB, pilot blocks and unique words straddling job boundaries
     - Every pilot phase within 32 (2^-16 turn) of the atan2 of its whole block's sum
     - ``make test``
   * - engine_model:pilots_8psk
     - two 8PSK carriers with pilot blocks at 20 dB
     - 23 and 11 unflagged frames with no wrong symbol and no record flagged SLIP. Every stamp within 0.63
       symbol period of its unique word at 50 Msym/s and within 0.20 at 12.5 Msym/s
     - ``make test``

.. list-table:: Equalizer
   :header-rows: 1
   :widths: 20 30 34 16

   * - run
     - case
     - result
     - measured by
   * - equalizer:echo
     - echoes at T/2 (-6 dB, 180 degrees) and T (-6 dB) on QPSK at 50 Msym/s and 16 dB beside three carriers
     - 236 wrong payload symbols of 18,432 with the equalizer, all in the flagged first frame, against 14,123
       with it off (12,075 of 16,384 in the 16 frames delivered). The other carriers' rings identical
     - ``make test``
   * - equalizer:echo_2
     - echo on another seed
     - 251 wrong of 18,432 with the equalizer, 13,191 without
     - ``make test-long``
   * - equalizer:diverge
     - a channel change at payload symbol 1,016 (review case E5)
     - EQ_RESET 369 symbols after the change. That frame (1 wrong bit) and the next flagged EQ_RESET, the
       first unflagged error-free frame ending 2,120 symbols after the change, no frame lost
     - ``make test``
   * - eq
     - CMA, decision-directed LMS, OQPSK updates, divergence, two carriers back to back, reset in mid-job,
       leak on and off
     - Every output, event bit, tap, saved word and saturation count equal to the model
     - ``make test``
   * - eq:drift_leak
     - a 40 degree phase step in DD mode, 200 jobs
     - Centre-tap phase 4.2 degrees without the leak and within 1.0 degree with LEAK = 10, at the same MER
     - ``make test``
   * - eq:swap_events
     - the EQ bank budget
     - 29 accesses per engine per job boundary, 58 for both engines within the 64-cycle swap
     - ``make test``
   * - engine_model_eq:multipath
     - echoes at T/2 and T at the engine level, 70 jobs
     - 2 of 14,336 payload symbols wrong over 14 matched frames with the equalizer, 13 of them unflagged, and
       266 of 4,096 over 4 matched frames of the model without it
     - ``make test``

.. list-table:: Symbol error rate, tuner and timing
   :header-rows: 1
   :widths: 20 30 34 16

   * - run
     - case
     - result
     - measured by
   * - load:ser_qpsk
     - QPSK at Es/N0 8.2154 dB, 50 Msym/s, 0.2% offset, +100 ppm, seed 7, rule of Theory (Symbol error rate)
     - 347 of 28,672 symbols wrong (SER 1.210e-2), +0.229 dB against the limit of 0.3 dB
     - ``make test``
   * - load:ser_8psk
     - 8PSK at 13.5512 dB, block frequency estimate
     - 339 of 28,672 (1.182e-2), +0.199 dB, pulled in within the first frame
     - ``make test``
   * - load:ser_8psk_1pct
     - the same at 1% offset
     - 349 of 28,672 (1.217e-2), +0.235 dB
     - ``make test``
   * - tuner:tone
     - alias rejection into a 2 samples a symbol, roll-off 0.35 passband, and spurious-free range
     - 71.3 dB (k = 1) to 67.6 dB (k = 7, 8), target 60 dB. 95.1 to 101.6 dBc at the output, target 70 dBc
     - ``make test``
   * - tuner:nco
     - NCO spurious-free range
     - 92.9 and 109.3 dBc
     - ``make test``
   * - timing:r5_*, engine:r5_*
     - exactly 4.0 and 2.0 samples a symbol, +/-100 ppm, 20,480 symbols
     - No symbol errors after job 10, advances of 3 and 0 occurring and staying bounded
     - ``make test``
   * - timing:track_sps2_fast, track_sps225_fast
     - KP_TRACK 2 and KI_TRACK 4 at 2.0 and 2.25 samples a symbol, +100 ppm, 14 dB, 80 jobs
     - No symbol errors after job 10, timing lock held in 80 and 74 jobs
     - ``make test``
   * - timing:qpsk_phase0, qpsk_phase45
     - QPSK at 2.25 samples a symbol and 20 dB with no clock error, at a static carrier phase of 0 and 45
       degrees, LOCK_SHIFT 5 and UNLOCK_SHIFT 6, 24 jobs
     - Timing lock from job 3 in both and never lost, no symbol errors after job 10
     - ``make test``

.. list-table:: Acquisition
   :header-rows: 1
   :widths: 20 30 34 16

   * - run
     - case
     - result
     - measured by
   * - top_acquire, 100 trials
     - QPSK at 50 Msym/s and 6 dB, offset drawn from -5% to +5%, the chain of the C model with the equalizer
       and OQPSK
     - 98 of 100 lock within 4,096 symbols with START at beat 1,908 (seeds 32 and 41 miss) and 99 of 100
       at beat 1,782 (seed 81 misses), target 95. By hand, 96 of seeds 101 to 200 at beat 1,908 and 92 to
       95 of seeds 1 to 100 at each of the start beats 300, 900, 1,709, 2,500, 3,300 and 4,100
     - ``make acquisition``
   * - top_acquire_low, 100 trials
     - the carrier of top_acquire 9.3 dB lower (TUNER_POWER about 35, AGC gain about 6.4)
     - 96 of 100 with START at beat 1,908 (seeds 24, 31, 46 and 97 miss) and 97 of 100 at beat 1,782
       (seeds 41, 66 and 81 miss), target 95. By hand, 97 of seeds 101 to 200 at beat 1,908 and 89 to 96 of
       seeds 1 to 100 at each of the other start beats. With the AGC's steps of 1/16 alone 85 of 100 locked
       at beat 1,908
     - ``make acquisition``
   * - load:acquire_1
     - the first trial through the RTL, START at beat 1,908
     - Frame lock after 9 jobs (13 with the AGC's steps of 1/16 alone)
     - ``make test``
   * - load:acquire_low
     - trial 23 of top_acquire_low through the RTL, START at beat 1,908
     - Frame lock after 9 jobs, and after 18 with the AGC's steps of 1/16 alone
     - ``make test``
   * - mf:wide_level
     - four carriers from about 20 dB below the level that suits their initial gain to far above it, 20% of
       the state reads damaged
     - After the 9 jobs that start from AGC_INIT_GAIN the saved gain puts the power of the last two blocks
       at 0.35 to 1.78 of the target (9 dB allowed), and at 0.010 to 65 with steps of 1/16 alone. Every
       output and saved gain equal to the model
     - ``make test``
   * - load:acquire_2 to acquire_5
     - trials 2 to 5
     - pass, acquire_3 and 4 with frame lock after 9 jobs and acquire_2 and 5 after 13
     - ``make test-long``
   * - system:acquire_bpsk
     - a new BPSK carrier at 4.3232 dB, 1% offset and +100 ppm, START at beat 1,908, recommended setting
     - Frame lock after 9 jobs. Frame 1 flagged, then 3 correct unflagged frames, the first with 14 symbol
       errors (45 allowed) 2,061 symbols after START
     - ``make test``
   * - system:acquire_qpsk
     - the same for QPSK at 8.2154 dB
     - Frame lock after 9 jobs. Frame 1 flagged, then 3 correct unflagged frames, the first with 12 symbol
       errors 2,060 symbols after START
     - ``make test``
   * - system:acquire_8psk
     - the same for 8PSK at 13.5512 dB
     - Frame lock after 9 jobs. Frame 1 flagged, then 3 correct unflagged frames, the first with 12 symbol
       errors 2,060 symbols after START
     - ``make test``
   * - system:qpsk_static
     - QPSK at 20 dB on the NCO frequency, static carrier phase of 45 degrees
     - Frame lock after 9 jobs. Frame 1 flagged ACQUIRE, then 5 correct unflagged frames, the first with
       no symbol error 2,061 symbols after START
     - ``make test``
   * - system:acquire_oqpsk
     - the same for OQPSK at 8.2154 dB
     - fail (Known failing runs). Frame lock after 9 jobs, every frame flagged
     - ``make test``
   * - system:oqpsk_acquire_45
     - a new OQPSK carrier at 45 Msym/s, 24 dB, -0.68% offset
     - Frame lock after 9 jobs. Frame 1 flagged SLIP, TIMING_UNLOCK, CARRIER_DROP and ACQUIRE, frame 2
       ACQUIRE, then 6 error-free unflagged frames, the first 3,217 symbols after START
     - ``make test``
   * - system:oqpsk_quarter_827
     - a 90-degree step at payload symbol 827 of a locked OQPSK carrier at 24 dB
     - The step flagged SLIP with the interrupt 371 symbols after it. Frame 6, which holds it, carries 49
       wrong bits, flagged SLIP, and 13 error-free unflagged frames follow. No frame lost on the air
     - ``make test``
   * - system:qpsk_alias, system:block_frequency_new_carrier
     - a new QPSK carrier at 20 dB far below the AGC target whose first estimates leave nu 6.25% of the
       symbol rate off
     - The estimate restarts at the end of the 9th and the 10th job, and the carrier writes 4 and 2
       error-free frames
     - ``make test``

.. list-table:: Reduced builds
   :header-rows: 1
   :widths: 20 30 34 16

   * - run
     - case
     - result
     - measured by
   * - lean
     - commands, qpsk_two, ctx_sbe, bus_error_a and own_job
     - All five pass in 349 s of processor time, build 737 s without coverage
     - ``make test``
   * - no_eq
     - the same subset
     - All five pass in 345 s, build 642 s
     - ``make test-long``
   * - no_oqpsk
     - the same subset
     - All five pass in 326 s, build 688 s
     - ``make test-long``

.. list-table:: Synthesis, layout and gate level
   :header-rows: 1
   :widths: 20 30 34 16

   * - run
     - case
     - result
     - measured by
   * - nzc_engine
     - one engine of the default build, synthesized stage by stage and linked
     - 649,228 cells, 81,418 um^2 (nzc_mf 227,397, nzc_eq 223,654, nzc_frame 96,625, nzc_carrier 67,151,
       nzc_timing 33,505, own logic 901). Setup at the slow corner fails on 17 of 48,114 endpoints, worst
       -210.8 ps, from the OQPSK output of nzc_carrier into the block sums of nzc_frame. Every other pair of
       instances above +1,000 ps
     - ``make -C syn engine``
   * - nzc_tuner
     - one tuner with the resets its netlist needs to leave reset known from X
     - 80,513 cells, 11,135 um^2 with 7 fakeregfile_32x46. Halfband lines in flops and a FIR product set for
       each rail would take 108,210 cells and 14,821 um^2
     - ``make -C syn synth NZC_UNIT=tuner``
   * - nzc_eq update
     - multipliers shared over two cycles
     - 60,900 cells, 7,397 um^2, register-to-register slack +485.5 ps, against 105,660 cells and 12,892 um^2
       unshared
     - ``make -C syn synth NZC_UNIT=eq_update``
   * - nzc_sched
     - layout, 16 carriers, the present constraints
     - 20,626 nets routed, no DRC violation. Setup +106.8 ps (WC) and +612.4 ps (BC), hold +27.2 ps (WC) and
       +3.4 ps (BC). 2,575 um^2, 48% utilization
     - ``make -C syn route NZC_UNIT=sched``
   * - nzc_tuner_nco
     - layout
     - 1,332 nets routed, no DRC violation. Setup +310.2 and +694.2 ps, hold +26.0 and +8.0 ps (WC and BC).
       158 um^2, 43%
     - ``make -C syn route NZC_UNIT=tuner NZC_MODULE=nzc_tuner_nco``
   * - nzc_tuner_sincos
     - layout
     - 5,865 nets routed, no DRC violation. Setup +210.1 and +670.5 ps, hold +54.9 and +9.1 ps. 712 um^2, 41%
     - the same with ``NZC_MODULE=nzc_tuner_sincos``
   * - nzc_tuner_mixer
     - layout
     - 8,008 nets routed, no DRC violation. Setup +495.9 and +807.8 ps, hold +41.8 and +11.8 ps. 998 um^2, 41%
     - ``NZC_MODULE=nzc_tuner_mixer``
   * - nzc_tuner_gain
     - layout
     - 1,092 nets routed, no DRC violation. Setup +465.0 and +799.5 ps, hold +22.3 and +6.0 ps. 127 um^2, 48%
     - ``NZC_MODULE=nzc_tuner_gain``
   * - nzc_ingest
     - layout
     - 17,002 nets routed, no DRC violation. Setup +89.7 and +454.0 ps, hold +21.9 ps at WC and -0.6 ps at BC
       (not met). 2,195 um^2, 44%
     - ``make -C syn route NZC_UNIT=ingest``
   * - nzc_tuner_hb
     - layout
     - 15,134 nets routed, no DRC violation. Setup -11.3 ps at WC (not met, ``hb_count`` through the
       stage-count decode into the pre-add register) and +558.5 ps at BC, hold +22.7 and +5.8 ps. 2,614 um^2,
       44%
     - ``NZC_MODULE=nzc_tuner_hb``
   * - nzc_tuner_los
     - layout
     - 6,612 nets routed, no DRC violation. Setup -52.0 ps at WC (not met, the square of the input sample
       behind the port budget) and +537.5 ps at BC, hold +17.8 and +6.3 ps. 747 um^2, 49%
     - ``NZC_MODULE=nzc_tuner_los``
   * - nzc_ctx
     - layout
     - Clock tree synthesis and global routing with hold met. Detailed routing stopped by the kernel at 14.1
       GB when memory ran out beside other layouts
     - ``make -C syn route NZC_UNIT=ctx``
   * - every unit and engine stage
     - netlist from X in Icarus with the PDK's cell models, the present RTL
     - All 12 netlists leave reset with every control output known and complete the access or job started
       in the first cycle after it
     - ``make -C syn gates``
   * - the full-size block
     - unit and stage netlists of the present RTL, linked
     - 3,046,631 cells, 535,991 um^2. Setup at WC fails on 0 of 474,566 endpoints, worst +305.0 ps inside
       the engines and +816.4 ps between units. Hold at BC before repair fails on 54,089, worst -52.0 ps
     - ``make -C syn units engine block``
   * - the 39 entries of the first table of Implementation, Layout results
     - layout, the present RTL and constraints
     - Every net routed, no DRC violation, setup and hold met at both corners
     - ``make -C syn route``
   * - gate:review
     - functional copies of the netlists of nzc_ingest, nzc_buf, nzc_sched, nzc_ctx, nzc_regs and nzc_dma
     - 583 grants, 583 jobs, 1,244 bursts and 129,075 ring entries equal to the model. Build 3,171 s, 10.8 GB
       in Verilator and 14.0 GB with two compiler jobs, run 596 s
     - ``make gate``

Loop settings and the drop metric
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The recommended setting (Loop settings, Symbol engine) was chosen on the C model of the whole chain of the
default build: the program of ``make acquisition`` for the 100 trials of top_acquire, and
``dv/top/load/nzc_chain.c`` with the symbol error rule of Theory for the three symbol error rate cases over
350,000 cycles on seed 7, each at the start beats 1,908, 1,950, 2,000 and 2,100. The loop values of each
trial's configuration were replaced by hand, with the carrier, equalizer and frame values of the table and
LOCK_SNR at 6 dB for QPSK. The timing rows below differ in KI and the tracking shifts only (KP 16000,
LOCK_SHIFT 5). The symbol error columns give the mean loss of the four start beats in dB.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - KI, KP_TRACK, KI_TRACK
     - ``make acquisition``
     - top_ser_8psk
     - top_ser_8psk_1pct
     - top_ser_qpsk
   * - 8, 1, 0 (the earlier setting)
     - 98 of 100
     - +0.30
     - not run
     - not run
   * - 8, 2, 0
     - 95
     - +0.19
     - not run
     - +0.25
   * - 8, 2, 1
     - 97
     - +0.18
     - +0.26
     - +0.26
   * - 8, 3, 2
     - 95
     - +0.16
     - +0.25
     - +0.19
   * - 8, 3, 3
     - 93
     - +0.16
     - +0.25
     - +0.19
   * - 64, 2, 4 (the earlier symbol error rate cases, with LOCK_SHIFT 4 there)
     - 75
     - +0.19
     - not run
     - not run
   * - 2, 2, 0
     - 96
     - +0.18
     - +0.27
     - +0.21
   * - 4, 2, 0
     - 97
     - +0.18
     - +0.25
     - +0.24
   * - 4, 2, 1 (recommended)
     - 97
     - +0.18
     - +0.26
     - +0.22
   * - 4, 3, 1
     - 96
     - +0.16
     - +0.25
     - +0.22
   * - 4, 3, 2
     - 94
     - +0.15
     - +0.24
     - +0.21

KI 4 with KP_TRACK 2 and KI_TRACK 1 keeps the tracking damping near 0.9, where KP_TRACK 3 with KI_TRACK 1
lowers it to about 0.5. The 8PSK losses at 1% offset are set by the carrier loop, not by the timing gears.
Sets with KI_TRACK above 0 had lost timing lock again after the fade of carrier 0 of
``dv/top/load:events`` when KI was 64. With the recommended setting that carrier passed the channel-event
checks of the fade runs at the start beats 1,900, 1,908, 1,940, 1,980 and 2,020 in the same program.

At exactly 2.0 and 4.0 samples a symbol (QPSK at 28.125 and 14.0625 Msym/s with k = 2, 0.2% offset,
+100 and -100 ppm, 14 dB, 20,480 symbols) the recommended setting passed the quarter-step checks of
``make chain-sweep`` (at least four error-free frames, frame lock held from its first report, no unflagged
frame with wrong data) in all 16 trials of seeds 1 and 2 at the start beats 1,908 and 2,500.

New carriers at the Es/N0 of a symbol error rate of 10^-2 were run through the same chain program on
cases of the form of top_acquire with one carrier at 50 Msym/s, 1% offset, +100 ppm, roll-off 0.25, unique
word of 64, payload of 1,024 and pilots of 16 every 256, at 4.3232 dB (BPSK), 8.2154 dB (QPSK and OQPSK)
and 13.5512 dB (8PSK), with the recommended setting. A trial passes when frame lock is reported and the
first unflagged frame ends within 4,096 symbols of the start, whole, at its unique word and with at most 45
wrong symbols of 1,024 (the count that a binomial with twice the theoretical rate exceeds with probability
10^-6).

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - modulation
     - start beat 1,908, seeds 1 to 30
     - start beats 1,908 to 10,868 in steps of 1,280, seeds 1 to 6
     - frame lock within 4,096 symbols, all trials
   * - BPSK
     - 27
     - 47 of 48
     - 78 of 78
   * - QPSK
     - 24
     - 48 of 48
     - 78 of 78
   * - 8PSK
     - 29
     - 47 of 48
     - 78 of 78
   * - OQPSK
     - 0
     - 0 of 48
     - 23 of 78

At the start beat 1,908 the unique words end 989, 2,125 and 3,261 symbols after the start, so a trial
passes only when the search finds the first of them, within four jobs. Most misses found the second
one, and their first unflagged frame, with no more errors than the channel explains, ended 4,333 symbols
after the start.

OQPSK at 8.2 dB is not served. The chain loses 2.7 dB against theory on OQPSK at 12 dB (top_ser_qpsk with
OQPSK at 12 dB, seed 7, start beats 1,908 and 2,500, counted with LOCK_SNR at 4 dB), and at 8.2 dB it
records no frame under timing and carrier lock in 350,000 cycles. The timing loop takes its error from
nzc_carrier, which needs the carrier, and the FLL wanders by up to 1% of the symbol rate at that Es/N0.
Two rounds of other settings on 24 trials each (timing KP 1000, 2000 and 4000 with KI 16, LOCK_SHIFT 4 to
6 with UNLOCK_SHIFT 6 to 8, KF 8 and 10, carrier KP and KI of 5 and 11 and of 7 and 15, the block estimate
in place of the FLL and beside it, LOCK_ON 32) reached frame lock within 4,096 symbols in at most 10 trials
and an unflagged frame with correct data in at most one.

For OQPSK the chain was run with the quarter-step checks on ``top_oqpsk_quarter_back`` seeds 61 to 71 and
``top_oqpsk_quarter_twice`` seeds 61 to 63, with the fade checks on ``top_oqpsk_fade`` seeds 28 to 35 and
with the quarter-step checks on the phase steps of ``top_oqpsk_steps`` seeds 25 to 27, each at the start
beats 1,900, 1,948 (1,960 for the last two) and 1,996 (2,020), with the carrier and frame values of the
table for OQPSK.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - timing KP, KI, KP_TRACK, KI_TRACK, LOCK_SHIFT
     - quarter steps
     - fades
     - phase steps
   * - 16000, 4, 2, 1, 5 (recommended)
     - 41 of 42
     - 19 of 24
     - 8 of 9
   * - 16000, 8, 1, 0, 5 (the earlier setting)
     - 37
     - 21
     - 8
   * - 4000, 16, 0, 0, 4
     - 37
     - 20
     - 8
   * - 1000, 16, 0, 0, 4 (the earlier case top_oqpsk_steps)
     - 36
     - 14
     - 6

The nine OQPSK runs of ``dv/top/engine_model`` (``oqpsk_slow``, ``top_oqpsk_slow``, ``oqpsk_steps``, the
three ``oqpsk_quarter_back`` and the three ``oqpsk_quarter_twice`` runs) passed with the first three sets
and LOCK_SNR at 10 dB. With KP 1000 ``oqpsk_quarter_back_1`` and ``oqpsk_quarter_twice_1`` failed, and with
LOCK_SNR at 4 dB up to three of the nine failed with each set.

The short-window carrier lock metric runs at DROP_THR = 40 in every top-level and engine testbench (the
scenario key ``cfg_carrier_drop_thr`` at the top level, the carrier configuration of ``tb_engine_model.c`` at
the engine level). In a locked carrier on a Gaussian channel the number of bad payload symbols in a window is
binomial, with the probability that the phase error lies outside half the decision sector. That probability
(computed by hand) is below 10^-4 at the Es/N0 of the full-load scenarios (QPSK at 20 dB, BPSK at 16 dB, 8PSK
at 24 dB), about 0.16 for QPSK at 8.2 dB and 0.28 for QPSK at 6 dB, so more than 24 bad symbols in 64 is rare
even at the Es/N0 of the symbol error rate runs. Unique-word and pilot symbols do not count, because nzc_frame
announces them to nzc_carrier from the detection of a unique word on.

The payload check (``dv/gen/nzc_frames.py``) fails a run in which a whole, error-free frame carries
CARRIER_DROP as its only excusing flag. ``dv/top/load:events`` has no payload check.

``dv/top/load:drop_step`` needs the metric. A 44 degree step inside a payload of a QPSK carrier at 20 dB lies
just short of a decision boundary, so the loop turns back to 0 degrees without a slip, and the symbols decided
while it turns are wrong. No other flag marks that frame, and the run requires a frame with wrong data whose
only excusing flag is CARRIER_DROP. ``dv/top/load:drop_fade`` fades the same carrier by 20 dB for 48 symbols.
Its frame gets 16 wrong bits and is flagged ACQUIRE through the SNR estimate of the next job, which reads
about 13 dB against 19.5 dB around it, and the metric does not drop, so no window of 64 held more than
24 bad symbols. The case therefore sets LOCK_SNR to 14 dB. With the recommended 4 dB of QPSK the frame is
unflagged and the payload check fails.

Known failing runs
------------------

One run of dv/top/system and one of dv/unit/carrier in CI, and one OQPSK quarter-step run of the runs_long
file of dv/top/no_eq, fail and stay in the suite. dv/known_issues.txt lists each with the checks it
fails and a one-line reason. A check is named by the prefix of its ``NZC_ERROR`` line, and the two checking
scripts name their parts as well: dv/gen/nzc_frames.py prints ``FAIL bad``, ``stamp``, ``drop``, ``count``
or ``first`` for its payload check and dv/gen/nzc_events.py prints ``FAIL lock``, ``slip``, ``los``,
``reacquire`` and the others for its channel-event check, so a failed part is named ``frames.count`` or
``events.slip``.
``scripts/nzc_sim.py`` reports a listed run KNOWN only when it ends on its own ``NZC_RESULT FAIL`` line with a
zero exit status and the set of checks it names equals the listed set. A listed run that fails another check
or another part of a script, more or fewer of them, crashes, times out or does not build is reported FAIL. The
engine testbench prints an ``NZC_ERROR`` line for every check it fails (``steps`` for its phase-step
check), and a run that prints none is named by the text before the first colon of its verdict line. In the listed run each grant, job descriptor,
engine entry and burst equals the C model, so the failure is behaviour that the model shares.

.. list-table:: Known failing runs
   :header-rows: 1
   :widths: 26 14 60

   * - run
     - checks failed
     - outcome
   * - acquire_oqpsk (stimulus seed 93)
     - frames.count, frames.first
     - Frame lock after 9 jobs. The four records are flagged ACQUIRE, the first three also CARRIER_DROP
       and the first SLIP and TIMING_UNLOCK, with an SNR estimate of 5.2 to 7.2 dB against the LOCK_SNR
       of 12 dB
   * - no_eq:oqpsk_quarter_twice_3 (stimulus seed 63, runs_long)
     - events.step
     - Both 90-degree steps flagged SLIP and frame lock held. Frame 10 holds the second step and carries
       424 wrong bits, flagged SLIP. Frame 11 carries 1 wrong bit, flagged ACQUIRE, and frame 15 carries 2,
       flagged CARRIER_DROP and ACQUIRE, so the step check counts three frames
   * - dv/unit/carrier:hold_oqpsk_freq_step (seed 3)
     - relock
     - The hold rises before the frequency step of 0.5% at job 10. One quarter turn follows the step, the
       lock flag falls in job 16 and the hold ends after job 17, against job 15 without the turns, and the
       lock flag does not rise again by job 23. After the hold the FLL (KF = 9) walks nu from 0.42% of the
       symbol rate down to -0.22% and back up to 1.44% in job 23, against the new offset of 1.5%. Over seeds 1 to 5 and 8 to 12 the test passed on 2, 8 and 10, failed its relock on 1, 3, 4, 5
       and 11, and held no frame before the step on 9 and 12. Without the turns seeds 1 to 4 passed on 3
       alone

The outcomes were printed by ``python3 scripts/nzc_sim.py`` on the runs, which reported each of them KNOWN.

OQPSK acquisition before timing lock
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Before timing lock the FLL of an OQPSK carrier runs on the angle of the realigned symbol o_p (Carrier
stage, OQPSK). With s1 and s2 the samples at positions p - 2 and p - 1 without carrier and a carrier phase
error phi, o_p = P e^(j phi) + N e^(-j phi), where P = (s1 + s2) / 2 and N = conj(s1 - s2) / 2.
The realignment takes the real part of one sample and the imaginary part of another, so N, the part that
turns against the residual, does not cancel, and it grows as the sampling moves off the rail centres. The
detector keeps the sign of the residual on average, but single jobs read the opposite sign.

A numpy model of the detector alone, run by hand (raised-cosine OQPSK, roll-off 0.25, 24 dB, static timing) gave a mean
fd of 0.25 to 0.38 of the residual at timing errors of 0, 1/4, 1/2 and 3/4 of a symbol. The standard
deviation of a job's mean was 0.004% of the symbol rate on time and 0.22% to 0.46% off time. In the C
model of the chain with nu held and the PLL off, the mean of fd over a run of ``top_oqpsk_acquire_45``
(seed 63) had the sign of the residual from -2.2% to +1.3%, with a gain of 0.2 to 0.35 and a mean of
0.04% to 0.12% at zero residual. With KF = 9 a job moves nu by about the job's mean fd, so in the closed
loop nu wanders by about 0.5% from job to job until the lock flag happens to rise. On seed 27 started at
beat 1,908, nu reached -0.61% in job 9 against the offset of -0.68%, and jobs 9 to 11 read -0.60%,
-0.38% and -0.60% with nu at -0.61%, -1.27% and -1.67%, so nu went to -2.3% and frame lock came after 31
jobs. The mean frequency of the timing loop over each of those jobs stayed below 0.15% of the sampling
step, so a drift of the timing, which would turn o_p like a carrier offset, is not the cause.

In the C model of the chain, ``top_oqpsk_acquire_45`` seeds 1 to 64 at the start beats 1,900, 1,908, 1,950,
2,000, 2,020, 2,500 and 3,000 first reported frame lock after job 16 in 39 of 448 trials and after job 24
in 6 (median job 9). Other settings did not remove the tail: KF 10 and 11 gave 42 and 58 trials after job
16, timing KP 8,000 and 4,000 gave 29 and 33, the FLL off 229, the block estimate in place of the FLL 195
and beside it 81. A 90-degree step of a locked carrier (``top_oqpsk_quarter_827`` with the step at symbol
7,643 on seeds 41 to 100, seven start beats each) failed the quarter-step checks in 11 of 420 trials. In
the trace of seed 54 at beat 2,000 the step dropped timing lock, the frequency hold ended after two unlocked
jobs, and nu then wandered between -0.63% and +0.25% for five jobs before the lock flag rose again.

The frequency detectors below were tried before timing lock as variants of the C model, on the same 448
trials and with the payload check of the system run (four correct frames, the first correct unflagged frame
within 4,096 symbols of START). With timing lock, rows 1 to 7 keep the FLL on the detector vector, and rows 8
to 11 (BLK_EN = 1, BLK_MIN = 48) the block estimate on it with the FLL off. The last column gives the trials
of ``make chain-sweep`` that pass, for the OQPSK quarter steps (of 294), fades (of 56), long fades (of 56)
and frequency steps (of 28). x_n is the derotated T/2 sample.

.. list-table:: Frequency detectors of OQPSK before timing lock, C model of the chain
   :header-rows: 1
   :widths: 44 12 12 12 20

   * - detector before timing lock
     - frame lock after job 16
     - first frame within 4,096 symbols
     - first frame after 6,000 symbols
     - chain-sweep passes
   * - 1. FLL on the realigned symbol, KF = 9
     - 39
     - 172
     - 77
     - 277, 44, 38, 9
   * - 2. squaring, angle of w_n conj(w_(n-2)) with w_n = (-1)^n x_n^2, halved
     - 442 (no frame lock)
     - 5
     - 442
     - not run
   * - 3. as row 2, plus the products (-1)^n x_n x_(n-1)
     - 446 (no frame lock)
     - not run
     - not run
     - not run
   * - 4. FLL on the I-centre sample x_(p-2), QPSK rule
     - 133
     - 60
     - 215
     - not run
   * - 5. FLL on the angle of the sum of x^4 conj(x'^4) over both samples of a symbol, x' one symbol
       earlier, quartered
     - 95
     - 93
     - 166
     - not run
   * - 6. FLL on o_p or on (x_(p-1).re, x_p.im), whichever summed the larger fourth-power unit vector over the
       previous job
     - 50
     - 116
     - 91
     - not run
   * - 7. FLL with KF = 10 from the third job
     - 40
     - 161
     - 70
     - not run
   * - 8. block estimate on the realigned symbol (QPSK rule), FLL off, KB = 1
     - 6
     - 117
     - 14
     - 287, 53, 56, 8
   * - 9. as row 8, KB = 2
     - 7
     - 151
     - 11
     - 290, 52, 56, 6
   * - 10. FLL on the realigned symbol until the first block estimate, then row 8
     - 6
     - 146
     - 9
     - 275, 52, 51, 7
   * - 11. FLL until the second block estimate, then row 9
     - 9
     - 167
     - 26
     - 290, 51, 50, 5
   * - 12. block estimate on the fourth-power angle (Carrier stage, OQPSK), FLL off, KB = 1, gear kept at a
       loss of timing lock (recommended)
     - 0
     - 293
     - 3
     - 294, 52, 56, 8

The squaring detectors fail because the line at the symbol rate that they rely on is weak at a roll-off of
0.25, at most about 0.07 of the sample power, so a product of two T/2 samples carries almost only self-noise,
and nu walked to -48% of the symbol rate in the trace of seed 5 at beat 1,908. The block estimate on the
realigned symbol (rows 8 to 11) removes the tail and passes more quarter-step and fade trials, but it applies
no term in the first job and is coarse in the next ones, so the lock flag was set within three jobs in 47
trials of row 8 against 122 with the FLL, and fewer trials meet the limit of 4,096 symbols. On seeds 1 to 12
of the frequency step (84 trials) rows 1, 8 and 11 passed 11, 12 and 9. Row 11 with KF = 8 gave 8, 177 and 32
trials in the first three columns, but passed only 4 frequency-step trials of 28 and 7 of 84. At 8.2 dB
(``top_acquire_oqpsk`` seeds 1 to 12, 84 trials) row 8 reached frame lock in 22 trials and row 1 in 48, and
neither wrote a correct frame. On ``top_oqpsk_quarter_827`` (seeds 41 to 100, 420 trials) row 8 failed 5
against 11 with row 1. Seed 14 passed at the seven start beats with both, so the chain does not reproduce the
failing run.

No row mends ``oqpsk_acquire_45``. The limit of 4,096 symbols lies just below the median first correct frame
of rows 1 and 6 to 11 (4,342 to 4,353 symbols, frame 4), because the SNR estimate reaches the LOCK_SNR of
10 dB about six jobs after the carrier locks, so only a carrier that locks within about five jobs of START
writes an unflagged frame within the limit. Seed 27 started at beats 1,896 to 1,940 in steps of 4 wrote its
first correct frame at 3,214 to 3,218 or at 4,350 to 4,354 symbols with rows 1, 8 and 11 alike (row 1 once
at 7,761, row 11 once at 5,486), so the run passes or fails by where its start falls against the frame grid
with any of these detectors.

Row 12 is the fixed-point rule of the model and the RTL. Counting frames flagged ACQUIRE alone as correct,
it writes the first correct frame within 4,096 symbols in 439 of the 448 trials, so most of its remaining
misses are frames that the SNR estimate flags. With the SNR estimate on the real axis (SNR estimate on
QPSK and OQPSK) and the LOCK_SNR of 12 dB, row 12 writes the first correct unflagged frame within 4,096
symbols in 362 trials and after 6,000 symbols in 4, against 202 and 75 with row 1. Without the frequency hold it passes 294, 52, 56 and 9 trials
of ``make chain-sweep``. On seeds 1 to 12 of the frequency step (84 trials) it passes 18 with the hold and 27
without, and on ``top_oqpsk_quarter_827`` (seeds 41 to 100, 21 start beats, 1,260 trials) 1,259 against
1,230 with row 1. On ``top_oqpsk_quarter_return`` (seeds 55 to 70, 336 trials) it passes 4 against 26 with
row 1. All but one of its failures there lack the SLIP flag of both steps with correct data, because the
loops ride through the two steps, and one trial wrote an unflagged frame with a wrong bit, against four
such trials with row 1. With row 12 and the SNR estimate on the real axis, the system run
``oqpsk_acquire_45`` writes its first correct unflagged frame, frame 3, 3,217 symbols after START.

SNR estimate on QPSK and OQPSK
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The unique-word and pilot symbols are BPSK on the I rail, and the estimator projects them onto the real axis
for every modulation (Frame stage, Estimators). The ``snr_*`` runs of ``dv/unit/frame`` check the estimate
against the stimulus of the unit testbench, whose symbols carry Gaussian noise of a known variance, with a
unique word of 64 symbols, a payload of 1,024 and pilot blocks of 16 every 256 symbols. Each run requires the
status SNR of jobs 12 to 31 to lie within 1 dB of the Es/N0 of the stimulus and the NOISE_VAR of every record
sent in those jobs within 1 dB of sigma^2 / 1024. The LLR scale is formed from the same A and N2 (Frame stage,
Per-job computation), so it follows the noise variance as closely as NOISE_VAR does.

.. list-table:: SNR estimate against the stimulus, ``dv/unit/frame``
   :header-rows: 1
   :widths: 28 24 24 24

   * - run
     - modulation and Es/N0
     - largest SNR error
     - largest NOISE_VAR error
   * - ``snr_qpsk``
     - QPSK, 20 dB
     - 0.66 dB
     - 0.46 dB
   * - ``snr_qpsk_10db``
     - QPSK, 10 dB
     - 0.39 dB
     - 0.20 dB
   * - ``snr_oqpsk``
     - OQPSK, 16 dB
     - 0.37 dB
     - 0.18 dB
   * - ``snr_oqpsk_10db``
     - OQPSK, 10 dB
     - 0.39 dB
     - 0.20 dB
   * - ``snr_8psk``
     - 8PSK, 20 dB
     - 0.32 dB
     - 0.15 dB
   * - ``snr_8psk_12db``
     - 8PSK, 12 dB
     - 0.51 dB
     - 0.39 dB

In the C model of the chain (``dv/top/load/nzc_chain.c``, start beat 1,900) the status SNR of a locked
carrier settles at 19.3 to 19.7 dB on ``top_drop_fade`` seed 44 (QPSK at 20 dB) and at 19.2 to 19.5 dB on
``top_oqpsk_fade`` seed 28 (OQPSK at 20 dB), in line with a chain loss of less than 1 dB. The echo carrier of
``top_eq_echo`` seed 71 (QPSK at 16 dB, echoes at -6 dB) reads 11.5 to 12.0 dB after equalization.

With the recommended LOCK_SNR (Symbol engine, Loop settings), 12 dB on OQPSK, and 14 dB on the cases that set
their own, the sweeps of ``make chain-sweep`` with the frequency hold and two further cases at the start beats
1,900 to 2,020 in steps of 20 passed as below. ``top_oqpsk_quarter_back`` and ``top_oqpsk_quarter_twice`` ran
at steps of 6.

.. list-table:: Chain sweeps with the recommended LOCK_SNR
   :header-rows: 1
   :widths: 52 16 32

   * - stimuli
     - checks
     - passed
   * - ``top_oqpsk_quarter_back`` seeds 61 to 71, ``top_oqpsk_quarter_twice`` seeds 61 to 63
     - quarter-step
     - 294 of 294
   * - ``top_oqpsk_fade`` seeds 28 to 35
     - fade
     - 52 of 56
   * - ``top_oqpsk_fade_long`` seeds 28 to 35
     - fade
     - 56 of 56
   * - ``top_qpsk_fade``, ``top_8psk_fade`` and ``top_8psk_fade_block``, seeds 28 to 35, each also long
     - fade
     - 56 of 56 each
   * - ``top_qpsk_freq_step`` and ``top_8psk_freq_step`` seeds 1 to 4
     - quarter-step
     - 28 of 28 each
   * - ``top_oqpsk_freq_step`` seeds 1 to 4
     - quarter-step
     - 8 of 28
   * - ``top_eq_echo`` seeds 71 to 74, carrier 0
     - quarter-step
     - 28 of 28
   * - ``top_drop_fade`` seeds 44 to 47
     - quarter-step
     - 28 of 28

Built without the hold (``--hold-jobs 0``) the OQPSK rows passed 294 of 294, 52 and 56 of 56 and 9 of 28.
With LOCK_SNR at 10 dB the last two rows pass 2 and 0 of 28, because the echo carrier then counts as locked and
writes frames with one wrong bit unflagged, and the job after the fade of ``top_drop_fade`` reads 13.0 dB,
so its frame with 13 to 16 wrong bits is written unflagged. The estimate is smoothed over about four jobs
and is not restarted when frame sync is lost, so after acquisition it climbs from the level of the jobs
before lock by about 1 dB a job. On ``top_oqpsk_fade`` (OQPSK at 20 dB) it reached 12 dB 3 jobs after the
first frame lock with seed 30, and 11 jobs after it with seed 28, whose estimate stayed near 4 dB for four
jobs after the lock.

Two steps in one slip window
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In oqpsk_quarter_return both steps lie in slip window 0 of job 23, 3 and 63 symbols into it, with no
unique-word or pilot symbol after the first step in that window. The C model, run by hand with the slip
windows printed, moved the loop phase by at most 22 degrees and back, below both thresholds of the slip
detector. The quarter turn of nzc_carrier (Carrier stage, Quarter turns) sees the rails crossed in the
window after the first step and reports the slip, so the run passes.

Frames after an OQPSK quarter step
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After a 90-degree step of a locked OQPSK carrier whose timing stays, the rails sit at each other's
instants. Before the quarter turn of nzc_carrier (Carrier stage, Quarter turns) the loops wandered there:
the binary phase detector sat at its unstable point, the checks of nzc_frame saw transition samples only and
often found a rail swap that the timing had not made, and the PLL's integral term moved nu by 0.1% to 0.3%
of the symbol rate, so the frames after the step's frame were lost as well. Two faults of nzc_frame added
to it: a word missed at its place and one symbol late opened its FLYWHEEL frame one symbol late, and the
check symbol of a word found one symbol early, its frame's first payload symbol, kept the rotation from
before the check (Frame stage, OQPSK).

The quarter turn was chosen on the C model of the chain (``scripts/nzc_chain_sweep.py``, start beats 1,900
to 2,020 in steps of 20) with variants of the model run outside the repository, and the rule of the
specification was then measured with the model of the repository. Each cell gives the trials that pass the
quarter-step checks of Frequency hold below (four error-free frames, frame lock held, every step flagged
SLIP, at most one frame lost or wrong per step and no unflagged frame with wrong data), or for the fades
the fade checks.

.. list-table:: Quarter steps in the C model of the chain
   :header-rows: 1
   :widths: 46 18 18

   * - stimuli
     - before the turn
     - with the turn
   * - ``top_oqpsk_quarter_827`` seeds 41 to 60
     - 0 of 140
     - 140 of 140
   * - ``top_oqpsk_quarter_word`` seeds 41 to 50
     - 19 of 70
     - 70 of 70
   * - ``top_oqpsk_quarter_572`` seeds 61 to 70
     - 19 of 70
     - 70 of 70
   * - ``top_oqpsk_quarter_back`` seeds 61 to 71
     - 11 of 77
     - 67 of 77
   * - ``top_oqpsk_quarter_twice`` seeds 61 to 63
     - 3 of 21
     - 21 of 21
   * - ``top_oqpsk_quarter_return`` seeds 61 to 63
     - 0 of 21
     - 18 of 21
   * - ``top_oqpsk_quarter_split`` seeds 61 to 63
     - 4 of 21
     - 21 of 21
   * - ``top_oqpsk_steps`` seeds 61 to 66 (90, 180, -90, 90 and 180 degrees)
     - 4 of 42
     - 34 of 42
   * - ``top_oqpsk_1pct`` seeds 24 to 29 (no step)
     - 42 of 42
     - 42 of 42
   * - ``top_oqpsk_freq_step`` seeds 1 to 4 (0.2% at 20 dB)
     - 8 of 28
     - 25 of 28
   * - ``top_oqpsk_fade`` and ``top_oqpsk_fade_long`` seeds 28 to 35, fade checks
     - 52 and 56 of 56
     - 55 and 56 of 56

Variants that were measured and left out, on the rows of ``top_oqpsk_quarter_back`` to ``top_oqpsk_steps``
and ``top_oqpsk_split`` (182 trials) unless a row says otherwise:

.. list-table:: Variants of the quarter turn, C model of the chain
   :header-rows: 1
   :widths: 70 30

   * - variant
     - trials that pass
   * - windows of 8 symbol centres (with ``top_oqpsk_1pct``, 224 trials)
     - 124 of 224 (39 of 42 without a step)
   * - no block, no turn in the window after a turn, landing 22 positions after the window's last centre
     - 154 of 182
   * - the same, landing 2, 11 and 17 positions after it
     - 165, 162 and 167 of 182
   * - at most one turn in a job, in place of the block
     - 156 of 182, ``top_oqpsk_freq_step`` 5 of 28
   * - at most one turn in a job and none in the job after one with a turn, in place of the block
     - 154 of 182, ``top_oqpsk_freq_step`` 14 of 28
   * - the lock score at 255 at the start of the window before, as a further condition
     - 82 of 182 (20 of 77 of ``top_oqpsk_quarter_back``), because the score stays below 255 for up
       to 128 symbols after each unique word
   * - the rule, with a quarter rotation found after a turn taken as a rail swap
     - 160 of 182 (all 280 trials of the first three rows: 270)
   * - the rule
     - 161 of 182 (all 280 trials of the first three rows: 280)
   * - the sign of the rail metric alone, without the margin and the level
     - ``top_oqpsk_acquire_45`` seed 27: frame 3 flagged ACQUIRE after a turn of a loop still pulling in;
       through nzc_top ``system:oqpsk_acquire_45`` and ``oqpsk_fade`` failed their limits of 4,096
       symbols

A landing earlier than 22 positions needs the decision before stage 19 of nzc_carrier, where the lock
flag and the hold of the window's last centre are not yet known. Of the 462 quarter-step trials of the first
table, 21 fail with the rule. 16 lose or damage a second frame after a step. They were not traced one by
one, and design review Q1 shows one way that is left, a check that finds the quarter rotation before the
turn is decided and toggles the rail swap, which the turn then corrects a second time. A variant of the
model that also took such a rotation as a plain quarter turn, when the rail metric of the check's known
symbols showed the rails crossed, passed 449 of the 462 trials. It was not taken, because it needs a sum
over the known symbols and a delayed flag to keep the model and the RTL in step. 5 trials (one of
``top_oqpsk_quarter_return`` seed 63, four of ``top_oqpsk_steps``) write one unflagged frame with 1 or 2
wrong bits of 2,048 one to five frames after a step, and ``top_oqpsk_quarter_return`` seed 63 at beat 1,980
does so without the turn as well. These single bits are not traced.

Through nzc_top, ``dv/top/system:oqpsk_quarter_827``, ``oqpsk_quarter_back_2``, ``oqpsk_quarter_back_3``,
``oqpsk_quarter_twice_1`` and ``oqpsk_quarter_return`` (``make test``) and the quarter-step runs of the
runs_long files pass, except ``dv/top/no_eq:oqpsk_quarter_twice_3`` (Known failing runs).

Frequency hold
~~~~~~~~~~~~~~

The frequency hold of nzc_carrier (Carrier stage, Frequency hold) keeps the FLL from reading a false
frequency after a 90-degree step of an OQPSK carrier. The tables of this section were measured before the
quarter turn (Frames after an OQPSK quarter step) and before the quarter-step check counted frames written
with wrong bits as lost. With both, ``make chain-sweep`` passed 264 of the 294 trials of the first
quarter-step row with the hold and 40 without it, 447 and 446 of the 448 fade trials, and 81 and 65 of the
84 frequency-step trials (OQPSK 25 and 9 of 28). Four earlier rules each broke another run and were
left out: the FLL stopped at timing lock, the FLL kept off from a lock until timing lock is lost, the
frequency detector taken from the realigned symbol, and the FLL stopped after a slip that the slip
detector finds. The hold was measured on the C model of the whole
chain of the default build (ingest to nzc_frame, with the equalizer and OQPSK) by ``make chain-sweep``,
outside CI. Its program ``dv/top/load/nzc_chain.c`` runs carrier 0 of a stimulus from a given start beat to
the end, grants every job as soon as the buffer offers it, passes the engine entries through the DMA model
and writes the ring and the job statuses. ``scripts/nzc_chain_sweep.py`` generates the seeds, runs the
start beats in up to four processes and applies ``dv/gen/nzc_frames.py`` and ``dv/gen/nzc_events.py``
with the limits of the system runs, and with ``--hold-jobs 0`` it builds the model without the hold. The
quarter-step trials start at stream beats 1,900 to 2,020 in steps of 6, the others at 1,900 to 2,020 in
steps of 20. The long fades (``top_*_fade_long``) lengthen the loss of signal from 1,500 to 5,000 symbols,
so the flywheel runs out after three missed unique words. The frequency steps (``top_*_freq_step``) change
the carrier frequency at symbol 6,000, 320 symbols into frame 5.

The quarter-step checks require four error-free frames, frame lock held from its first status on, every
phase step flagged SLIP with its interrupt, no unflagged frame with wrong data and the frame limits of
Channel events. The fade checks require two error-free frames, loss of signal reported within 512 symbols
and never on the air, timing unlock reported and flagged, frame lock or an error-free frame within 4,096
symbols of the return, and no unflagged frame with wrong data. The column of the hold without the count
was measured by the same program on a build of the model with the rule as it stood before the count,
which held every modulation.

.. list-table::
   :header-rows: 1
   :widths: 32 12 14 14 14 14

   * - stimuli
     - checks
     - without the hold
     - hold without the count
     - count of three jobs
     - count of two jobs
   * - ``top_oqpsk_quarter_back`` seeds 61 to 71, ``top_oqpsk_quarter_twice`` seeds 61 to 63
     - quarter-step
     - 247 of 294
     - 277 of 294
     - 271 of 294
     - 277 of 294
   * - ``top_oqpsk_quarter_back`` seeds 72 to 81, ``top_oqpsk_quarter_twice`` seeds 64 to 67
     - quarter-step
     - 233 of 294
     - 273 of 294
     - 267 of 294
     - 263 of 294
   * - ``top_oqpsk_fade`` seeds 28 to 35
     - fade
     - 39 of 56
     - 48 of 56
     - 48 of 56
     - 44 of 56
   * - ``top_oqpsk_fade_long`` seeds 28 to 35
     - fade
     - 26 of 56
     - 40 of 56
     - 40 of 56
     - 38 of 56
   * - ``top_qpsk_fade``, ``top_8psk_fade`` and ``top_8psk_fade_block``, seeds 28 to 35, each also long
     - fade
     - 56 of 56 each
     - 56 of 56 each
     - 56 of 56 each
     - 56 of 56 each
   * - ``top_qpsk_freq_step`` seeds 1 to 4, 0.5% of the symbol rate at 20 dB
     - quarter-step
     - 28 of 28
     - 0 of 28
     - 28 of 28
     - 28 of 28
   * - ``top_8psk_freq_step`` seeds 1 to 4, 0.3% at 24 dB
     - quarter-step
     - 28 of 28
     - 0 of 28
     - 28 of 28
     - 28 of 28
   * - ``top_oqpsk_freq_step`` seeds 1 to 4, 0.2% at 20 dB
     - quarter-step
     - 0 of 28
     - 3 of 28
     - 3 of 28
     - 9 of 28

The column of the count of two jobs, the present rule, was measured with the recommended loop setting
(Loop settings, Symbol engine) by ``scripts/nzc_chain_sweep.py`` with two processes, and the other columns
with the earlier one (the FLL on QPSK, timing KI 8, KP_TRACK 1 and KI_TRACK 0). ``top_8psk_fade`` keeps the
FLL in its case in every column.

``make acquisition`` locked 98 of 100 trials with the count of three jobs, as before; its QPSK carrier
never holds. The rule ends the hold after two jobs, because that gives the quarter-step trials what three
give and shortens the cost of a real frequency step, and because with three jobs the engine-level run
``dv/top/engine_model:oqpsk_quarter_twice_3`` returned to the search once after frame lock. In every QPSK and 8PSK frequency
step trial only frame 5 was lost or had wrong data. The OQPSK frequency step fails with and without the
hold. With the count of three jobs, 25 of its 28 trials lost or damaged 2 to 8 frames, and without the hold every trial
did. The OQPSK loops at 20 dB do not follow a frequency step of 0.2% within one frame, and the cause has not
been traced. The hold does not fix it, and that stimulus is not part of the suite.

In the first quarter-step row, 2 trials with the count (``top_oqpsk_quarter_back`` seed 64 at beat 1,924
and seed 66 at beat 2,002) wrote one unflagged frame with 7 and 1 wrong bits of 2,048, as with the hold
before the count, and none did without the hold. In the second row, 2 trials did with the count and 2
without it. One of them (seed 75 at beat 1,978) is the same in both, in frame 4 before the first step.
``top_oqpsk_quarter_twice`` seed 66 repeats the first 12,000 symbols of ``top_oqpsk_quarter_back`` seed 66.
That leaves 3 events against 2 in 588 trials, which does not show that the rule causes them. With the
count of two jobs, 4 trials of the two rows wrote one unflagged frame with 1 to 7 wrong bits.

The rules below were tried on the same program and left out. Against 277 for the hold without the count
on the first quarter-step row, clearing held and framed at a loss of timing lock passed 269 trials,
clearing them in every job without timing lock 270, clearing held at every symbol centre without timing
lock 258, and stopping the PLL's integral term as well while held and unlocked 184. The count was tried as
follows.

.. list-table::
   :header-rows: 1
   :widths: 40 18 20 22

   * - count
     - first quarter-step row
     - OQPSK fade and long fade
     - QPSK frequency step, count in every modulation
   * - 1 job, jobs flagged LOS counted
     - 263 of 294
     - not run
     - not run
   * - 2 jobs, jobs flagged LOS counted
     - 271 of 294
     - 38 and 32 of 56
     - 2 of 28
   * - 3 jobs, jobs flagged LOS counted
     - 271 of 294
     - 43 and 36 of 56
     - 0 of 28
   * - 4 jobs, jobs flagged LOS counted
     - 271 of 294
     - 40 and 36 of 56
     - 0 of 28
   * - 3 jobs, jobs flagged LOS not counted
     - 271 of 294
     - 48 and 40 of 56
     - 28 of 28 with the hold on OQPSK only
   * - 2 jobs, jobs flagged LOS not counted (the rule)
     - 271 of 294
     - 50 and 39 of 56
     - 28 of 28 with the hold on OQPSK only
   * - at the ends of the 64-symbol windows of the drop metric, 2, 3, 4, 6, 8 and 12 windows
     - 256, 268, 262, 266, 272 and 279 of 294
     - not run
     - 28, 24, 13, 11, 0 and 0 of 28

A count short enough for a QPSK frequency step gives up most of the quarter-step gain, so the hold is kept
for OQPSK alone, where a frequency step fails with or without the hold.

New carrier below the AGC target
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The coarse steps of the AGC (Symbol engine, AGC) were chosen on the program of ``make acquisition``, built
once with the equalizer and OQPSK and once without them as the lean build is, over 1,400 trials of each
case (seeds 1 to 200, START at the seven beats 1,900 to 2,020 in steps of 20). A variant of the program
replaced AGC_INIT_GAIN, BLK_MIN or KB in each trial's configuration where a row says so, and the C model
was built with the rule of the row. Each cell gives the trials without frame lock within 4,096 symbols.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - AGC rule and settings
     - top_acquire
     - top_acquire, lean
     - top_acquire_low
     - top_acquire_low, lean
   * - steps of 1/16 only (the earlier rule)
     - 54
     - 43
     - 197
     - 124
   * - earlier rule, restart of the block estimate taken out
     - 54
     - 43
     - 197
     - 124
   * - earlier rule, AGC_INIT_GAIN 4.0
     - not run
     - not run
     - 59
     - 43
   * - earlier rule, AGC_INIT_GAIN from the level (2.15 and 6.4)
     - 46
     - 41
     - 53
     - 36
   * - coarse steps in a job from AGC_INIT_GAIN (the rule)
     - 51
     - 40
     - 49
     - 47
   * - coarse steps in every job
     - 51
     - 40
     - 49
     - 47
   * - the rule, restart taken out
     - 51
     - 40
     - 49
     - 47
   * - the rule, BLK_MIN 64, 96
     - 56, 74
     - not run
     - 59, 91
     - not run
   * - the rule, KB 2
     - 74
     - not run
     - 66
     - not run

With the earlier rule the AGC of the weaker carrier reached its gain of about 6.4 in the fourth job, and
with AGC_INIT_GAIN at that gain the misses of top_acquire_low fell to the level of top_acquire. Rows that
give the same figure in a column missed the same trials. Taking out the restart changes no trial,
because every trial whose estimate restarted within the limit (65 and 43 of top_acquire_low with the
earlier rule, 32 and 33 with the rule) missed without the restart too. Setting AGC_INIT_GAIN from the level
does about as well as the coarse steps, but software can read TUNER_POWER only after START, when the
carrier's first job is already on its way, so the rule would need a second start or a level known in
advance. The coarse steps need neither and serve a carrier above the target as well: with the tuner gain
shift at 3, which puts top_acquire about 18 dB above the level of a gain of 1.0 (TUNER_POWER about
14,000), seeds 1 to 100 at beat 1,908 locked 91 trials with the earlier rule and 98 with the rule. Higher
BLK_MIN and KB 2 slow the gears more than they save.

Per set of 100 trials (seeds 1 to 100 and 101 to 200 at each beat) the rule locked 92 to 99 of
top_acquire and 94 to 99 of top_acquire_low on the default build, and 93 to 99 of each on the lean build.
With the earlier rule the figures were 92 to 98, 82 to 90, 94 to 99 and 85 to 97. Of the 14 sets of each
case the rule leaves 3 of top_acquire and 2 of top_acquire_low below 95 on the default build, where the
earlier rule left 2 of top_acquire and all 14 of top_acquire_low. Most of those misses are the false
frequencies of the short lags (Carrier stage, Loop settings).

These sweeps fed stream beat 0 to the ingest, which the top-level testbench loses. The DC loop of the
ingest sums groups of four beats counted from the first beat it takes, so that beat moves every group and
changes most buffered samples by a few LSB, and 18 of the 200 trials of ``make acquisition`` then reach
frame lock in another job. With the beat dropped, the rule on the default build misses 57 trials of
top_acquire and 62 of top_acquire_low over the same 1,400 trials, and locks 93 to 99 of every set of 100,
with 4 sets of each case below 95. The other cells were not measured again.

Sweeps of the default build
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The sweeps below ran the top-level testbench of the default build through nzc_top, outside the suite, with
``python3 scripts/nzc_sim.py`` on a runs file in the run's folder. Each line is the line of the named run
with its stimulus seed and the listed plusargs changed. Unless a row says otherwise, the checks are those of
the run, model comparison included.

.. list-table::
   :header-rows: 1
   :widths: 22 46 32

   * - runs
     - stimulus
     - result
   * - faults:overflow_held, 40 runs
     - seeds 1 to 40, WREADY held low for 30,123 to 38,700 cycles from cycles 40,373 to 59,260 (20 runs,
       about 1,000 apart), 44,176 to 44,977 and 54,400 to 55,201 (10 runs each, steps of 89)
     - 40 pass. Every QPSK carrier overflowed once. 26 drops met a held frame, whose record carried DISC,
       UNCHECKED and OVERFLOW, and 94 an open one (DISC, TRUNCATED and OVERFLOW)
   * - faults:gap_held, 20 runs
     - seeds 41 to 60, one gap of 4 to 8 beats at cycles 50,617 to 86,170 (10 runs) or within 300 cycles of
       52,376, 62,600, 72,824 and 83,048 (10 runs)
     - 20 pass. 16 gaps met a held frame (DISC and UNCHECKED) and 44 an open one (DISC and TRUNCATED)
   * - faults, AWREADY stalls, 8 runs
     - the case of overflow_held with ``+aw_stall`` (periodic stalls from cycle 0, so each carrier drops
       jobs during acquisition and again at the stall period)
     - Every one of the 45 records sent after dropped jobs carried DISC and OVERFLOW. 3 runs fail
       ``frames`` because two drops leave 2 error-free frames where 3 are required, one of them also
       ``dma`` because its stimulus ends inside a stall
   * - equalizer:gap_centre, 40 runs
     - seeds 1 to 40, gaps at cycles 9,000 to 10,500 and 22,000 to 25,000 while the carriers acquire, each
       length of 1 to 8 beats five times on each gap
     - 40 pass
   * - equalizer:gap_centre with a third carrier, 10 runs
     - top_qpsk_gap_centre3.json (a QPSK carrier at 25 Msym/s beside the two), seeds 41 to 50, gaps as
       above, 70,000 and 90,000 beats
     - At 70,000 beats 3 fail ``frames.count`` on the third carrier, whose only frame after the second gap
       is opened in SEARCH and flagged ACQUIRE. At 90,000 beats all 10 pass
       (``equalizer:gap_centre_three`` in runs_long is seed 45)
   * - equalizer:gap_centre after lock, 10 runs
     - seeds 51 to 60, 90,000 beats, gaps of 1 to 8 beats at cycles 39,000 to 41,000 and 54,000 to 56,000
     - 10 pass. Over the gap sweeps 331 stamps were checked, all within the bounds, and no frame was flagged
       EQ_RESET
   * - system, four OQPSK carriers, 40 runs
     - top_oqpsk_four.json (50, 45, 40 and 50 Msym/s, 24 dB, offsets drawn within 1%), seeds 1 to 40,
       four error-free frames required on every carrier
     - 40 pass, every carrier with at least 8 error-free frames. The first correct unflagged frame of 26
       of the 160 carriers began later than 4,096 symbols after START, at most about 6,300
       (``system:oqpsk_four`` in runs_long is seed 32)
   * - system, -90 degrees at symbol 7 of a unique word, 20 runs
     - top_oqpsk_quarter_word.json, seeds 41 to 60, checks of oqpsk_quarter_827
     - With the phase-step count of Channel events, 1 passes. In 19 the frame after the step's frame also
       carries wrong bits, flagged, and seeds 42 and 50 lose frame lock and 4 frames
       (``system:oqpsk_quarter_word`` in runs_long is seed 41)
   * - system, +90 degrees at payload symbol 572 of the second frame after lock, 10 runs
     - top_oqpsk_quarter_572.json, seeds 61 to 70, checks of oqpsk_quarter_827
     - With the phase-step count, 3 pass. 7 lose 2 to 4 frames to wrong bits, all flagged
       (``system:oqpsk_quarter_572`` in runs_long is seed 65)

The two OQPSK step sweeps were run before the phase-step count was added, and that count was then applied
by dv/gen/nzc_events.py to their ring images. Under the earlier checks 28 of the 30 passed.

Continuous integration
----------------------

``bash .ci/run`` installs the Debian and Python packages it uses, checks that the EDA tools of the machine
are on the path, and runs ``make lint``, ``make test`` (built with coverage), ``make coverage``,
``make elab``, ``make formal`` and ``make mutants`` with the job count set to the core count (``nproc``).
Each target writes one verdict line per check to ``build/results/<target>.txt`` (PASS, FAIL, or KNOWN for a
listed run that fails exactly its listed checks, see Known failing runs), and the script ends with the line ``N passed, N failed``. A
check that cannot run counts as failed: a missing tool or file, a build error, a run without exactly one
``NZC_RESULT`` line, a crash, a wall-clock time-out and an undecided proof.

CI must finish within 60 minutes on a machine of two cores and aims at 30. ``scripts/nzc_sim.py`` builds
each testbench once per set of sources and build options, so folders whose expanded ``sim.f`` lists the
same files share one build, which the timing table shows as one row naming every folder. The folders
dv/top/system, faults, reconfig, load, load_long and equalizer read the default build and share one build.
The runner keeps one worker per job, gives each testbench build the cores left over by the other workers (one compiler job
each when ``JOBS`` equals the core count), builds the top-level testbenches first and schedules single runs
rather than folders, longest first by the last timing table. It writes the wall-clock and processor time of
every build and run to ``build/results/test_timing.tsv``. ``make lint`` and ``make elab`` check up to
``JOBS`` builds at a time, and .ci/run prints the wall-clock and processor time of every target.

dv/top/engine_model and dv/top/engine_model_eq share one build of the engine testbench with the equalizer
(NZC_HAS_EQ=1 in both ``tb_engine_model`` and the ``nzc_top`` of its ``+top`` mode). The runs of
engine_model pass ``+eq_off``, which clears CMA_EN, DD_EN and DIV_EN in the configuration that the model
writes, so the taps stay at the centre tap and the stage only delays the stream by NZC_EQ_CENTRE samples.
The model applies the same delay, and TS_OFFSET allows for it. ``oqpsk_quarter_back_2`` runs in the shared
build and, under ``make test-long``, in dv/top/engine_model_no_eq, the build without the equalizer. The shared build takes 261 s
of processor time, against 524 s for two builds.

Build options
~~~~~~~~~~~~~

Two files in a test folder change its build. A file named ``nocoverage`` builds the folder without
coverage under ``make test COVERAGE=1``, and a file named ``optimization`` builds it at the C++ level named
by its first word (O0, O1 or O2) unless ``nzc_sim.py --opt`` sets one level for every build, as
``make mutants`` does. Without the file, a top-level folder is built at ``-O1`` and a unit folder at
``-O2``.

The top-level testbenches are built at ``-O1`` because their builds are the largest part of ``make test``
and their runs are not slower for it. Built with coverage, the default build's top-level testbench took
398 s of processor time to build at ``-O1`` and 640 s at ``-O2``, and its qpsk_two run took 240 s and 269 s. These builds were
started at a load average of 13 to 18 on the 8-core machine, two compiler jobs each.

Lines and branches are counted over the unit folders, and the cover points over the unit folders and every
top-level folder without a ``nocoverage`` file. ``make test`` passes ``--cover-points-only dv/top``, so
under ``COVERAGE=1`` the top-level testbenches are built with ``--coverage-user`` alone. Line coverage made
the top-level runs about a sixth slower without making the builds dearer. ctx_sbe on the default build's
testbench took 174 s of processor time with line and cover-point coverage and 149 s with cover points alone
(both at ``-O2``, run side by side), and the two builds took 640 s and 657 s. The unit folders alone reach
the line and branch figures of Coverage, so the top-level runs are not needed for the 90% target. Two files are not counted as a result, nzc_top.sv and nzc_rst_sync.sv, which
no unit folder builds and which hold one line point between them. The buffer points ``record_reused`` and
``seq_wrap`` and the bus point ``error_decerr`` are hit only at the top level.

dv/top/no_eq, no_oqpsk, engine_model and engine_model_eq hold a ``nocoverage`` file. dv/top/lean counts its
cover points, because it is the only build in CI that elaborates the NZC_HAS_EQ=0 and NZC_HAS_OQPSK=0
arms. Their RTL is reached by the counted folders, and their builds are the largest that coverage does not need. dv/top/lean took 316 s
of processor time to build without coverage and 542 s with it (two builds started together, two compiler
jobs each, at a load average of 8 to 21).

The unit folders whose runs took at most 3 s of processor time at ``-O2`` in the timing table hold an
``optimization`` file that names O0: carrier, ctx, dma, eq, fifo, frame, ingest, mf, ram, regs, secded and
timing. With coverage, dv/unit/regs took 43 s to build and 6 s to run at ``-O0`` against 92 s and 1 s at
``-O2`` (two builds started together, one compiler job each). A folder whose runs grow past a few seconds
should lose its ``optimization`` file.

Long runs
~~~~~~~~~

Runs that repeat a case on another seed, in another build or over a longer window are listed in a
folder's ``runs_long`` file and run by ``make test-long``, outside CI, and stay in the suite. They pass,
except the OQPSK quarter-step runs that dv/known_issues.txt lists. Every requirement that the suite measures keeps at least one run in CI.

.. list-table::
   :header-rows: 1
   :widths: 34 48 18

   * - run
     - repeats
     - processor time
   * - dv/unit/buf:disc_b, disc_c
     - ``disc`` on stimulus seeds 11 and 12
     - 
   * - dv/unit/fifo:phases_b
     - ``phases_a`` with 3,000-cycle phases on another initial state
     - 
   * - dv/unit/ram:patterns_b
     - ``patterns_a`` on another initial state
     - 
   * - dv/unit/secded:patterns_seed7
     - ``patterns_seed1`` on seed 7
     - 
   * - dv/top/system:qpsk_single
     - ``qpsk_single_bus`` without the bus stalls
     - 58 s
   * - dv/top/system:start_after_reset
     - ``qpsk_two`` on another stimulus seed and another random initial state
     - 172 s
   * - dv/top/faults:mix16
     - the sixteen carriers without a fault, run with every checker by the fault and reconfiguration runs
       and at full load by dv/top/load:mix
     - 168 s
   * - dv/top/reconfig:add_retune
     - ``add_retune_remove`` without the STOP, on a third seed
     - 198 s
   * - dv/top/load:acquire_2 to acquire_5
     - ``acquire_1`` on stimulus seeds 2 to 5
     - 61 s
   * - dv/top/system:oqpsk_steps_2, oqpsk_steps_3
     - ``oqpsk_steps_1`` on stimulus seeds 26 and 27
     - 142 s
   * - dv/top/system:oqpsk_quarter_twice_2, oqpsk_quarter_twice_3
     - ``oqpsk_quarter_twice_1`` on stimulus seeds 62 and 63. CI runs seed 63 in ``oqpsk_quarter_back_3``
     - 64 s
   * - dv/top/no_eq and dv/top/no_oqpsk: commands, qpsk_two, ctx_sbe, bus_error_a, own_job
     - the use case 5 subset of dv/top/lean in the builds without the equalizer and without OQPSK
     - 345 s on dv/top/no_eq and 326 s on dv/top/no_oqpsk
   * - dv/top/engine_model_eq:top_qpsk_two_eq
     - ``engine_model:top_qpsk_two`` with the equalizer adapting
     - 64 s
   * - dv/top/engine_model_no_eq:oqpsk_quarter_back_2
     - ``engine_model:oqpsk_quarter_back_1`` and ``_3`` on seed 32, in the build without the equalizer
     - 11 s
   * - dv/top/system:oqpsk_four
     - four OQPSK carriers of 50, 45, 40 and 50 Msym/s at 24 dB started together (Sweeps of the default
       build), stimulus seed 32
     - 
   * - dv/top/system:oqpsk_quarter_word, oqpsk_quarter_572
     - a -90-degree step at symbol 7 of a unique word (seed 41) and a +90-degree step at payload symbol 572
       of the second frame after lock (seed 65), with the checks of ``oqpsk_quarter_827``. Both pass, with
       only the step's frame carrying wrong bits (512 and 17 of 2,048), flagged
     - 
   * - dv/top/equalizer:gap_centre_three
     - ``gap_centre`` with a third carrier, QPSK at 25 Msym/s, over 90,000 beats on stimulus seed 45
     - 
   * - dv/top/system:qpsk_two, oqpsk_1pct, oqpsk_quarter_back_1
     - end-to-end QPSK and OQPSK traffic, which every fault, reconfiguration and load run carries in CI
       (``dv/top/lean:qpsk_two`` runs the same case), and the quarter-step case of ``oqpsk_quarter_back_2``
       on another seed
     - 127 s, 70 s and 46 s
   * - dv/top/faults:ctx_reset_load, bus_error_b
     - a double-bit error in TIMING state (``ctx_dbe_state``) compared with a run of the faulted carrier
       alone, and ``bus_error_a`` with the two error responses swapped between LLR and record bursts
     - 433 s and 107 s
   * - dv/top/reconfig:add_retune_remove_idle
     - ``add_retune_remove`` with the STOP between two jobs of the carrier (review case R3, also covered
       by dv/unit/regs:restart)
     - 161 s
   * - dv/top/load:los_slow, drop_fade
     - loss of signal at 250 ksym/s, which ``los_neighbours`` reports at the same rate between two stronger
       neighbours, and the drop metric over a fade, which ``drop_step`` requires
     - 128 s and 53 s
   * - dv/top/engine_model:top_qpsk_two, top_mixed, top_block_qpsk
     - top-level runs of the engine testbench, whose cases the default-build folders run through the
       top-level testbench
     - 65 s, 34 s and 62 s
   * - dv/top/engine_model:mixed_one_engine, limits_one_engine, block_one_engine,
       oqpsk_quarter_twice_1, oqpsk_quarter_twice_2, oqpsk_quarter_back_2, oqpsk_quarter_back_3
     - ``mixed_8psk_bpsk``, ``limits`` and ``block_qpsk`` on one engine, ``oqpsk_quarter_twice_3`` on
       seeds 34 and 35, and ``oqpsk_quarter_back_1`` on seeds 32 and 33
     - 9.4 s for oqpsk_quarter_back_2 and 3
   * - dv/top/no_eq:oqpsk_quarter_back_3, oqpsk_quarter_twice_3, events, mix
     - the runs of dv/top/system and dv/top/load of those names in the build without the equalizer
     - 
   * - dv/top/equalizer:qpsk_freq_step, 8psk_freq_step
     - seed 1 of the frequency-step cases of ``make chain-sweep`` (Frequency hold) through the top-level
       testbench
     - 42 s and 41 s of wall time

Gate level
~~~~~~~~~~

``dv/top/gate:review`` is ``dv/top/load:review`` on the default build (rtl/nzc.f): the review mix of seven
carriers at 50 Msym/s and nine at 1.111 Msym/s, memory stalls and delayed responses, with every carrier
compared with the C model. The units listed in ``NZC_GATE_COPIES`` (syn/Makefile) are replaced by flat
functional copies of their synthesized netlists (16 carriers), which ``make -C syn gate-copy`` writes with
each cell's function read from the liberty files. The copies come first in dv/top/gate/sim.f, so
Verilator keeps them and drops the RTL modules of the same names. Each copy takes the parameters of its
instance and stops elaboration if one differs from the synthesized value. RTL checkers that bind to
signals inside a copied unit are left out, while the testbench checkers and the port checker of nzc_buf,
which bind to ports, stay in. The testbench's look into the context store (the copy select and the code
words that fault runs flip) is compiled out with ``NZC_GATE_CTX``, and a run that would need it fails.

``make gate`` runs the netlists from X first and then this run, and it fails if either part fails or
cannot run. A copy whose netlist is missing is synthesized first. The build is made as ``make gate``
makes it (``scripts/nzc_sim.py --jobs 1 --make-jobs 2``, ``-O1``), without coverage.

The build was measured with ``/usr/bin/time -v``. Verilator stays resident while the compiler jobs that it starts run, so the memory
of a build is that of Verilator and the compiler jobs together. The machine had 8 cores and 24 GB, and it
ran layouts and syntheses beside the build at a load average of 13 to 17.

.. list-table::
   :header-rows: 1
   :widths: 26 12 18 12 18 14

   * - functional copies
     - cells
     - build, wall-clock (processor)
     - peak memory, Verilator (build)
     - run, wall-clock (processor)
     - result
   * - nzc_ingest, nzc_buf, nzc_sched, nzc_ctx, nzc_regs, nzc_dma
     - 374,149
     - 1,018 s (1,003 s) in Verilator, then 2,153 s to compile with two compiler jobs, 3,171 s in all
     - 10.8 GB (14.0 GB)
     - 596 s (580 s)
     - pass

With nzc_buf added, Verilator wrote the model in 1,018 s and 10.8 GB. The compiler jobs then raised the
build to 14.0 GB, and the build was stopped at that point because the machine had 230 MB left beside the
layouts. The make command that Verilator had started went on after Verilator ended and completed the
compile, and the run was started as scripts/nzc_sim.py starts it. It passed with no assertion and no
watchdog, and every carrier matched the C model (583 grants, 583 jobs, 1,244 bursts and 129,075 ring entries
compared by the port checkers). A build of this set by ``make gate`` therefore needs about 14 GB, which the
machine has only while no layout runs. Verilating and compiling in two steps would bring the peak down to
that of Verilator alone, but nzc_sim.py does not do so.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - unit
     - in dv/top/gate:review
   * - nzc_ingest, nzc_buf, nzc_sched, nzc_ctx, nzc_regs, nzc_dma
     - functional copy of the netlist
   * - nzc_tuner
     - RTL. The build with nzc_buf already needed 14.0 GB, more than the machine had beside the layouts, so
       the copy of nzc_tuner (one module for the sixteen instances) was not added
   * - nzc_engine (both engines)
     - RTL. Its stages add up to about 666,000 cells, more than the six copies together, and would be added
       after nzc_tuner

Mutant builds
~~~~~~~~~~~~~

``make mutants`` builds one testbench per row in the row's own copy of the tree, with one compiler job and
``--stop-on-fail``, so a row that names a folder stops at its first failing run. The unit testbenches build
in about a quarter of the time at ``-O0`` and run 4 to 25 times slower (dv/unit/ctx 33 s against 117 s of
build processor time, dv/unit/sched:overrun 7.5 s against 0.3 s of run time), so a copy is built at
``-O0`` where the row's runs took at most 3 s of processor time in the last timing table, and at ``-O2``
otherwise. A row whose folder holds an ``optimization`` file is built at the level that file names,
because ``make test`` timed its runs at that level. Of the 36 rows, 31 build at ``-O0``. Rows 6, 14 and 22
took 47 s of wall-clock and 79 s of processor time together.

Every row that a run kills names the shortest run that kills it, found by running its whole folder on the
mutant: rows 31 and 32 name dv/unit/eq:cma, where an assertion of the equalizer checker fires, row 33
eq:div_step, row 35 carrier:acq_oqpsk_1pct and row 36 carrier:oqpsk_timing_sat, the only run of its folder
that fails on it. A row with a committed equivalence proof (3, 14, 26 and 34) is decided by its proof
alone and not simulated, because no test can kill an equivalent mutant, and a proof that no longer holds
fails the row. The waived rows (8 and 16) keep their whole folder, because no run kills them.

CI time on two cores
~~~~~~~~~~~~~~~~~~~~

``HOME=$(mktemp -d) taskset -c 6,7 bash .ci/run`` was run on a clean clone of the present design on the
8-core machine, with layouts, syntheses and test runs on the other six cores. It passed 380 checks in 51
minutes, with 5,927 s of processor time in the six targets.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20

   * - target
     - wall-clock time
     - processor time
   * - ``make lint``
     - 28 s
     - 54 s
   * - ``make test``
     - 2,267 s
     - 4,512 s
   * - ``make coverage``
     - 1 s
     - 2 s
   * - ``make elab``
     - 100 s
     - 194 s
   * - ``make formal``
     - 111 s
     - 218 s
   * - ``make mutants``
     - 551 s
     - 947 s

``make test`` ran 321 runs, 319 passed and the 2 known failing runs of CI in Known failing runs reported KNOWN. The top-level testbenches
count cover points only, so line and branch coverage come from the unit testbenches. The engine testbench
is built without coverage.

Coverage
--------

``make test COVERAGE=1`` builds every unit testbench with Verilator line, branch and user coverage
(``--coverage-line --coverage-user``) and every top-level testbench with user coverage alone, except those
of the folders that hold a ``nocoverage`` file (see Build options). Each run writes its own database, so
the test runs and the coverage share one build. .ci/run sets ``COVERAGE=1``. ``make coverage`` merges
the databases with ``verilator_coverage`` into ``build/coverage/merged.dat`` and counts the RTL under rtl/
only, summed over the instances of a module. Verilator places line points in procedural blocks only, so a
continuous assignment carries none. A source line counts as covered when a block that contains it was
entered, and each ``if``, ``else``, ``else if`` and conditional-operator arm is a branch. Lines and branches
are reported per file in ``build/coverage/report.txt`` (misses in ``missed.txt``) and checked in total
against 90% each. Every exclusion is listed with its reason in dv/coverage_exclusions.txt.

Over the unit and top-level runs of ``make test COVERAGE=1``, ``make coverage`` counted 98.5% of the RTL
lines (3,321 of 3,373) and 97.2% of its branches (2,262 of 2,326), and every one of the 44 cover points of
the test plan was hit. dv/top/lean, no_oqpsk, engine_model and engine_model_eq are built without coverage
and do not count.

Formal proofs
-------------

``make formal`` runs every task of every proof in formal/ and passes a task only on a proof or on a bounded
pass at the depth its file states. A BMC or cover task without a depth, a time-out (``FORMAL_TIMEOUT``,
1,800 s per task), an UNKNOWN or an ERROR fails. The tasks were timed on the 8-core machine at a load
average of 10 to 21, one task at a time:

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - task
     - result
     - wall-clock time
   * - nzc_dma_ring
     - proved by k-induction, depth 4
     - 5 s
   * - nzc_dma_ring_cover
     - every cover reached within depth 24
     - 13 s
   * - nzc_frame_prove
     - proved, unbounded (abc pdr)
     - 5 s
   * - nzc_sched_bmc
     - bounded, depth 30
     - 30 s
   * - nzc_sched_own
     - proved by k-induction, depth 3
     - 2 s
   * - nzc_sched_live_bmc
     - bounded, depth 40
     - 72 s
   * - nzc_sched_live_wait
     - proved by k-induction, depth 30
     - 68 s

nzc_frame has no BMC task beside its PDR task, because a BMC of depth 26 proves nothing more and took
551 s of ``make formal JOBS=2`` on a loaded machine, against 26 s for the proof.

Mutants
-------

dv/mutants/table.tsv holds 33 one-line faults with the test that catches each one (a folder, or
``folder:run`` for one run). ``make mutants`` applies each row to a copy of the tree, builds the folder's
testbench once and runs the named test. A row passes when the test fails on it. A row that survives passes
only when it has an equivalence proof ``dv/mutants/m<id>.eqy`` or ``m<id>.sby`` that passes, or a written
waiver, and at most two rows are waived. ``make mutants-formal`` runs the proofs alone.

In ``make mutants`` 27 rows are killed by their tests, row 30 only through the value that Verilator gives
an X read (below). Rows 8 and 16 are waived with the reasons in the table, and rows 3, 14, 26 and 34 are
decided by their equivalence proofs without simulation. There is no row 10, because the line it mutated
is no longer in nzc_regs.sv. Row 25, in nzc_carrier_job.sv, is killed by
dv/unit/carrier:acq_qpsk_1pct. Each killed row names the fastest of the runs that
failed on it.

An equivalence proof is a SymbiYosys file with the placeholders ``@ROOT@`` (the repository) and ``@MUTANT@``
(the mutated source, whose module the runner renames with the suffix ``_mutant``). Where the mutated module
sits inside the unit, a line ``# unit: <file>`` names the file of the module that instantiates it, and
``@MUTANT_UNIT@`` stands for a copy of that file in which the module and that instance carry the suffix.
The proof holds a miter of the unit and its mutated copy (``formal/nzc_<unit>_m<id>_miter.sv``), both from
reset with the same free inputs. Registers that reset does not set start alike in both copies, as two
copies of one netlist would.

eqy does not fit these mutants: it assumes the matched signals equal and starts the registers of the mutated
design from any state, while each of them differs only before the first job load or only while an output is
not valid. A plain miter with ``abc pdr`` reached no result within 1,800 s on nzc_tuner. The proofs are
therefore k-induction (``smtbmc``) strengthened by lemmas in the miter. The lemmas state that every register
outside the fan-out of the mutated register is equal in both copies and bound the difference inside it. The
assertions compare the outputs in that fan-out while their valid signal is high. Where the fan-out is the
whole unit (row 26), every output is compared in every cycle and every register but the mutated one is held
equal. Outputs outside the fan-out are equal by construction, and a signal of the unit that the mutated
register does not reach may be cut free in both copies and assumed equal, which removes its datapath from
the proof. A mutant whose difference reaches a valid output fails the base case or the induction, as seeded
faults in the fan-out showed for rows 3, 14 and 26.

.. list-table::
   :header-rows: 1
   :widths: 8 24 68

   * - row
     - result
     - proof
   * - 3
     - proved, k-induction depth 4
     - ``dv/mutants/m3.sby`` on nzc_tuner. After a flush the mutated ``out_valid_s8`` is set, so the gap
       and overrange flags are reloaded from stale values, but the gain stage holds no valid sample until
       they are reloaded again. Compared: ``tuner_buf_valid`` always, and ``epoch``, ``gap`` and ``ovr``
       of ``tuner_buf_sample`` while it is high.
   * - 14
     - proved, k-induction depth 2
     - ``dv/mutants/m14.sby`` on nzc_mf. The mutated pre-add loads in every run cycle, since a push comes
       only in a run cycle, and the extra values reach only pipeline stages of the filter and of the gain
       stage that hold no valid sample. The inputs of the filter and of the gain stage are cut free. The
       product registers of both (filter products, gain products, squares for the power) are cut free as
       well, and the miter keeps two products equal wherever their operands were equal, so the solver
       never compares two multipliers. Compared: the write port of the gain stage into the lead buffer
       (``write_en``, index, gain and saturation count always, samples while ``write_en`` is high), the
       only way the filter output leaves the unit. ``smtbmc bitwuzla``, about one minute.
   * - 26
     - proved, k-induction depth 1
     - ``dv/mutants/m26.sby`` on nzc_carrier. ``freq_used`` gates the block estimate into the frequency
       integrator, so its fan-out is the whole carrier loop. Before the first job load the configuration
       is the reset one, so the block estimate is off, its pipeline is empty and ``freq_used`` is read by
       nothing. That load clears ``freq_used`` in both copies. The lemmas hold every other register equal
       in both copies and saved state words 0 and 1 equal while their save is pending. The sine tables and
       the arrays are mapped to logic and flops, because a table memory would start from free contents in
       the induction step. Nothing is cut. Compared: every output of nzc_carrier in every cycle.
       ``smtbmc bitwuzla``, about two minutes.

An eqy proof (``m<id>.eqy``) takes the same placeholders and passes when eqy proves every partition.
Mutant 34 extends the tap-energy loop of nzc_eq_filter by one pass, which writes ``energy1_q[11]`` one past
the array, so the write is dropped. ``dv/mutants/m34.eqy`` maps the memories of both versions to flops
before the comparison, because the default memory pass packs the mutant's extra write into wider words
and no register would then match by name. ``make mutants-formal`` proved all 187 partitions equivalent
(in about ten minutes on the loaded machine).

Mutant 30 extends the summing loop of the correlator's stage 4 by one pass, which reads ``part_i_s3[8]``
and ``part_q_s3[8]`` past the packed arrays. The read is X in the language, so the mutant is not
equivalent. Yosys folds a sum with an undefined term to an undefined value, and in its netlist of the
mutant ``ones_i_s4``, ``ones_q_s4`` and the partial counts behind them are gone. Verilator puts a value
drawn from the run's seed in place of the X (``--x-assign unique``), and the seed also draws the run's
stimulus, so whether a run catches the mutant depends on both. ``dv/unit/frame:uw_detect_qpsk`` (seed 1, the seed of every run in the folder) kills it: the saturation
count of nzc_frame was 9,507 against the model's 8,607. Repeated by hand on seeds 1 to 10, the same run
killed the mutant on nine seeds and missed it on seed 2. ``dv/unit/frame:uw_detect_qpsk_seed2`` stays in
the suite and passes on the design. The kill
depends on the value that Verilator gives the X, so a change of the correlator can lose it again.

Run alone (``scripts/nzc_mutants.py run --ids 26`` and ``--ids 30``), row 26 survives dv/unit/carrier and
its proof passes in 145 s, and row 30 is killed by uw_detect_qpsk.

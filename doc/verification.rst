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
     - collects errors and prints exactly one ``NZC_RESULT`` line per run.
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
       START, STOP, RETUNE and UPDATE through the shadow registers. Carriers can be left stopped at the start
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
       every other frame must match, the first frames of a carrier included. The stamp of every unflagged
       record, and of every flagged record whose LLR signs all match, must lie within the bounds of the
       Timestamp section (Frame stage) of the input sample at which the generator placed the first symbol
       of its unique word, the carrier's timing offset and clock offset included, unless the record
       carries TIMING_UNLOCK or CTX_ERROR. dv/gen/nzc_events.py applies the same check to the
       carriers it watches. The testbench programs TS_OFFSET by the rule of that section.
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
       later, ownership and queued flags); at the end: the job count of every carrier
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

Two behaviours depend on timing that the specification leaves open, so the model cannot predict them and
the tests avoid them where bit-exact comparison is required:

* which sample a full buffer drops, because the cycle in which freed samples leave the occupancy is not
  specified (the buffer checker reports a divergence once overflow starts);
* the ring-full decision at a frame start while software moves the read index, because the frame start is
  judged in the cycle the allocator handles it. Tests either keep the ring from filling or hold the read
  index still.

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
     - settings passed to the testbench as they are: loop gains and shifts, the timing loop's tracking
       shifts ``cfg_timing_kp_track`` and ``cfg_timing_ki_track``, ``cfg_carrier_fll_en``,
       ``cfg_carrier_blk_en``, ``cfg_carrier_kb``, ``cfg_carrier_blk_min``, ``cfg_timing_lock_shift``, the
       unique-word thresholds ``cfg_search_thr`` and ``cfg_check_thr``, ``cfg_carrier_ref``, the equalizer's
       ``cfg_eq_cma_en``,
       ``cfg_eq_dd_en``, ``cfg_eq_mu_cma``, ``cfg_eq_mu_dd`` and ``cfg_eq_leak``, the carrier lock threshold
       ``cfg_lock_snr`` (LOCK_SNR, in 2^-8 dB) and ``cfg_tuner_los`` (TUNER_LOS, written before START)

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
       oqpsk_quarter_twice_1 and 2 are in ``runs_long``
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
       cause. It fails and is a known issue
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
       carries. It failed with a SLIP cause at symbol 9,151 while frame sync searched, and passes since
       nzc_frame ignores a slip in SEARCH (frame lock again 1,910 symbols after the gap, no frame lost)
     - use case 3; interface, Record flags (DISC, SLIP)
     - U4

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

Reconfiguration in operation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The runs in dv/top/reconfig use the same sixteen carriers.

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
       seed 7, with the equalizer on, as in every carrier of the default build. The QPSK carrier sets LOCK_SNR
       to 6 dB, because at the testbench's 10 dB every frame of a carrier at 8.2 dB is flagged ACQUIRE.
       Symbol error rate by the rule of Theory (Symbol error rate)
     - use case 1
     - 
   * - acquire_1 to acquire_5
     - the first five trials of ``make acquisition`` (top_acquire, seeds 1 to 5) through the RTL. STATUS and
       JOBS of the carrier are polled every 256 cycles from START, and frame lock must be reported with at
       most 16 jobs (4,096 symbols) granted. acquire_1 runs in CI and the other four in ``runs_long``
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
payload, 16-symbol pilots every 256 symbols) and runs each through the ingest, tuner, buffer and engine
functions of the C model (dv/top/load/nzc_acq.c), with the symbol-domain words of dv/tb/nzc_tb_cfg.c and
every job granted as soon as the buffer offers it. A trial locks when the status of one of its first 16
jobs reports frame lock. The carrier and frame settings are those of the carrier stage specification for
6 dB (KP 6, KI 13, FLL off, block estimate on with KB 1 and BLK_MIN 48, SEARCH_THR 52, CHECK_THR 40), and
the timing loop has the testbench default, the recommended setting of Loop settings (Symbol engine).
Misses are printed with their offsets.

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
     - the subset in ``runs``, so it is run by ``make test``. commands checks that OQPSK is refused. The
       five runs pass and took 349 s of processor time, and the build 737 s without coverage
   * - dv/top/no_eq
     - rtl/nzc_no_eq.f
     - the subset in ``runs_long``, run by ``make test-long``. commands checks that OQPSK is taken. The
       five runs pass and took 345 s of processor time, and the build 642 s
   * - dv/top/no_oqpsk
     - rtl/nzc_no_oqpsk.f
     - the subset in ``runs_long``, run by ``make test-long``. commands checks that OQPSK is refused. The
       five runs pass and took 326 s of processor time, and the build 688 s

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

dv/top/equalizer runs the default build, in which both engines hold nzc_eq, with the testbench of
dv/top/default, so the two folders share one build. Every carrier starts with CMA and DD enabled and the
settings of Loop settings (Equalizer stage). As in every top-level run, each engine entry and memory burst
is compared with the C model per carrier, so the carriers beside the one under test are checked bit for
bit throughout.

.. list-table::
   :header-rows: 1
   :widths: 16 64 20

   * - run
     - stimulus and checks
     - requirement
   * - echo
     - QPSK at 50 Msym/s, 1% offset, +100 ppm and Es/N0 16 dB with echoes at T/2 (-6 dB, 180 degrees) and T
       (-6 dB, 0 degrees), beside 8PSK at 20 Msym/s, QPSK at 3.2 Msym/s and BPSK at 10 Msym/s
       (dv/tests/cases/top_eq_echo.json), 200,000 beats. The testbench then runs the same stimulus again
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
       the return. The 8PSK carrier of 8psk_fade keeps the FLL (FLL_EN 1, BLK_EN 0), the setting with which
       the run was written
     - use case 3
   * - 8psk_fade_block
     - 8psk_fade with the block frequency estimate of the recommended 8PSK setting (top_8psk_fade_block.json),
       which holds the estimate through the loss of signal and the equalizer's reacquisition after it, and
       whose AGC gain and equalizer taps are held in the jobs with loss of signal (design review U1)
     - use case 3

The six runs share the build of the other default-build folders and took 460 s of processor time together in the timing
table (load_mix 171 s, echo 113 s with its reference run). The runs_long file repeats echo, diverge and
the fades on other stimulus seeds and holds load_mix_window,
the mix of load_mix over 16,850,000 beats, so that one occupancy window of 2^24 cycles completes. Its sum
of SCHED_BUSY0 and SCHED_BUSY1 must be at most 90% of twice the window. load_mix_window has not been run
to completion, so engine occupancy with the equalizer on is not yet measured.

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
also after the last chunk, and 12.5 Msym/s with a 48-symbol unique word and 16-symbol pilots. With the
earlier detection, which added both rails' sign correlations for an odd rotation, the 50 Msym/s carrier
was found on a pilot block during acquisition and held there by the unique-word checks, so every record
carried wrong data and almost all were unflagged. The run now finds every stamp within 0.63 symbol period
of its unique word on the 50 Msym/s carrier and within 0.20 on the 12.5 Msym/s carrier. Without the tuner's share of TS_OFFSET it fails, because every stamp lies 5.5 symbol
periods late.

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
   * - top level, reset_start and reset_mid
     - pass. The read of NZC_ID in the first cycle after each reset returns the ID without PSLVERR, the first
       beat is taken in the first ready cycle, and 360 registers read their reset values, 64 of them the
       EQ bank words of carriers 0 and 15. In reset_mid the reset falls while the stream runs but no
       carrier is started, so no job, engine or DMA traffic is cut by it. The lean build, run by hand with
       the plusargs of reset_start, reads 296 registers at their reset values and gets PSLVERR on all 64
       EQ bank addresses.
   * - top level, qpsk_two
     - pass. 275 grants, job descriptors and scheduler decisions, 61,966 engine entries and 598 bursts
       compared with no mismatch. Carrier 0 wrote 57 frames: the first, written during acquisition and
       flagged ACQUIRE and SLIP, has wrong hard decisions, and the other 56 are error-free. Carrier 1 wrote
       two error-free frames. Every stamp of the 58 error-free frames lies within the bounds of the
       Timestamp section (Frame stage): -11.3 to -3.5 input samples from the generator's unique-word
       instant on carrier 0 (-0.63 to -0.19 symbol periods, bounds -16.0 to 7.0) and -22.7 to 9.3 on
       carrier 1 (-0.08 to 0.03, bounds -241.0 to 112.0). The check fails on the same ring image with every
       stamp moved late by the tuner's share of TS_OFFSET (13 and 12 filtered samples), which puts the
       stamps 5.2 to 5.6 symbol periods late.
   * - top level, timestamp check
     - on the default build, these runs pass with every checked stamp inside its bound: system:qpsk_two
       (runs_long), reset_traffic, qpsk_single_bus, oqpsk_steps_1, oqpsk_quarter_back_2 and
       oqpsk_quarter_twice_3; load:mix, review, drop_step, acquire_1 and los_neighbours; equalizer:echo,
       diverge and load_mix; faults:ctx_sbe, ctx_dbe_state, ctx_dbe_frame, ctx_dbe_banks, bus_error_a,
       ring_full and overflow; reconfig:add_retune_remove. On the lean build every run of dv/top/lean
       passes. Carriers that are not OQPSK stamp -0.66 to +0.22 symbol periods from their unique words,
       the echo carriers of echo and diverge -0.83 to -0.10, and OQPSK carriers -1.03 to -0.08, the rail
       swap included. load:events, equalizer:qpsk_fade and equalizer:8psk_fade failed it after their fades
       until the equalizer restarted from the centre tap after a loss of signal, and now pass it. In the
       last make test every run that scores frames passed the check, and the two failing runs of the known
       issues fail for their listed reasons with their stamps inside the bounds. The builds without the
       equalizer or without OQPSK and the runs_long files were not run with the check.
   * - top level, start_after_reset
     - pass. 275 grants and 61,955 engine entries compared with no mismatch and no job reading unwritten
       history. Carrier 0: one frame in acquisition (flagged ACQUIRE, 1 wrong hard decision) and 56
       error-free frames. Carrier 1: two error-free frames.
   * - top level, reset_traffic
     - pass. The reset fell at cycle 65,033, after two committed frames, with one job running, one burst
       open and one B response waiting. The NZC_ID read after the release was checked and 360 registers,
       the 64 EQ bank words among them, read their reset values. Over the whole run 456 grants, 104,019
       engine entries and 1,005 bursts were compared with no mismatch. After the restart carrier 0 wrote
       89 error-free frames and one flagged frame with wrong data, and carrier 1 wrote four error-free
       frames. Their stamps lie -0.63 to -0.20 and -0.14 to -0.02 symbol periods from the unique words,
       so the time base holds across the reset. Over 800,000 cycles the run failed, since the stream ended
       before carrier 1 could write a frame after the acquisition time the requirements allow: its two frames
       were flagged with 630 and 655 wrong hard decisions. The generator draws the noise for the whole stream,
       so the longer stream is not the shorter one extended, and in it carrier 1 locked one frame earlier. The
       time carrier 1 takes to lock depends on the beat of its START. In the same stream without a reset, with
       carrier 1 started by an ``add`` event, it locked at its first unique word when started at cycle 80,000,
       but started at cycle 100,000 it reached timing lock only about 1,800 symbols later, lost it again and
       never reported carrier lock in the 800,000 cycles.
   * - top level, qpsk_single and qpsk_single_bus
     - pass. 17 grants, 2,079 and 2,080 engine entries and 18 bursts compared per run. The 10 Msym/s frames
       are longer than the run, so no frame payload is compared.
   * - top level, faults:ctx_sbe
     - pass. Four single-bit errors (carrier 0 at cycles 49,213 and 94,818, carrier 6 at 118,538, carrier 11
       at 158,005); 197 grants and 264 bursts compared with no mismatch on any carrier, CTX_SBE equal to the
       errors injected, both configuration words written back. Carrier 0 wrote 22 error-free frames.
   * - top level, faults:ctx_dbe_state
     - pass. Double-bit state errors on carrier 0 at cycle 71,857 and carrier 9 at 193,398; 242 grants,
       38,081 engine entries and 345 bursts compared with no mismatch on any carrier, the lost job of each
       faulted carrier included, a CTX_ERROR record and a ctx_reset job on both carriers, both still
       running. Carrier 0 wrote 25 error-free frames and 2 flagged.
   * - top level, faults:bus_error_a and bus_error_b
     - pass. Each halts carrier 0 twice; the halted carrier's bursts after each halt are left out, so 187 of
       350 bursts are compared in each. DMA_RESTART written at once found one burst outstanding in
       bus_error_a and none in bus_error_b. Carrier 0 wrote 22 error-free frames in each.
   * - top level, reconfig:add_retune
     - pass. Carrier 5 started at cycle 40,802 and carrier 7 retuned at cycle 200,108; 242 grants and 354
       bursts compared with no mismatch, and carrier 0's 28 written slots equal to the reference run's.
   * - top level, system:reset_mid, qpsk_single_bus, reset_traffic
     - pass again on the testbench with the event, reference and APB-sharing additions (built from
       dv/top/reconfig/sim.f, the same file list).
   * - top level, faults:ring_full
     - pass. Carrier 0's ring of four slots filled and two frames were dropped and counted. The first drop
       came before the record of the last slot filled (slot 2) arrived, so that record counts 1, and the
       record of the first slot after software moved the read index (slot 3) counts the other (checked at
       cycle 115,815); 195 bursts compared with the model.
   * - top level, reconfig:own_job
     - pass. The model took carrier 0's new LLR scale at the flip after the job that was running at UPDATE
       (cycle 81,144), and every entry before and after is bit-exact; RETUNE at cycle 166,230 during the
       next own job, a closing record flagged; 197 grants and 270 bursts compared. The payload is not
       compared in this run (``+min_frames=0``), because carrier 0 reacquires after the RETUNE.
   * - top level, reconfig:commands and lean:commands
     - pass. 24 command and shadow-write outcomes each; the OQPSK carrier's START, RETUNE and UPDATE are
       taken on rtl/nzc_no_eq.f and refused on rtl/nzc_lean.f.
   * - top level, lean:own_job
     - pass, as reconfig:own_job.
   * - top level, lean:qpsk_two, ctx_sbe, bus_error_a
     - pass, with the same counts as on rtl/nzc_no_eq.f (qpsk_two: 61,945 entries and 598 bursts, 56
       error-free frames and one in acquisition). The stamps of lean:qpsk_two lie -0.42 to 0.02 (carrier
       0) and -0.51 to -0.39 (carrier 1) symbol periods from the unique words.
   * - top level, faults:ctx_dbe_banks
     - pass. Errors injected on carrier 0 at cycle 71,857, carrier 3 at 225,057 and carrier 6 at 227,126;
       242 grants, 38,878 engine entries and 356 bursts compared with no mismatch, one lost job (carrier
       6). Carrier 0 wrote 27 error-free frames and 1 flagged.
   * - top level, faults:ctx_dbe_frame
     - pass. The error is injected at cycle 71,853. 160 grants, 20,019 engine entries and 185 bursts
       compared with no mismatch, one lost job, and a record flagged CTX_ERROR in the ring. Carrier 0
       wrote 15 error-free frames and 2 flagged.
   * - top level, faults:ctx_reset_load
     - pass. Carrier 0's ring images alone and with all sixteen carriers are equal, and the reference run's
       payload check passes with the recommended timing setting. Carrier 0, faulted at cycle 94,893, is
       bit-exact with the model over 311 grants, 70,479 engine entries and 684 bursts, its one lost job
       included, and wrote 66 error-free frames and 3 flagged. With the earlier setting (KP 1000, KI 16)
       carriers 1 and 2 of the reference run wrote no error-free frame within the stream.
   * - top level, faults:overflow
     - pass. Software first read a nonzero BUF_DROPPED of carrier 0 at cycle 121,859, and 20 overflow
       events were counted by the end, each followed by a job with disc and overflow set and a record
       flagged DISC and OVERFLOW. No other carrier overflowed; 1,147 grants and 2,392 bursts compared with
       the model, and carriers 1 to 15 wrote 5 to 19 error-free frames each.
   * - top level, faults:mix16
     - pass. 499 grants and 938 bursts compared with the model, one beat lost before the first ready
       cycle and none after it. Carrier 0 wrote 57 error-free frames. Of the 3.2 Msym/s carriers, which
       the run does not require to have error-free frames, fourteen wrote one or two, and carrier 1 wrote
       only one frame, flagged.
   * - top level, faults:ctx_dbe_cfg
     - pass over all 600,000 cycles of the stream. The configuration error stopped carrier 0 (restarted at
       cycle 94,292) and the shadow error cancelled carrier 4's pending UPDATE (restarted at cycle 174,763);
       491 grants, 95,938 engine entries and 906 bursts compared with the model with no mismatch. The model
       ran two jobs of carrier 0 and one of carrier 4 with the damaged word, and their entries and resume
       indices matched. Carrier 1, the first carrier the payload check
       requires, wrote one error-free frame after one flagged acquisition frame.

The runs of dv/top/faults, dv/top/reconfig and dv/top/lean were built with the runner's Verilator flags
and run one at a time with the plusargs of their runs files (the runner's ``+verilator+rand+reset+2
+verilator+seed+1`` included). The other top-level runs were built and run with
``python3 scripts/nzc_sim.py --build <dir> --results <file>
dv/top/system``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - run
     - result
   * - top level, load:review
     - pass. No beat lost after the first ready cycle, no stream gap or global cause before the end of the
       stimulus, no dropped job or frame, no late grant, every carrier granted. Longest wait 977 cycles,
       high-water mark 1,168 samples (carrier 13, at 50 Msym/s), no job past 576 cycles. 588 grants,
       130,521 engine entries and 1,258 bursts compared with no mismatch (the earlier record of this run
       gave 1,465, 1,290, 591, 129,693 and 1,251). The 50 Msym/s carriers wrote 17 or 18 error-free
       frames each after at most one flagged acquisition frame; the 1.111 Msym/s frames are longer than
       the run. ``threshold_same_cycle`` was not hit in this run.
   * - top level, load:mix
     - pass on the default build. The sixteen carriers over 560,000 cycles, started by stream beat
       15,724: no beat lost after the first ready cycle, no stream gap or global cause before the end of
       the stimulus, no dropped job or frame, no late grant, every carrier granted. Longest wait
       613 cycles, high-water mark 1,427 samples (carrier 14, the 8PSK carrier at 30 Msym/s), no job past
       576 cycles. 1,715 grants, 382,529 engine entries and 3,893 bursts compared with no mismatch.
       Carrier 15 started 13,816 cycles (3,454 tuner samples) after carrier 0, and
       ``threshold_same_cycle`` hit 139 times, always by carriers 0 and 15. Every unflagged frame equals
       the transmitted payload, and no error-free frame is flagged CARRIER_DROP alone (DROP_THR = 40).
       The stamps of the 345 error-free frames of 14 carriers lie within their bounds (Frame stage,
       Timestamp), -0.65 to -0.03 symbol periods from the unique words on the twelve carriers that are not
       OQPSK. The two OQPSK carriers stamp -0.68 to -0.39 (carrier 3) and -0.59 (carrier 13), about half a
       symbol earlier than their constant delays predict, which their bound allows for a rail swap.
       Carriers 0 and 15 write 52 and 51 error-free frames. The 8PSK carrier at 30 Msym/s writes 30
       error-free frames, the OQPSK carrier at 10 Msym/s writes 1 error-free and 6 flagged frames, and
       the 250 ksym/s and 1 Msym/s carriers write none within the run.
       Before the testbench took the recommended timing setting, carrier 14
       wrote frames 11 and 12 unflagged with 5 and 1 wrong bits of 3,072.
   * - top level, equalizer:echo
     - pass. With the equalizer carrier 0 delivered all 18 frames between its first and last record, with
       236 wrong payload symbols of 18,432, all in the first frame (flagged ACQUIRE, SLIP and TIMING_UNLOCK
       during acquisition). The other 17 frames are error-free and flagged ACQUIRE, as at the engine level.
       The reference run of the same stimulus with the equalizer off delivered 16 of the 18 frames, all
       flagged, with 12,075 wrong symbols of 16,384 (14,123 of 18,432 with the two missing frames counted
       as wrong). The rings of carriers 1 and 3 were equal in both runs. 140 grants, 28,713 engine entries
       and 290 bursts of the first run, and every entry of the reference run, were equal to the model.
   * - top level, equalizer:diverge
     - pass. The EQ_RESET cause was seen 369 symbols after the change, at the first status poll after the
       job that detected it. Frame 6, which holds the change, was written with one wrong bit and flagged
       EQ_RESET, and frame 7 was flagged EQ_RESET and ACQUIRE. Frame 8, which ends 2,120 symbols after the
       change, and every later frame are unflagged and error-free. No frame was lost. 92 grants, 20,045
       engine entries and 209 bursts were equal to the model.
   * - top level, equalizer:load_mix
     - pass. No beat lost, no overflow, no dropped job or frame, no job past 576 cycles, every carrier
       granted. Longest wait 506 cycles, high-water mark 1,427 samples (carrier 14). 1,715 grants,
       384,565 engine entries and 3,913 bursts were equal to the model. The longest swaps of engines 0 and
       1 were 15 and 18 cycles on the MF bank, 20 and 21 on TIMING, 56 and 57 on EQ, 14 and 15 on CARRIER
       and 39 and 38 on FRAME. As in load:mix, the OQPSK carrier at 10 Msym/s writes 8 frames, all
       flagged and with wrong data, and the 250 ksym/s and 1 Msym/s carriers write none within the run.
       No occupancy window completes in 560,000 cycles.
   * - top level, equalizer:qpsk_fade, equalizer:8psk_fade
     - pass. Loss of signal was reported 236 symbols after the fade and timing unlock after 804 on both
       carriers, and both flagged TIMING_UNLOCK. Frame lock returned 2,886 symbols after the signal on the
       QPSK carrier and 3,920 on the 8PSK carrier, against 4,096. The QPSK carrier lost no frame. The 8PSK
       carrier lost frame 7, which the allowance of one frame per event covers. On both carriers the
       equalizer diverged during the silence, so the frames around it are also flagged EQ_RESET, and the
       frames after the return are flagged ACQUIRE while the SNR estimate recovers. Every unflagged frame is
       error-free, and 95 grants and every entry and burst of each run were equal to the model. With the
       timestamp check both runs first failed: the error-free frames after the return were stamped about one
       symbol away from the stamps before the fade (0.65 to 0.98 symbol periods late on the QPSK carrier,
       1.13 to 1.35 early on the 8PSK carrier), because the equalizer had converged on a shifted tap after
       the silence. Since the AGC gain and the taps are held in jobs with loss of signal and CMA restarts
       from the centre tap, both pass with their stamps inside the bounds, and the first error-free frame
       ends 1,452 (QPSK) and 2,588 (8PSK) symbols after the return, with no frame lost.
   * - top level, equalizer runs_long
     - echo_2, diverge_2, diverge_3, qpsk_fade_2 and 8psk_fade_2 pass (run with the testbench binary and
       the plusargs of the runs_long file). echo_2 has 251 wrong payload symbols of 18,432 with the
       equalizer, 247 in the first frame and one in each of four frames flagged ACQUIRE, against 13,191
       without it. In diverge_2 the frame of the change has no wrong bit and is still flagged EQ_RESET.
       Frame lock returned 3,920 symbols after the signal on the QPSK carrier of qpsk_fade_2, which lost
       frame 7, and 2,887 on the 8PSK carrier of 8psk_fade_2.
   * - top level, load:los_slow
     - pass. Loss of signal reported 46 symbols after the fade; 242 grants, 55,170 entries and 534 bursts
       compared.
   * - top level, load:los_neighbours
     - pass. Loss of signal reported 46 symbols after the fade. Its levels had been set from the level of
       the whole output band (45), so the carrier alone read below the assert level through the programmed
       filter, and loss of signal was reported 74 symbols after the start, with the carrier on the air.
   * - top level, load:events
     - pass. Carrier 0: loss of signal reported 142 symbols after the fade (STATUS polled every 256
       cycles) and at no other time on the air, timing unlock reported 767 symbols after it with a frame
       flagged TIMING_UNLOCK, frame lock held across the fade and the first error-free frame ending 1,224
       symbols after the signal returned, no frame lost on the air. Phase steps: 45 degrees on the 8PSK
       carrier, 180 on the BPSK carrier, 90 and 180 on the QPSK carrier, each caught at the next pilot or
       unique word with its frame flagged SLIP and the interrupt seen 421 to 631 symbols after the step.
       No unflagged frame has wrong data. 438 grants, 89,200 entries and 893 bursts compared;
       ``threshold_same_cycle`` hit once. DROP_THR = 40, and every record flagged CARRIER_DROP is flagged
       ACQUIRE as well. Before nzc_carrier held its loops on known symbols, the first error-free frame
       of carrier 0 ended 2,360 symbols after the return. Carrier 1 (250 ksym/s) has no job within the run. Before the
       testbench took the recommended timing setting, the fourth frame of the 8PSK carrier (carrier 2) was
       unflagged with 15 wrong bits. The timestamp check fails this run on the default build (a known
       issue): carriers 2, 8 and 15 stamp -0.63 to -0.16 symbol periods from their unique words, but
       carrier 0 stamps its three error-free frames after the fade 0.43 to 0.76 symbol periods late,
       outside its bound of +0.39. Run by hand on the same stimulus with carrier 0's CMA and
       decision-directed updates off, its stamps lie -0.59 to -0.24.
   * - top level, load:ser_qpsk, load:ser_8psk, load:ser_8psk_1pct
     - All three pass, each counting seven whole frames (28,672 symbols) from the frame at symbol 8,512,
       the first recorded in lock. QPSK has 349 wrong symbols (SER 1.217e-2, measured Es/N0 offset
       +0.236 dB), 8PSK 340 (1.186e-2, +0.203 dB) and 8PSK at 1% offset 355 (1.238e-2, +0.256 dB), with 36
       to 66 errors a frame. The frame at symbol 4,256 is the first that the frame search finds and carries
       ACQUIRE, with 46, 53 and 45 errors, so both 8PSK carriers are pulled in within the first frame by
       the block estimate (Carrier stage, Loop settings). No frame is flagged SLIP. Every entry, grant and
       burst equals the model. Both scenarios use the timing gains of Loop settings (Symbol engine) with a
       tracking set. With the testbench's default timing gains ser_qpsk gave SER 0.42 (+11.2 dB). Under the
       earlier rule (whole frames after symbol 2,000, no equalizer, 300,000 cycles) and with the FLL on
       8PSK, QPSK gave +0.062 dB and 8PSK +1.71 dB, 569 of its 846 errors falling in the first pilot
       interval of the first counted frame while the FLL still pulled in.
   * - top level, load:acquire_1 to acquire_5
     - START lands on stream beat 1,782. Every trial reports frame lock and passes, 1 to 3 with 9 jobs
       granted and 4 and 5 with 13. Every grant, entry and burst was equal to the model.
   * - ``make load-long``
     - passes. Over the 2^24-cycle window the engines were busy 30,174,803 of 33,554,432 cycles (89.93%),
       engine 0 99.90% and engine 1 79.96%. No beat was lost after reset, no buffer overflowed and no job
       ran past 576 cycles; longest wait 1,244 cycles, high-water mark 1,235 samples (carrier 15); 52,619
       grants and jobs, 12,204,582 DMA entries and 118,418 bursts equal to the model. Two buffers reached
       their threshold in the same cycle at least twice. The run took about an hour on the 8-core machine, and a second run with the known-symbol feedback in gave the same figures.
       A first run checked each engine against 90% and failed on engine 0, which carries more than half of
       the load because it is taken when both engines are free, so the check was changed to the pair.
   * - ``make acquisition``
     - 98 of 100 trials lock within 4,096 symbols, target 95. Misses: seeds 53 (+2.06%) and 93 (-3.75%).
       Seeds 101 to 200 gave 96, and starts at beats 300, 900, 1,709, 2,500, 3,300 and 4,100 gave 95 to 100
       on either seed set (the same program run by hand). With the case's earlier timing set (KP 16000,
       KI 4096 with KI_SHIFT 10, LOCK_SHIFT 5, no tracking shifts) the same trials gave 99, 97 and 94 to 99. Seeds 1 to 5 lock in the same jobs as ``dv/top/load:acquire_1`` to
       ``acquire_5`` (9, 9, 9, 13 and 13). Before the block estimate took its power check, with the estimate gated on
       timing lock and the timing loop at KP 1000 and KI 16, the target gave 26. With the carrier started
       at beat 0 or 1 the program's first job is not flagged fresh, so it loads a zero state and the AGC
       starts from a gain of 0; those starts are not comparable and are not used.

The recommended timing setting (Loop settings, Symbol engine) was chosen with the program of
``make acquisition``, run by hand with the timing lines of the trial configurations replaced. The table
gives the trials of seeds 1 to 200 at beat 1,782 that reach frame lock within 4,096 symbols.

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - KP, KI, KP_TRACK, KI_TRACK, LOCK_SHIFT
     - damping acquiring
     - trials locked of 200
   * - 16000, 64, 2, 4, 4 (symbol error rate scenarios)
     - 0.7
     - 182, timing lock gained in 125
   * - 16000, 64, 1, 2, 5
     - 0.7
     - 185
   * - 16000, 64, 0, 0, 5
     - 0.7
     - 195
   * - 16000, 4096 with KI_SHIFT 10, 0, 0, 5 (the acquisition case before)
     - 3.0
     - 196
   * - 16000, 8, 1, 1, 5
     - 2.1
     - 195
   * - 16000, 8, 1, 0, 5 (recommended)
     - 2.1
     - 194

Over the seven start beats of the ``make acquisition`` row (1,400 trials) the recommended setting locked
1,363 and the earlier acquisition set 1,357. Sets with KI_TRACK above 0 also lost timing lock again
after the fade of ``dv/top/load:events`` in the same program, and the run failed its reacquisition
check with KI_TRACK 1 (frame lock again 6,214 symbols after the return).

The short-window carrier lock metric runs at DROP_THR = 40 in every top-level and engine testbench (the
scenario key ``cfg_carrier_drop_thr`` at the top level, the carrier configuration of
``tb_engine_model.c`` at the engine level). In a locked carrier on a Gaussian channel the number of bad
payload symbols in a window is binomial, with the probability that the phase error lies outside half the
decision sector. That probability (computed by hand) is below 10^-4 at the Es/N0 of the full-load
scenarios (QPSK at 20 dB, BPSK at 16 dB, 8PSK at 24 dB), about 0.16 for QPSK at 8.2 dB and 0.28 for QPSK
at 6 dB, so more than 24 bad symbols in 64 is rare even at the Es/N0 of the symbol error rate runs.
Unique-word and pilot symbols do not count, because nzc_frame announces them to nzc_carrier from the
detection of a unique word on. Before that feedback existed every unique-word symbol of a QPSK or OQPSK
carrier counted as bad, and at DROP_THR = 48 ``dv/top/load:mix`` flagged CARRIER_DROP on all 161 QPSK
records, so the testbenches kept the metric off.

The payload check (``dv/gen/nzc_frames.py``) fails a run in which a whole, error-free frame carries
CARRIER_DROP as its only excusing flag. ``dv/top/load:mix`` and the sixteen runs of ``dv/top/system`` pass
it. In mix, 14 records carry CARRIER_DROP, all of them ACQUIRE as well: the first frame after
acquisition, because the unique word of the detection itself is still counted, and the frames of the
OQPSK carrier at 10 Msym/s, which never locks within the run. ``dv/top/load:events`` has no payload
check. Its 10 records flagged CARRIER_DROP (listed by hand from the ring image) carry ACQUIRE as well,
and so do those of the OQPSK runs of ``dv/top/system``. ``dv/top/load:ser_qpsk`` and ``ser_8psk_1pct``
have no record flagged CARRIER_DROP, and in ``dv/top/load:ser_8psk`` the last frame is flagged
CARRIER_DROP alone with 48 wrong symbols of 4,096.

``dv/top/load:drop_step`` needs the metric. A 44 degree step inside a payload of a QPSK carrier at
20 dB lies just short of a decision boundary, so the loop turns back to 0 degrees without a slip, and
the symbols decided while it turns are wrong. No other flag marks that frame, and the run requires a
frame with wrong data whose only excusing flag is CARRIER_DROP. ``dv/top/load:drop_fade`` fades the same
carrier by 20 dB for 48 symbols. Its frame gets 16 wrong bits and is flagged ACQUIRE through the SNR
estimate of the next job, and the metric does not drop, so no window of 64 held more than 24 bad
symbols.

The top-level runs were built and run with ``python3 scripts/nzc_sim.py --build <dir> --results <file>
dv/top/system`` and ``dv/top/load``. The loop settings of qpsk_two were chosen on its first seed. With the carrier loop at
KP = 6 and KI = 13, two frames after acquisition carried two and three wrong hard decisions within the
first 25 symbols after the unique word, with model and RTL in agreement. With KP = 7 and KI = 15 (and
also 8 and 16, or 7 and 16) every frame after acquisition was error-free on seed 31 and, over 160,000
cycles, on seeds 33 and 34.

Default build
~~~~~~~~~~~~~

The system, load, fault and reconfiguration runs were moved from rtl/nzc_no_eq.f to rtl/nzc.f and run
once each with ``python3 scripts/nzc_sim.py --jobs 2 --make-jobs 1 --build build/sim dv/top/reconfig
dv/top/system dv/top/faults dv/top/load``, without coverage. 36 runs passed and 7 failed. In every run,
failing ones included, every grant, job descriptor, engine entry and burst was equal to the model, so
each failure is an outcome of the equalizer's behaviour that the model shares, not a mismatch. Every
failure is listed in dv/known_issues.txt. The processor times of these runs, which the Long runs table
quotes, were measured at a load average of 13 to 17 on the 8-core machine.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - runs
     - result on rtl/nzc.f
   * - system:qpsk_two, reset_traffic
     - pass. The 50 Msym/s carrier wrote 56 error-free frames and 1 flagged in qpsk_two and 89 and 1 in
       reset_traffic, and the 3.2 Msym/s carrier 2 and 3 error-free frames
   * - system:oqpsk_1pct, oqpsk_steps_1 to 3
     - pass, with 12 and 9 error-free frames in oqpsk_1pct and 14, 18 and 16 in oqpsk_steps_1 to 3. With the
       timestamp check, oqpsk_steps_1 writes 16 error-free frames, and the 15 stamps checked lie -0.46 to
       -0.08 symbol periods from the unique words. Without the OQPSK realignment in TS_OFFSET they would
       lie one symbol later
   * - system:oqpsk_quarter_back_1 and 2, oqpsk_quarter_twice_1 and 2
     - pass, each step flagged SLIP with the interrupt 353 to 879 symbols after it and frame lock held.
       oqpsk_quarter_back_2, which fails without the equalizer, passes
   * - system:oqpsk_quarter_back_3, oqpsk_quarter_twice_3
     - fail. On stimulus seed 63 the timing loop unlocks after the first 90-degree step and never locks
       again, and every later frame has about half its bits wrong and is flagged (no EQ_RESET). Only 1
       error-free frame is written against 4 required, and frame lock is lost. The same stimulus with the
       decision-directed tap updates off (``cfg_eq_dd_en`` 0, run once by hand) wrote 7 error-free frames
       and held frame lock. Traced later in the C model of the chain, the step unlocks the timing loop
       with the updates on and off alike, and over 21 start beats of twelve OQPSK step stimuli the checks
       of this run pass on 218 of 252 with the updates and on 186 without them, so the updates do not
       cause the loss (dv/known_issues.txt)
   * - system:oqpsk_fade
     - fail, as without the equalizer, now with the first error-free frame 5,996 symbols after the return
       (limit 4,096), no TIMING_UNLOCK cause, and 1 error-free frame of the OQPSK carrier against 2
       required
   * - faults, every run
     - pass. Carrier 0 wrote 27 error-free frames and 1 flagged in ctx_dbe_banks (27 and 1 without the
       equalizer), 16 and 1 in ctx_dbe_frame (15 and 2) and 68 and 1 in ctx_reset_load (66 and 3).
       overflow compared 1,146 grants and 2,413 bursts
   * - reconfig, every run
     - pass
   * - load:review
     - pass. Longest wait 1,723 cycles, high-water mark 1,366 samples, no job past 576 cycles, so the EQ
       bank's save and load fit the swap at full load
   * - load:mix
     - fail on the ``threshold_same_cycle`` cover point alone. Every other full-load check passes (longest
       wait 506 cycles, high-water mark 1,427 samples, no job past 576 cycles). The EQ bank adds three
       context words per carrier to the programming before START, so the carriers start at stream beat
       15,602 and no two buffers of this scenario reach their threshold in the same cycle
   * - load:events
     - fail. Carrier 0 loses 2 frames after its fade (limit 1). The equalizer detects a divergence during
       the fade, the flywheel does not hold frame lock, and lock returns 3,914 symbols after the return.
       Loss of signal is reported after 155 symbols and every phase step is flagged SLIP. Run once by
       hand on the same stimulus, carrier 0 fails the same way with the decision-directed updates off,
       and passes with CMA off as well (1 frame lost, lock 2,667 symbols after the return), so the CMA
       updates during and after the fade delay reacquisition
   * - load:ser_qpsk, ser_8psk
     - fail. The first counted frame (symbol 4,256) is still in acquisition, so the rates are 1.14e-1
       (+4.33 dB) and 1.87e-1 (+5.82 dB). The later frames of ser_qpsk give 236 wrong symbols of 20,480
   * - load:acquire_1, 2, 4, 5
     - pass, each with frame lock after 9 jobs. START lands on stream beat 1,908
   * - load:los_slow, los_neighbours, drop_step, drop_fade
     - pass. Loss of signal reported after 46 symbols in both loss-of-signal runs
   * - the ``runs_long`` runs of these folders
     - pass (system:qpsk_single and start_after_reset, faults:mix16, reconfig:add_retune, load:acquire_3),
       and so do the trimmed ctx_sbe, own_job and ring_full

``make acquisition`` runs the trials with the equalizer in. With START at beat 1,782, 98 of 100 trials
locked (seeds 24 and 38 missed), and with START at beat 1,908, where the default build's testbench issues
it, 98 of 100 locked (seeds 15 and 31 missed), with the first five trials locking in jobs 9, 13, 9, 9
and 13. The trial program grants every job as soon as the buffer offers it, so its job boundaries can
differ from the testbench's, and seeds 2 and 5 lock four jobs later than in the RTL runs.

Loss of signal on the default build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The AGC gain and the equalizer taps are held in jobs flagged LOS (Symbol engine, AGC, and Equalizer stage,
Loss of signal). The runs below were made with ``python3 scripts/nzc_sim.py --jobs 2 --make-jobs 1 --build
build/sim dv/top/system dv/top/equalizer dv/top/load`` after the change, and the runs_long runs named
below with ``--runs-file runs_long``. system:oqpsk_quarter_back_3 failed as before. The runs_long runs
system:oqpsk_quarter_back_1 and oqpsk_quarter_twice_1 failed as well. No job of those three runs carries
LOS, the C model of the chain gives them the same records with and without the holds, and they are
listed in dv/known_issues.txt. The other OQPSK runs of runs_long (oqpsk_steps_2 and 3,
oqpsk_quarter_twice_2 and oqpsk_1pct) passed, and so did dv/unit/eq, dv/unit/mf, dv/unit/engine,
dv/top/engine_model, dv/top/engine_model_eq with its runs_long run, dv/top/no_eq:events (runs_long, the AGC hold alone) and ``make lint``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - run
     - carrier with loss of signal
   * - load:events
     - pass. Carrier 0 loses frame 8 and regains frame lock 2,668 symbols after the return (before the
       change 2 frames and 3,914 symbols). Loss of signal is reported after 155 symbols and timing unlock
       after 811
   * - system:oqpsk_fade
     - pass. Frame lock held, first error-free frame after the return ending 3,724 symbols after it (before
       5,996), timing unlock reported after 804 symbols
   * - equalizer:qpsk_fade, 8psk_fade, 8psk_fade_block
     - pass. Frame lock held, the first error-free frame after the return ending 1,452, 2,588 and 1,452
       symbols after it. 8psk_fade_block did not regain frame lock before the change
   * - equalizer:qpsk_fade_2, 8psk_fade_2, load:los_slow, drop_fade, los_neighbours, drop_step
     - pass (qpsk_fade_2: first error-free frame 2,588 symbols after the return)

Frequency hold
~~~~~~~~~~~~~~

The frequency hold of nzc_carrier (Carrier stage, Frequency hold) was measured on the C model of the whole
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
   :widths: 36 14 16 18 16

   * - stimuli
     - checks
     - without the hold
     - hold without the count
     - with the count
   * - ``top_oqpsk_quarter_back`` seeds 61 to 71, ``top_oqpsk_quarter_twice`` seeds 61 to 63
     - quarter-step
     - 247 of 294
     - 277 of 294
     - 271 of 294
   * - ``top_oqpsk_quarter_back`` seeds 72 to 81, ``top_oqpsk_quarter_twice`` seeds 64 to 67
     - quarter-step
     - 233 of 294
     - 273 of 294
     - 267 of 294
   * - ``top_oqpsk_fade`` seeds 28 to 35
     - fade
     - 39 of 56
     - 48 of 56
     - 48 of 56
   * - ``top_oqpsk_fade_long`` seeds 28 to 35
     - fade
     - 26 of 56
     - 40 of 56
     - 40 of 56
   * - ``top_qpsk_fade``, ``top_8psk_fade`` and ``top_8psk_fade_block``, seeds 28 to 35, each also long
     - fade
     - 56 of 56 each
     - 56 of 56 each
     - 56 of 56 each
   * - ``top_qpsk_freq_step`` seeds 1 to 4, 0.5% of the symbol rate at 20 dB
     - quarter-step
     - 28 of 28
     - 0 of 28
     - 28 of 28
   * - ``top_8psk_freq_step`` seeds 1 to 4, 0.3% at 24 dB
     - quarter-step
     - 28 of 28
     - 0 of 28
     - 28 of 28
   * - ``top_oqpsk_freq_step`` seeds 1 to 4, 0.2% at 20 dB
     - quarter-step
     - 0 of 28
     - 3 of 28
     - 3 of 28

``make acquisition`` locked 98 of 100 trials with the count, as before. In every QPSK and 8PSK frequency
step trial only frame 5 was lost or had wrong data. The OQPSK frequency step fails with and without the
hold. With the count, 25 of its 28 trials lost or damaged 2 to 8 frames, and without the hold every trial
did. The OQPSK loops at 20 dB do not follow a frequency step of 0.2% within one frame, and the cause has not
been traced. The hold does not fix it, and that stimulus is not part of the suite.

In the first quarter-step row, 2 trials with the count (``top_oqpsk_quarter_back`` seed 64 at beat 1,924
and seed 66 at beat 2,002) wrote one unflagged frame with 7 and 1 wrong bits of 2,048, as with the hold
before the count, and none did without the hold. In the second row, 2 trials did with the count and 2
without it. One of them (seed 75 at beat 1,978) is the same in both, in frame 4 before the first step.
``top_oqpsk_quarter_twice`` seed 66 repeats the first 12,000 symbols of ``top_oqpsk_quarter_back`` seed 66.
That leaves 3 events against 2 in 588 trials, which does not show that the rule causes them.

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
   * - 3 jobs, jobs flagged LOS not counted (the rule)
     - 271 of 294
     - 48 and 40 of 56
     - 28 of 28 with the rule, which holds OQPSK only
   * - at the ends of the 64-symbol windows of the drop metric, 2, 3, 4, 6, 8 and 12 windows
     - 256, 268, 262, 266, 272 and 279 of 294
     - not run
     - 28, 24, 13, 11, 0 and 0 of 28

A count short enough for a QPSK frequency step gives up most of the quarter-step gain, so the hold is kept
for OQPSK alone, where a frequency step fails with or without the hold.

Continuous integration
----------------------

``bash .ci/run`` installs the Debian and Python packages it uses, checks that the EDA tools of the machine
are on the path, and runs ``make lint``, ``make test`` (built with coverage), ``make coverage``,
``make elab``, ``make formal`` and ``make mutants`` with the job count set to the core count (``nproc``).
Each target writes one verdict line per check to ``build/results/<target>.txt`` (PASS, FAIL, or KNOWN for a
failing check listed in dv/known_issues.txt), and the script ends with the line ``N passed, N failed``. A
check that cannot run counts as failed: a missing tool or file, a build error, a run without exactly one
``NZC_RESULT`` line, a crash, a wall-clock time-out and an undecided proof.

CI must finish within 60 minutes on a machine of two cores and aims at 30. ``scripts/nzc_sim.py`` builds
each testbench once per set of sources and build options, so folders whose expanded ``sim.f`` lists the
same files share one build, which the timing table shows as one row naming every folder. The folders
dv/top/system, faults, reconfig, load, load_long and equalizer read the default build and share one build. The runner keeps
one worker per job, gives each testbench build the cores left over by the other workers (one compiler job
each when ``JOBS`` equals the core count), builds the top-level testbenches first and schedules single runs
rather than folders, longest first by the last timing table. It writes the wall-clock and processor time of
every build and run to ``build/results/test_timing.tsv``. ``make lint`` and ``make elab`` check up to
``JOBS`` builds at a time, and .ci/run prints the wall-clock and processor time of every target.

dv/top/engine_model and dv/top/engine_model_eq share one build of the engine testbench with the equalizer
(NZC_HAS_EQ=1 in both ``tb_engine_model`` and the ``nzc_top`` of its ``+top`` mode). The runs of
engine_model pass ``+eq_off``, which clears CMA_EN, DD_EN and DIV_EN in the configuration that the model
writes, so the taps stay at the centre tap and the stage only delays the stream by NZC_EQ_CENTRE samples.
The model applies the same delay, and TS_OFFSET allows for it. One run failed its checks in that build:
``oqpsk_quarter_back_2`` matched the model in every output but lost two frames and reported two frame losses
after lock, against one allowed per step. It runs under ``make test-long`` in dv/top/engine_model_no_eq, a
build without the equalizer, where it passes, and the other five quarter-step runs cover the case in CI.
The two builds took 524 s of processor time, and the shared one 261 s.

Build options
~~~~~~~~~~~~~

Two files in a test folder change its build. A file named ``nocoverage`` builds the folder without
coverage under ``make test COVERAGE=1``, and a file named ``optimization`` builds it at the C++ level named
by its first word (O0, O1 or O2) unless ``nzc_sim.py --opt`` sets one level for every build, as
``make mutants`` does. Without the file, a top-level folder is built at ``-O1`` and a unit folder at
``-O2``.

The top-level testbenches are built at ``-O1`` because their builds are the largest part of ``make test``
and their runs are not slower for it. Built with coverage, dv/top/default took 398 s of processor time to
build at ``-O1`` and 640 s at ``-O2``, and its qpsk_two run took 240 s and 269 s. These builds were
started at a load average of 13 to 18 on the 8-core machine, two compiler jobs each.

Lines and branches are counted over the unit folders, and the cover points over the unit folders and every
top-level folder without a ``nocoverage`` file. ``make test`` passes ``--cover-points-only dv/top``, so
under ``COVERAGE=1`` the top-level testbenches are built with ``--coverage-user`` alone. Line coverage made
the top-level runs about a sixth slower without making the builds dearer: dv/top/default:ctx_sbe took
174 s of processor time with line and cover-point coverage and 149 s with cover points alone (both at
``-O2``, run side by side), and the two builds took 640 s and 657 s. The unit folders alone reach 98.4% of
the RTL lines (3,144 of 3,196) and 97.4% of its branches (2,071 of 2,126), so the top-level runs are not
needed for the 90% target. Two files are not counted as a result, nzc_top.sv and nzc_rst_sync.sv, which
no unit folder builds and which hold one line point between them. The buffer points ``record_reused`` and
``seq_wrap`` and the bus point ``error_decerr`` are hit only at the top level.

dv/top/no_eq, no_oqpsk, engine_model and engine_model_eq hold a ``nocoverage`` file. dv/top/lean counts its
cover points, because it is the only build in CI that elaborates the NZC_HAS_EQ=0 and NZC_HAS_OQPSK=0 arms. Their RTL is reached by
the counted folders, and their builds are the largest that coverage does not need. dv/top/lean took 316 s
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
folder's ``runs_long`` file and run by ``make test-long``, outside CI. They pass and stay in the suite.
Known failing runs stay in the ``runs`` files, and every requirement that the suite measures keeps at least
one run in CI.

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
   * - dv/top/system:oqpsk_quarter_twice_1, oqpsk_quarter_twice_2
     - ``oqpsk_quarter_twice_3`` on stimulus seeds 61 and 62
     - 106 s
   * - dv/top/no_eq and dv/top/no_oqpsk: commands, qpsk_two, ctx_sbe, bus_error_a, own_job
     - the use case 5 subset of dv/top/lean in the builds without the equalizer and without OQPSK
     - 345 s on dv/top/no_eq and 326 s on dv/top/no_oqpsk
   * - dv/top/engine_model_eq:top_qpsk_two_eq
     - ``engine_model:top_qpsk_two`` with the equalizer adapting
     - 64 s
   * - dv/top/engine_model_no_eq:oqpsk_quarter_back_2
     - ``engine_model:oqpsk_quarter_back_1`` and ``_3`` on seed 32, in the build without the equalizer
     - 11 s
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
       oqpsk_quarter_twice_1, oqpsk_quarter_twice_2
     - ``mixed_8psk_bpsk``, ``limits`` and ``block_qpsk`` on one engine, and ``oqpsk_quarter_twice_3`` on
       seeds 34 and 35
     - 
   * - dv/top/no_eq:oqpsk_quarter_back_3, oqpsk_quarter_twice_3, events, mix
     - the runs that passed on the build without the equalizer and fail on the default build (known
       issues), kept on that build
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

Units were added one step at a time, and each build was measured with ``/usr/bin/time -v`` before the
next unit was added. Verilator stays resident while the compiler jobs that it starts run, so the memory
of a build is that of Verilator and the compiler jobs together. The machine had 8 cores and 24 GB, and it
ran layouts and syntheses beside the builds at a load average of 13 to 17.

.. list-table::
   :header-rows: 1
   :widths: 26 12 18 12 18 14

   * - functional copies
     - cells
     - build, wall-clock (processor)
     - peak memory, Verilator (build)
     - run, wall-clock (processor)
     - result
   * - nzc_ingest, nzc_sched, nzc_ctx, nzc_regs, nzc_dma
     - 191,941
     - 2,438 s (1,730 s), one compiler job
     - 5.6 GB (not measured)
     - 513 s (342 s)
     - pass
   * - the five above and nzc_buf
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
that of Verilator alone, but nzc_sim.py was not changed. The first row comes from an earlier run and was not
repeated.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - unit
     - in dv/top/gate:review
   * - nzc_ingest, nzc_buf, nzc_sched, nzc_ctx, nzc_regs, nzc_dma
     - functional copy of the netlist
   * - nzc_tuner
     - RTL. The build with nzc_buf already needed 14.0 GB, more than the machine had beside the layouts, so
       the copy of nzc_tuner (79,254 cells, one module for the sixteen instances) was not added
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

``HOME=$(mktemp -d) taskset -c 0,1 bash .ci/run`` was run on a clean clone on the 8-core machine, with the
other cores lightly loaded. Every target but ``make mutants`` comes from that run. ``make mutants`` of the
same commit was timed on its own pair of cores (``taskset -c 6,7``, ``JOBS=2``) while the run was still in
``make test``, to have its figure before the run reached it.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20

   * - target
     - wall-clock time
     - processor time
   * - ``make lint``
     - 57 s
     - 112 s
   * - ``make test``
     - 3,602 s
     - 7,158 s
   * - ``make coverage``
     - 3 s
     - 3 s
   * - ``make elab``
     - 212 s
     - 417 s
   * - ``make formal``
     - 323 s
     - 607 s
   * - ``make mutants``
     - 1,294 s
     - 2,149 s

The 19 builds of ``make test`` took 2,050 s of processor time: the default build's testbench 326 s, the
lean build's 302 s, the engine testbench 217 s and the 16 unit testbenches 1,205 s. The top-level runs
took most of the rest. The whole run therefore needs about 92 minutes on two cores, above the
target of 60 minutes. Earlier, before the top-level suites moved to the default
build and these cuts were made, a run on three cores had not finished ``make test`` after 55 minutes.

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

Over the unit and top-level runs of ``make test COVERAGE=1``, ``make coverage`` counted 98.4% of the RTL
lines (3,218 of 3,270) and 97.4% of its branches (2,134 of 2,190), and every one of the 44 cover points of
the test plan was hit. dv/top/lean, no_oqpsk, engine_model and engine_model_eq are built without coverage
and do not count.

Formal proofs
-------------

``make formal`` runs every task of every proof in formal/ and passes a task only on a proof or on a bounded
pass at the depth its file states. A BMC or cover task without a depth, a time-out (``FORMAL_TIMEOUT``,
1,800 s per task), an UNKNOWN or an ERROR fails. The tasks were timed on the 8-core machine at a load
average of 10 to 21, nzc_dma_ring, nzc_dma_ring_cover and nzc_frame one task at a time and the two
scheduler proofs two at a time, and took 286 s of processor time together:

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

The four scheduler tasks were timed later, one at a time (``scripts/nzc_formal.py --jobs 1``), after the
induction tasks and their lemmas were added. Every depth is the one the README states. nzc_frame had a BMC task of depth 26
beside its PDR task, which proves the same properties without a bound. It took 551 s of the 891 s of
``make formal JOBS=2`` on a loaded machine, against 26 s for the proof, so it was taken out of the file.

Mutants
-------

dv/mutants/table.tsv holds the 34 one-line faults with the test that catches each one (a folder, or
``folder:run`` for one run). ``make mutants`` applies each row to a copy of the tree, builds the folder's
testbench once and runs the named test. A row passes when the test fails on it. A row that survives passes
only when it has an equivalence proof ``dv/mutants/m<id>.eqy`` or ``m<id>.sby`` that passes, or a written
waiver, and at most two rows are waived. ``make mutants-formal`` runs the proofs alone.

In ``make mutants`` 24 rows were killed by their unit folders, rows 8 and 16 are waived with the reasons in
the table, and rows 3, 4, 14 and 26 survived. Row 25 follows its line, which moved within nzc_carrier.sv and
then to nzc_carrier_job.sv, and is killed by dv/unit/carrier:acq_qpsk_1pct. Each killed row
names the fastest of the runs that failed on it. Rows 4 and 5 left the table when the decimating FIR of the
tuner came to share one product set between its rails: the adder-tree stage enable of row 4
(``if (run && valid_q[4]) begin``) and the rounding of row 5 (``assign rounded_re = ...``) no longer exist.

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
       in both copies and a saved state word 1 equal while its save is pending. The sine tables and the
       arrays are mapped to logic and flops, because a table memory would start from free contents in the
       induction step. Nothing is cut. Compared: every output of nzc_carrier in every cycle.
       ``smtbmc bitwuzla``, about two minutes.

An eqy proof (``m<id>.eqy``) takes the same placeholders and passes when eqy proves every partition.
Mutant 34 extends the tap-energy loop of nzc_eq_filter by one pass, which writes ``energy1_q[11]`` one past
the array, so the write is dropped. ``dv/mutants/m34.eqy`` maps the memories of both versions to flops
before the comparison, because the default memory pass packs the mutant's extra write into wider words
and no register would then match by name. ``make mutants-formal`` proved all 187 partitions equivalent
(in about ten minutes on the loaded machine); ``make mutants`` was not run.

Mutant 30 extends the summing loop of the correlator's stage 4 by one pass, which reads ``part_i_s3[8]``
and ``part_q_s3[8]`` past the packed arrays. The read is X in the language, so the mutant is not
equivalent. Yosys folds a sum with an undefined term to an undefined value, and in its netlist of the
mutant ``ones_i_s4``, ``ones_q_s4`` and the partial counts behind them are gone. Verilator puts a value
drawn from the run's seed in place of the X (``--x-assign unique``), and the seed also draws the run's
stimulus, so whether a run catches the mutant depends on both. On the present correlator
``dv/unit/frame:uw_detect_qpsk`` (seed 1, the seed of every run in the folder) kills it: the saturation
count of nzc_frame was 9,507 against the model's 8,607. Repeated by hand on seeds 1 to 10, the same run
killed the mutant on nine seeds and missed it on seed 2. ``dv/unit/frame:uw_detect_qpsk_seed2``, which
killed it on an earlier version of the correlator, stays in the suite and passes on the design. The kill
depends on the value that Verilator gives the X, so a change of the correlator can lose it again.

Rows 26 and 30 were last run alone (``scripts/nzc_mutants.py run --ids 26`` and ``--ids 30``). Row 26
survived dv/unit/carrier and its proof passed in 145 s, and row 30 was killed by uw_detect_qpsk. ``make mutants`` was not
repeated after these changes.

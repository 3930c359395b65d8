Architecture
============

Nazca-MCD demodulates up to sixteen PSK carriers from one 900 MSps complex input and writes 6-bit LLRs and
one record per frame into per-carrier rings in memory. Everything runs on one clock, ``clk``, at 450 MHz.
Each input beat carries two samples, so the input never stalls and every unit of the sample domain handles
two samples a cycle.

The datapath is split into a sample domain and a symbol domain. In the sample domain every carrier has its
own tuner that runs continuously. In the symbol domain two symbol engines demodulate the carriers in jobs of
256 symbols. A per-carrier sample buffer decouples the two domains. Both domains run on ``clk``; the word
"domain" names a part of the datapath, not a clock.

.. code-block:: text

    AXI4-Stream  +------------+   +-----------+ x16  +---------+       +-----------+ x2   +---------+  AXI4
    64-bit ----->| nzc_ingest |-->| nzc_tuner |----->| nzc_buf |<----->| nzc_engine|----->| nzc_dma |-----> 128-bit
                 +------------+   +-----------+      +---------+       |  mf       |      +---------+
                                                       |    ^          |  timing   |
                                                 ready |    | grant    |  eq       |<---->+---------+
                                                       v    |          |  carrier  |      | nzc_ctx |
                                                     +-----------+     |  frame    |      +---------+
                                                     | nzc_sched |---->+-----------+
                                                     +-----------+
    APB4 + irq <---------------------------------------------- nzc_regs (shadow sets, commands, status)

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - unit
     - function
   * - nzc_ingest
     - AXI4-Stream slave, DC removal, wideband power, overrange and stream-gap detection, the 64-bit
       timestamp (see :doc:`spec/ingest`)
   * - nzc_tuner
     - one per carrier: 32-bit NCO and mixer at two samples a cycle, decimate-by-4 polyphase FIR, a folded
       cascade of k = 1 to 8 halfbands, output gain, loss-of-signal detection (see :doc:`spec/tuner`)
   * - nzc_buf
     - per-carrier 4,096-sample buffers, job formation, data age, discontinuities (see :doc:`spec/buffer`)
   * - nzc_sched
     - grants jobs to the two engines oldest data first, budget accounting, overrun detection
       (see :doc:`spec/scheduler`)
   * - nzc_ctx
     - per-carrier configuration (active and shadow copies) and loop state, banked by engine stage, SECDED
       on every word (see :doc:`spec/context`)
   * - nzc_engine
     - two instances, each a pipeline of nzc_mf, nzc_timing, nzc_eq, nzc_carrier and nzc_frame
       (see :doc:`spec/engine`, :doc:`spec/engine_carrier`, :doc:`spec/engine_frame`)
   * - nzc_dma
     - one output FIFO per engine, per-carrier rings, AXI4 write master (see :doc:`spec/dma`)
   * - nzc_regs
     - APB4 registers, shadow sets, commands, status, interrupt (see :doc:`spec/registers`)

Build parameters
----------------

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - parameter
     - default
     - meaning
   * - NZC_NUM_CARRIERS
     - 16
     - tuners, buffers and context entries; reduced values are for layout runs only
   * - NZC_HAS_EQ
     - 1
     - 0 removes the equalizer stage and its context bank
   * - NZC_HAS_OQPSK
     - 1
     - 0 removes the offset-QPSK paths; a command that selects OQPSK is then refused

There are always two engines. The shipped builds are listed in :doc:`interface`.

Rates
-----

The input carries 900 MSps as two samples a cycle. A tuner decimates by 4 and then by 2 in each of its k
halfbands, so its output rate is 225/2\ :sup:`k` MSps, exactly one sample every 2\ :sup:`k+1` cycles.
Software chooses k so that a carrier has 2 to 4 samples a symbol at the tuner output. For 250 ksym/s to
50 Msym/s this always gives k of at least 1, so a tuner delivers at most one sample every four cycles.

An engine produces one T/2 output a cycle. A job is 256 symbols, that is 512 outputs, plus a fixed
context swap of 64 cycles, 576 cycles in all. The matched filter works on the tuner samples and the
interpolator resamples them to exactly two outputs a symbol. The nominal step s is the number of tuner
samples per output (half the samples per symbol, 1 to 2), and the timing loop may move it by at most
2\ :sup:`-6` of its value, so a job reads at most 512 x 2 x (1 + 2\ :sup:`-6`) = 1,040 filtered samples.

Job flow
--------

1. The tuner writes samples into the carrier's buffer. A job is ready when the samples from its resume
   index minus the history H reach the threshold T = ceil(512 s (1 + 2\ :sup:`-6`)) + H + 3. H = 48
   covers the 41-tap matched filter and the cubic interpolator's sample before the base point, rounded up
   to whole buffer words, and 3 is the interpolator's look-ahead.
2. The buffer reports each ready job with its data age, the time at which its last threshold sample was
   written. The tuner output is exactly periodic, so the age follows from the discontinuity timestamp with
   a shift and an add even when the job becomes ready late.
3. The scheduler grants the oldest ready job to an engine that has no job queued and whose output FIFO in
   the DMA has room for a whole job's worst-case output. The engine never stalls inside a job.
4. The buffer sends the job descriptor to the engine. The engine's first stage starts the job when its
   previous job slot ends.
5. Each stage swaps context in the gap in front of the job (see below), then processes the job's samples.
6. At the end of the job's interpolation, the timing stage returns the next resume index to the buffer.
7. When every stage has written the carrier's state back, the engine releases the carrier and it can be
   granted again.

A carrier has at most one job queued or running and is owned by one engine from the grant to the release.

Staggered context swap
----------------------

A job boundary token travels down the engine pipeline in front of each job's samples and opens a gap of 64
cycles. Each stage, on seeing the token, saves the previous carrier's state and loads the next carrier's
configuration and state from its own context bank within that gap, so the swap costs no throughput whatever
the pipeline depth. The first stages also use the gap to read the H history samples from the buffer, prime
the matched filter and the interpolator, and run the filter ahead into the lead FIFO. The filter makes two
filtered samples a cycle and the interpolator consumes at most 2 x (1 + 2\ :sup:`-6`) a cycle on average,
so the lead built in the gap keeps the lead FIFO from running dry for the whole job. Unused lead samples
are dropped at the end of the job and filtered again by the next job of that carrier.

Each context bank is a one-port SRAM shared by the two engines and the register port. Both engines can swap
on the same bank in the same window, so each stage's saved, loaded and configuration words for two jobs
must fit in 64 accesses. The per-bank counts are given in :doc:`spec/context`.

Flow control
------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - point
     - rule
   * - stream input
     - never stalled; ``s_axis_tready`` is high whenever the block is out of reset
   * - tuner to buffer
     - no backpressure; a sample that finds the buffer full is dropped and the carrier is flushed
   * - buffer to engine
     - engine reads have priority unless the writer's two-word holding buffer is full, which cannot happen
       at the specified rates, so an engine never waits
   * - engine to DMA
     - no backpressure inside a job; the scheduler grants only against FIFO room
   * - DMA to memory
     - AXI4 handshakes; a stall fills the output FIFOs and holds back further grants
   * - registers to context
     - the register port waits for engine traffic on a bank and is guaranteed progress

Ordering
--------

Every carrier's output depends only on its own samples and context. Discontinuities and job flags are
recorded against sample indices in the buffer, so neither the set of jobs that run nor their flags depend on
when a job was granted (see :doc:`spec/buffer`). The order of output between carriers is free. Within a
carrier, the DMA writes jobs in job order even when consecutive jobs ran on different engines, because each
job carries a per-carrier sequence tag and a FIFO head waits while an older job of its carrier is still in
the other FIFO. Each FIFO holds jobs in the order they started, so the wait cannot deadlock.

Errors and events
-----------------

.. list-table::
   :header-rows: 1
   :widths: 22 12 36 30

   * - event
     - detected by
     - action
     - reported
   * - stream gap
     - ingest
     - discontinuity on every carrier
     - gap counter, interrupt, frame flag
   * - ADC overrange
     - ingest
     - samples pass saturated
     - counter, frame flag
   * - buffer overflow
     - buffer
     - whole jobs dropped, discontinuity
     - per-carrier counter, frame flag
   * - late grant or long job
     - scheduler
     - reported only
     - counters, interrupt
   * - single-bit context error
     - context
     - corrected; configuration words written back
     - per-carrier counter
   * - double-bit context error
     - context
     - that carrier restarts from initial state; a configuration error also stops it
     - counter, interrupt, frame flag
   * - ring full
     - DMA
     - whole frame dropped
     - per-carrier counter, next record
   * - SLVERR or DECERR
     - DMA
     - that carrier's DMA halted until DMA_RESTART
     - status, interrupt
   * - loss of signal, timing unlock, equalizer divergence, cycle slip
     - tuner, engine
     - loops reacquire or correct
     - status, interrupt, frame flags
   * - any saturation
     - every unit
     - value saturated
     - saturation counters

Reset
-----

There is one asynchronous active-low reset, ``rst_n``. Its deassertion is synchronized inside the block by
the reset synchronizer wrapper, and every unit is reset by the synchronized reset. While reset is asserted
``s_axis_tready`` is low, the AXI master drives no valid, and APB accesses are not answered (``pready`` is
low). After reset the context store writes every word of every bank before the scheduler may grant, so no
uninitialized context word is read. Per-carrier restarts (START, RETUNE, STOP, context errors, DMA_RESTART)
are synchronous and touch only that carrier's tuner, buffer, context and DMA state.

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - item
     - figure
   * - engine job
     - 64 + 2 x 256 = 576 cycles. 360 Msym/s is 1.40625 M jobs/s, or 810 M cycles/s, which is 90% of two
       engines at 450 MHz. The aggregate is the sum of the carriers' actual symbol rates, clock offsets
       included, so 360 Msym/s nominal with a +100 ppm symbol clock exceeds it by 0.01%.
   * - input
     - two samples a cycle, never stalled
   * - tuner output
     - at most 0.25 samples a cycle per carrier (k of at least 1)
   * - buffer port
     - engine reads at most one word in four cycles, the writer at most one word in 32 cycles
   * - grant wait
     - the bound and its derivation are in :doc:`spec/scheduler`; a carrier at 0.25 samples a cycle must
       not write more than 4,096 - T samples between a job becoming ready and the end of its job
   * - context swap
     - each stage's save and load for both engines fit in 64 accesses of its bank (:doc:`spec/context`)
   * - DMA
     - at most 3 LLR bytes a symbol, about 2.4 bytes a cycle at 360 Msym/s, against 16 bytes a beat
   * - clock
     - 450 MHz in ASAP7 at the slow corner: one 16 x 16 multiply, or one 32-bit add and a select, per
       pipeline stage; every loop latency is fixed in the unit specifications and the C model

The budgeting method (a fixed cost per job plus a proportional cost, held to a 10% margin) and the
decoupling of the two domains by intermediate buffers follow *Development of Full-HD Multi-Standard Video
CODEC IP Based on Heterogeneous Multiprocessor Architecture*, section 2 (Multiprocessor Architecture for
Video CODEC). The C model whose traffic between units matches the RTL transfer for transfer follows section 3
(Development Methodology) of the same document.

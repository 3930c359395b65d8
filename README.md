# Nazca-MCD

Nazca-MCD is a 16-carrier PSK demodulator for a satellite gateway modem chip. It takes one 900 MSps complex
input over AXI4-Stream (two 16-bit samples a cycle at 450 MHz), demodulates up to sixteen carriers of
250 ksym/s to 50 Msym/s each and 360 Msym/s in aggregate, and writes 6-bit max-log LLRs and one record per
frame through an AXI4 128-bit master into per-carrier descriptor rings. It is configured over APB4 and has
one interrupt line.

```
 AXI4-Stream  +------------+   +-----------+ x16  +---------+       +------------+ x2   +---------+  AXI4
 64-bit ----->| nzc_ingest |-->| nzc_tuner |----->| nzc_buf |<----->| nzc_engine |----->| nzc_dma |-----> 128-bit
              +------------+   +-----------+      +---------+       |  mf        |      +---------+
                                                    |    ^          |  timing    |
                                              ready |    | grant    |  eq        |<---->+---------+
                                                    v    |          |  carrier   |      | nzc_ctx |
                                                  +-----------+     |  frame     |      +---------+
                                                  | nzc_sched |---->+------------+
                                                  +-----------+
 APB4 + irq <----------------------------------------------- nzc_regs (shadow sets, commands, status)
```

## Features

- One AXI4-Stream input that is never stalled, with DC removal, wideband power, overrange and stream-gap
  detection and a 64-bit timestamp.
- Sixteen tuners, each with a 32-bit NCO, a decimate-by-4 polyphase FIR, one to eight folded halfbands,
  output gain and loss-of-signal detection through a filter matched to the carrier.
- Per-carrier buffers of 4,096 samples in one-port SRAM, and a scheduler that grants 256-symbol jobs to two
  engines oldest data first and measures occupancy, waits and overruns.
- Two symbol engines of five stages: a 41-tap RRC matched filter with AGC (coarse steps in a carrier's
  first job), a cubic Farrow interpolator with a Gardner loop, an 11-tap T/2 equalizer (CMA,
  decision-directed LMS, divergence and moved-delay detection), carrier recovery (block frequency estimate,
  on the fourth power of the samples for OQPSK, FLL, PLL aided by known symbols, slip correction, OQPSK rail
  realignment, a quarter turn back after an OQPSK step that the timing does not follow, and a frequency hold
  through OQPSK phase steps), and unique-word search and flywheel with
  SNR estimation and 6-bit LLRs for BPSK, QPSK, OQPSK and 8PSK.
- Frame records flagged for slips, loss of signal, timing unlock, equalizer resets, carrier lock drops,
  acquisition, context errors, overflow and saturation.
- A context store banked by engine stage with SECDED on every word and shadow configuration copies
  switched at a job boundary.
- A DMA that writes per-carrier rings of 32-byte records and LLR bytes, drops whole frames on a full ring
  and halts a carrier on SLVERR or DECERR until DMA_RESTART.
- APB4 registers with the commands START, STOP, RETUNE, UPDATE and DMA_RESTART, status, counters and one
  level interrupt.
- One recommended loop setting per modulation in the specification, used by every top-level run whose
  case gives no reason for another value.
- Build parameters NZC_HAS_EQ and NZC_HAS_OQPSK, with four shipped builds.

The specification is in `doc/` (start at `doc/index.rst`), the register header is `include/nzc_regs.h`
and the OpenROAD flow for ASAP7 is in `syn/`.

## Running

The test command, which CI runs, is

```
bash .ci/run
```

It installs the Python packages it needs, checks that the EDA tools are on the path, and runs `make lint`,
`make test` with coverage, `make coverage`, `make elab`, `make formal` and `make mutants` with one job per
core. It ends with the line `N passed, N failed`. A run listed in `dv/known_issues.txt` is reported KNOWN, and
does not fail CI, only when it fails exactly the checks named there. The tools are Verilator 5.052, slang,
Yosys with `read_slang`, SymbiYosys, Verible and the OpenROAD flow with the ASAP7 platform.

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each shipped build |
| `make test` | every unit and top-level run in the `runs` files, assertions on, random initial state (`COVERAGE=1` for coverage) |
| `make test-long` | the `runs_long` files, repeats and the reduced-build subsets (outside CI) |
| `make unit UNIT=name` | the runs of one folder in `dv/unit/` |
| `make elab` | Yosys on each shipped build, failing on a latch, loop or bad net |
| `make coverage` | lines and branches against 90% each and the cover points of `dv/coverage_plan.txt` |
| `make formal` | the SymbiYosys proofs in `formal/` |
| `make mutants` | the mutant table `dv/mutants/table.tsv` against its tests and proofs |
| `make acquisition` | 100 seeded acquisition trials through the C model of the chain (outside CI) |
| `make load-long` | the review mix over one 2^24-cycle occupancy window (outside CI, about an hour) |
| `make synth`, `make pnr` | synthesis and layout in ASAP7 (outside CI) |
| `make gate` | every netlist from X in Icarus, then `dv/top/gate:review` with six unit netlists (outside CI, about 14 GB) |
| `make header` | regenerates `include/nzc_regs.h` |

## Builds

The default build is the product, and the top-level use cases run on it. Each reduced build runs the
subset of use case 5: the commands, traffic, a context error, a bus error and reprogramming during a
carrier's own job.

| file list | parameters | top-level folders |
|---|---|---|
| `rtl/nzc.f` | defaults (equalizer and OQPSK) | `dv/top/system`, `faults`, `reconfig`, `load`, `equalizer`, `engine_model`, `engine_model_eq`, `load_long`, `gate` |
| `rtl/nzc_no_oqpsk.f` | NZC_HAS_OQPSK=0 | `dv/top/no_oqpsk` (`make test-long`) |
| `rtl/nzc_no_eq.f` | NZC_HAS_EQ=0 | `dv/top/no_eq`, `engine_model_no_eq` (`make test-long`) |
| `rtl/nzc_lean.f` | NZC_HAS_EQ=0, NZC_HAS_OQPSK=0 | `dv/top/lean` (`make test`) |

## Results

The results of single runs are in the document Verification, section Results.

| target | figure | met | measured by |
|---|---|---|---|
| LLRs and frame records bit-exact with the C model | every grant, job descriptor, engine entry and burst equal to the model in every top-level run (382,529 entries in `load:mix`) | yes | `make test` |
| no input sample dropped at full load | no beat lost, overflow or job past 576 cycles with sixteen carriers at 360 Msym/s | yes | `make test` (`dv/top/equalizer:load_mix`, `dv/top/load:mix`) |
| engine occupancy at most 90% over at least 2^24 cycles | not re-measured on the present RTL | not measured | `make load-long`, `make test-long` (`equalizer:load_mix_window`) |
| uncoded SER within 0.3 dB of theory at 1e-2 | QPSK +0.229 dB, 8PSK +0.199 dB and +0.235 dB at 1% offset, seed 7, 28,672 symbols each, with the recommended loop setting | yes | `make test` (`dv/top/load:ser_qpsk`, `ser_8psk`, `ser_8psk_1pct`) |
| add, retune and remove leave the other carriers bit-identical | carrier 0's slots equal to a run without the commands | yes | `make test` (`dv/top/reconfig:add_retune_remove`) |
| new QPSK carrier at 6 dB and up to 5% offset locked within 4,096 symbols in 95 of 100 trials | 98 and 96 of 100 at the two levels (TUNER_POWER about 300 and about 35; seeds 1 to 100, START at beat 1,908), with the recommended loop setting | yes | `make acquisition` |
| loss of signal reported within 512 symbols | 155 to 237 symbols at 25 and 50 Msym/s, 46 symbols at 250 ksym/s | yes | `make test` (`load:events`, `equalizer:qpsk_fade`, `system:oqpsk_fade`, `load:los_neighbours`) |
| reacquisition within 4,096 symbols of the signal's return | 1,452 to 3,724 symbols | yes | `make test` (`equalizer:qpsk_fade`, `8psk_fade`, `load:events`, `system:oqpsk_fade`) |
| 90 and 180 degree steps caught at the next UW or pilot, flagged and corrected | every step flagged SLIP under full load and in every OQPSK step run of `make test` and `make test-long`; a 90-degree step of a held OQPSK carrier whose timing stays is turned back by nzc_carrier within 16 to 48 symbols | yes | `make test` (`load:events`, `system:oqpsk_steps_1`, `oqpsk_quarter_827`, `oqpsk_quarter_return`), `make test-long` |
| equalizer divergence resets the taps and restarts CMA | EQ_RESET 369 symbols after a channel change, no frame lost; taps whose main energy leaves the centre tap after a stream gap reset, stamps within bounds in the two runs and in 60 runs of other seeds and gaps | yes | `make test` (`dv/top/equalizer:diverge`, `gap_centre`, `gap_centre_8psk`, `dv/unit/eq`) |
| timing lock loss reported | 804 to 811 symbols after a fade | yes | `make test` (`equalizer:qpsk_fade`, `load:events`) |
| at most one frame lost per event, every affected frame flagged, no unflagged wrong frame | every affected frame flagged and no unflagged wrong frame in every top-level run; at most one frame lost or wrong per event in every run except `no_eq:oqpsk_quarter_twice_3` (two flagged frames with 1 and 2 wrong bits after its second step); in the C model of the chain 16 of 462 OQPSK quarter-step trials lose or damage a second frame and 5 write an unflagged frame with 1 or 2 wrong bits | no | `make test`, `make test-long`, `make chain-sweep` |
| single-bit context errors corrected and counted | CTX_SBE equal to the errors injected, words written back | yes | `make test` (`dv/top/faults:ctx_sbe`) |
| double-bit error resets only its carrier | state and configuration words of every bank | yes | `make test` (`faults:ctx_dbe_state`, `ctx_dbe_banks`, `ctx_dbe_cfg`, `ctx_dbe_frame`) |
| buffer overflow drops whole jobs with a flag | the record that the first job after dropped jobs or a stream gap sends, of an open or a held frame, and a frame opened in that job, flagged DISC (and OVERFLOW after dropped jobs) in every top-level run and in 60 runs of other seeds, stalls and gaps | yes | `make test` (`dv/top/faults:overflow`, `overflow_flag`, `overflow_held`, `gap_held`) |
| full ring drops whole frames, counted | two frames dropped and counted | yes | `make test` (`dv/top/faults:ring_full`) |
| SLVERR and DECERR halt that carrier's DMA until restart | halted with status and interrupt until DMA_RESTART | yes | `make test` (`faults:bus_error_a`), `make test-long` (`bus_error_b`) |
| faults during traffic keep the other carriers bit-exact, nothing hangs | every fault run | yes | `make test` (`dv/top/faults`) |
| reduced builds lint, elaborate and pass their subset | all three builds | yes | `make lint`, `make elab`, `make test` (`dv/top/lean`), `make test-long` (`no_eq`, `no_oqpsk`) |
| proof of scheduler ownership | k-induction, depth 3 | yes | `make formal` (`formal/nzc_sched.sby`) |
| proof of a job within the budget's bound | 26 cycles on a reduced model of 4 carriers (k-induction, depth 30), the 16-carrier bound of 5,184 cycles by a simulation assertion | partly | `make formal` (`formal/nzc_sched_live.sby`) |
| proof of records once and in order, pointers never overtaking | k-induction, depth 4 (2 carriers, 4 slots) | yes | `make formal` (`formal/nzc_dma_ring.sby`) |
| proof of frame-sync progress | PDR, unbounded | yes | `make formal` (`formal/nzc_frame.sby`) |
| no arithmetic wrap, every saturation counted | saturation counts equal to the model in the unit runs, no check of its own for wraps | partly | `make test` (`dv/unit/eq` and the other unit folders) |
| interpolator two outputs per symbol on average, bounded stuffing and skipping | no symbol error at 4.0 and 2.0 samples a symbol with +/-100 ppm over 20,480 symbols, stuffing and skipping asserted | yes | `make test` (`dv/unit/timing:r5_*`) |
| every LLR's sign equals the hard decision | asserted in every run (`nzc_frame_sva`) | yes | `make test` |
| UW straddling a job boundary | every entry equal to the model, every pilot phase within 32 (2^-16 turn) of its block's sum | yes | `make test` (`dv/unit/frame:pilot_straddle`, `shift_late_job_end`) |
| 250 ksym/s at maximum decimation beside 50 Msym/s | bit-exact at k = 8, loss of signal after 46 symbols | yes | `make test` (`dv/top/load:mix`, `los_neighbours`) |
| OQPSK ambiguity after a slip | three seeds | yes | `make test` (`system:oqpsk_steps_1`), `make test-long` (`oqpsk_steps_2`, `3`) |
| two buffers filling in the same cycle at 90% load | 139 times | yes | `make test` (`dv/top/load:mix`) |
| reprogramming a carrier during its own job | old set until the release, new set after it | yes | `make test` (`dv/top/reconfig:own_job`) |
| coverage of 90% lines and branches and the cover points | lines 98.5%, branches 97.2%, all 44 cover points | yes | `make test COVERAGE=1`, `make coverage` |
| 30 mutants | 27 of 33 rows killed (row 30 only through the value Verilator gives an X read), 4 proved equivalent, 2 waived | yes | `make mutants` |
| lint and elaboration | the four builds | yes | `make lint`, `make elab` |
| CI within 60 minutes on two cores, aim 30 | 51 minutes on two cores of a clean clone with an empty HOME, layouts, syntheses and test runs on the other six (5,927 s of processor time); the aim of 30 minutes is not reached | yes | `taskset -c 0,1 bash .ci/run` |
| full-size block synthesized and timed at 450 MHz | 3,046,631 cells, 535,991 um²; no endpoint fails setup at WC (0 of 474,566), worst +305.0 ps inside the engines and +816.4 ps between units; hold at BC before repair fails on 54,089 endpoints, worst -52.0 ps; hold between units after layout not timed | partly | `make synth` (`make -C syn units engine block`) |
| every unit or stage routed, no DRC, no negative setup or hold slack at WC and BC | of 45 entries (units, tuner stages, engine stage modules; sizes in the document Implementation, Layout results): 39 laid out under the present constraints, all routed with no DRC and met at both corners, the modules that the quarter turn and the word fixes changed (nzc_carrier_loop, nzc_carrier_oqpsk, nzc_carrier_slip, nzc_frame_sync, nzc_frame_stamp, nzc_frame_feedback) again on the present RTL; under the earlier constraints (unit outputs with a 50 ps minimum delay) nzc_mf_fir met, nzc_dma missed setup by 19.1 ps; nzc_frame_align stopped in clock tree synthesis, nzc_ctx was stopped in detailed routing; 2 not laid out | no | `make pnr` |
| netlist started from X leaves reset known | all 12 netlists (7 units, 5 engine stages) | yes | `make -C syn gates` |
| one top-level test on the netlist | `dv/top/gate:review` with six unit netlists, nzc_tuner and the engines in RTL, passed before the tuner and carrier changes of the present RTL and not repeated since | partly | `make gate` |

## Known issues

Failing runs (`dv/known_issues.txt`), matching the C model bit for bit:

- `dv/top/system:acquire_oqpsk` fails `frames.count` and `frames.first` because a new OQPSK carrier at the
  Es/N0 of a 1e-2 symbol error rate (8.2 dB) reaches frame lock after 9 jobs but flags every frame ACQUIRE,
  as its SNR estimate (5.2 to 7.2 dB) stays below the OQPSK LOCK_SNR of 12 dB, which the quarter steps of
  strong carriers need.
- `dv/top/no_eq:oqpsk_quarter_twice_3` (`make test-long`) fails `events.step`, because after its second
  90-degree step two later frames carry 1 and 2 wrong bits of 2,048, both flagged; not traced.
- `dv/unit/carrier:hold_oqpsk_freq_step` fails its relock within six jobs after the frequency hold ends,
  because a quarter turn after the step of 0.5% keeps the lock up two jobs longer and the OQPSK FLL at
  14 dB then does not pull in within six jobs; 3 of 8 seeds that hold relock in time, against 1 of 4
  without the turns.

Targets not met or not measured:

- In the C model of the chain (`make chain-sweep`), 30 of 294 trials of the OQPSK quarter-step row, 1 of 56
  OQPSK fades and 3 of 28 OQPSK frequency steps of 0.2% at 20 dB fail the chain checks; the quarter-step
  failures lose or damage a second frame after a step and were not traced one by one.
- In the C model of the chain 5 of 462 OQPSK quarter-step trials write one unflagged frame with 1 or 2
  wrong bits of 2,048, one to five frames after a step (one of them without the quarter turn as well);
  not traced.
- When the check of a unique word or pilot finds the quarter rotation of a step before nzc_carrier has
  decided its quarter turn, the check toggles the rail swap and the turn corrects the carrier a second time,
  so more frames are flagged and one can be lost (Design review, Q1); in the C model of the chain 16 of 462
  quarter-step trials lose or damage a second frame, not traced one by one.
- After a rail swap back, a word missed at its place and one symbol late opens its FLYWHEEL frame one
  symbol early against the moved symbols, because nzc_frame does not know the direction of the swap
  (Design review, Q2).
- A late word check pending at the end of an OQPSK job is taken in the next job even when an UPDATE has
  changed the modulation in between (Design review, Q5).
- OQPSK demodulates 2.7 dB worse than theory at 12 dB in the C model; OQPSK has no SER target and the
  cause is not traced.
- The recommended LOCK_SNR of QPSK (4 dB, low enough for a new carrier at the Es/N0 of a 1e-2 symbol
  error rate to write unflagged frames) leaves a damaged frame after a 48-symbol fade of a 20 dB carrier,
  and single wrong bits behind an equalized echo at 16 dB, unflagged, so `load:drop_fade` and
  `equalizer:echo` set 14 dB, as the specification advises for links far above that Es/N0.
- The timing lock threshold of an OQPSK job is taken from the sum of |re| + |im| before derotation, which
  moves by about 8% with the static carrier phase, because only the metric that the carrier stage returns
  is free of the phase.
- A new QPSK carrier at 6 dB locks within 4,096 symbols in 93 to 99 of 100 trials per set of 100 over
  1,400 trials of each level in the C model of the chain, and 4 of those 14 sets at each level fall below
  95, mostly because an estimate at a short lag leaves nu on a false frequency (Verification, New carrier
  below the AGC target); `make acquisition` runs one fixed set.
- The testbench's `record_disc` check would take a frame lost at its unique-word check less than 128
  symbols before a gap or overflow for the held frame and require DISC on it; no run meets that case.
- The block frequency estimate restarts after four estimates that find the carrier neither locked nor
  framed, a fixed count, so a carrier at 6 dB with long frames, whose first unique word can come later, may
  restart more than once before frame sync.
- `dv/top/engine_model:top_oqpsk_slow` writes no record for its OQPSK carrier (14,889 carrier saturations)
  and passes on the model comparison alone, so that run checks no OQPSK data; the cause is not traced.
- Engine occupancy over a 2^24-cycle window was not measured on the present RTL, because its two runs
  (one and two hours) are outside CI and were not repeated.
- The linked full-size block fails hold at BC before repair on 54,089 of 474,566 endpoints (worst -52.0 ps
  inside nzc_ctx, -17.4 ps between units), because hold is repaired only in layout, which the block as one
  netlist does not get, and the block was not timed with the routed unit netlists, which are of reduced
  sizes.
- nzc_dma at 4 carriers, laid out under the earlier constraints, misses setup at WC by 19.1 ps on the path
  from the ring configuration input through the frame allocation into the AXI staging RAM, because that
  input carries half a period of port budget; a register on the ring configuration is the candidate fix.
  Its layout under the present constraints was stopped in detailed routing at 15.7 GB and not repeated,
  because it needs the machine to itself for about two hours.
- nzc_mf_fir and nzc_dma were laid out only under the earlier constraints, in which a unit's
  outputs had a minimum delay of 50 ps, so their hold results at BC do not cover the paths into a neighbouring
  unit.
- nzc_frame_align stops in clock tree synthesis at the resizer's limit of hold buffers, because every bit
  of its 8-register delay line needs one; a delay line that keeps its entries in place would avoid it.
- nzc_frame_corr and nzc_frame_pilot were not laid out, because their sums inherit the failing input path
  of the synthesized stage, and the layout of nzc_ctx (28,691 cells) was stopped in detailed routing at
  17 GB, with a worst setup slack of -116.4 ps before routing, to keep memory for the test runs.
- The C program of `make chain-sweep` feeds the ingest stream beat 0, which the top-level testbench loses
  before its first ready cycle, so its trials start one beat off the RTL runs of the same stimulus; the
  chain figures in Verification are of that program.
- The top-level gate run of `make gate` was not repeated on the present RTL (only its runs from X, with
  `make -C syn gates`), and it keeps nzc_tuner and the engines in RTL, because the build with six unit
  netlists already needs 14 GB.
- From a buffer overflow on, the carrier's buffer and engine output are left out of the model comparison,
  because the C model frees the samples of a head record removed behind a resume report four cycles before
  the lane does; with the exemption off, `faults:overflow` and `overflow_flag` matched the model on every job
  and failed only the checker's ready lag.
- No check looks for arithmetic wraps as such, and saturation counts are compared with the C model.
- The scheduler proofs use a 4-carrier model, so the 16-carrier wait bound is checked in simulation only.

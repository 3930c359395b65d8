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
                                              ready |    | grant    |  carrier   |<---->+---------+
                                                    v    |          |  frame     |      | nzc_ctx |
                                                  +-----------+     +------------+      +---------+
                                                  | nzc_sched |------------^
                                                  +-----------+
 APB4 + irq <----------------------------------------------- nzc_regs (shadow sets, commands, status)
```

## Features

- One AXI4-Stream input of 64-bit beats (two complex 16-bit samples a cycle, 900 MSps), never stalled, with
  DC removal, wideband power, overrange and stream-gap detection and a 64-bit timestamp.
- Sixteen tuners, each a 32-bit NCO and mixer at two samples a cycle, a decimate-by-4 polyphase FIR and a
  folded cascade of one to eight halfbands, with output gain and loss-of-signal detection.
- Per-carrier 4,096-sample buffers in one-port SRAM, job formation by sample index, data age from the
  periodic tuner output.
- A scheduler that grants 256-symbol jobs to two engines oldest data first and measures occupancy, waits
  and overruns.
- Two symbol engines: 41-tap RRC matched filter with AGC, cubic Farrow interpolator with a Gardner detector
  and PI loop, carrier recovery (block frequency estimate, FLL, decision-directed PLL, ambiguity and slip
  correction from the unique word and pilots), unique-word search, verify, lock and flywheel, SNR and noise
  estimation, and 6-bit max-log LLRs for BPSK, QPSK and 8PSK.
- A context store banked by engine stage, SECDED on every word, active and shadow configuration copies
  switched at a job boundary.
- A DMA that writes per-carrier rings of slots (32-byte record and LLR bytes) in per-carrier job order, with
  ring-full drops, per-carrier halt on SLVERR or DECERR and restart.
- APB4 registers with shadow sets, START, STOP, RETUNE, UPDATE and DMA_RESTART commands, status, counters
  and one level interrupt.

## Repository

| folder | contents |
|---|---|
| rtl/ | SystemVerilog RTL, one module per file; file lists `nzc_rtl.f` (sources), `nzc_no_eq.f` and `nzc_lean.f` (shipped builds), `nzc_macros.f` (simulation models of the ASAP7 memory macros), `nzc_sva.f` (bound checkers) |
| rtl/sva/ | assertion checker modules, bound to their units |
| dv/unit/, dv/top/ | self-checking unit and top-level tests (`sim.f` and `runs` per folder) |
| dv/model/ | bit-exact C reference model, called over DPI-C |
| dv/gen/ | NumPy stimulus generator, SciPy theory, coefficient and table generators |
| dv/tb/ | top-level testbench: ADC stream, AXI4 memory slave, APB master, checkers |
| dv/mutants/ | the mutant table |
| formal/ | SymbiYosys proofs |
| doc/ | specification (reStructuredText); start at `doc/index.rst` |
| include/ | `nzc_regs.h`, the register header for software (generated from `rtl/regs/nzc_regs_map.yaml`) |
| syn/ | OpenROAD flow configuration and constraints for ASAP7 |

## Running

The test command, which CI runs, is

```
bash .ci/run
```

It installs the Python packages it needs (NumPy, SciPy, PyYAML), then runs `make lint`, `make test`,
`make elab` and `make mutants`, and ends with a line `N passed, N failed`. Single targets:

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each shipped build, waivers in `rtl/nzc_lint.vlt` |
| `make test` | every unit and top-level test on fixed seeds, assertions on, random initial state |
| `make unit UNIT=name` | the tests of one unit folder in `dv/unit/` |
| `make elab` | Yosys reads each shipped build and fails on a latch, combinational loop, undriven or multiply driven net |
| `make formal` | the SymbiYosys proofs in `formal/` (outside CI for now) |
| `make mutants` | the active rows of `dv/mutants/table.tsv`, each applied to a copy and run against its test |
| `make synth`, `make pnr` | the OpenROAD flow on ASAP7 (outside CI) |
| `make header` | regenerates `include/nzc_regs.h` |
| `make acquisition` | 100 seeded acquisition trials through the whole chain of the C model (outside CI) |
| `make load-long` | the review mix over one 2^24-cycle occupancy window at the top level (outside CI, hours) |

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, Verible and the OpenROAD flow
with the ASAP7 platform.

## Measured results

Every figure below was measured by the make target named beside it, on the tests and settings given. Targets
not listed here were not measured yet (see the known issues).

| result | figure | measured by |
|---|---|---|
| QPSK carrier end to end through the top level: 50 Msym/s, 2.25 samples a symbol (k = 1), 1% carrier offset, +100 ppm symbol clock, Es/N0 20 dB, beside a 3.2 Msym/s carrier at k = 5 | every engine output entry, job descriptor and AXI burst equal to the C model; 56 of 57 frames error-free against the transmitted payload, the first frame after acquisition has 13 wrong bits of 2,048 | `make test` (`dv/top/system:qpsk_two`) |
| START right after reset with RAM models that return random data before the first write | same checks, 57 error-free frames | `make test` (`dv/top/system:start_after_reset`) |
| reset for 5 cycles in mid-traffic (a job running, a burst open, a B response pending), then both carriers restarted | ports quiet during reset; NZC_ID read and a beat taken in the first cycle after it; every entry and completed burst equal to the model; 73 frames after the restart, 71 error-free, 1 flagged SLIP and TIMING_UNLOCK, 1 acquisition frame with 2 wrong bits | `make test` (`dv/top/system:reset_traffic`) |
| tuner alias rejection into a 2 samples a symbol, roll-off 0.35 passband | 71.3 dB (k = 1) to 67.6 dB (k = 7, 8), target 60 dB | `make test` (`dv/unit/tuner:tone`) |
| tuner spurious-free range | 95.1 to 101.6 dBc at the output, NCO 92.9 and 109.3 dBc, target 70 dBc | `make test` (`dv/unit/tuner:tone`, `nco`) |
| loss-of-signal report at k = 3, window 2^7, 2 samples a symbol | asserted after 216 symbols, released after 87 symbols | `make test` (`dv/unit/tuner:los`) |
| interpolator at exactly 4.0 and 2.0 samples a symbol, symbol clock +/-100 ppm, 20,480 symbols | no symbol errors after job 10; advances of 3 and of 0 occur and stay bounded | `make test` (`dv/unit/timing:r5_*`, `dv/unit/engine:r5_*`) |
| review mix of 7 carriers at 50 Msym/s and 9 at 1.111 Msym/s, 2.1 M cycles | measured occupancy 90.0% over a 2^20-cycle window (the test shortens the 2^24 minimum through a parameter), longest wait 670 cycles, no carrier more than one job behind | `make test` (`dv/unit/sched:r8`) |
| context swap of both engines on one bank | 32 accesses each within 63 cycles; register port served within 134 cycles under full engine load | `make test` (`dv/unit/ctx:swap`, `progress`) |
| new QPSK carrier at 50 Msym/s, Es/N0 6 dB, offset drawn from -5% to +5%, frame lock within 4,096 symbols, whole chain of the C model (ingest, tuner, buffer, matched filter, timing loop, carrier stage, nzc_frame) | 61 of 100 (seeds 1 to 100), target 95 (not met); misses printed | `make acquisition` |
| the first five of those trials through the RTL, every entry and burst compared with the model | trials 1, 2 and 5 lock with 13 jobs granted (at most 16 allowed), 3 and 4 do not lock | `make test` (`dv/top/load:acquire_1` to `acquire_5`) |
| review mix at full load: 7 QPSK carriers at 50 Msym/s (-100 ppm) and 9 at 1.111 Msym/s (+100 ppm), stalled AW and W, delayed and reordered B, 200,000 cycles | no beat lost, no stream gap, no dropped job or frame, no late grant; longest wait 1,465 cycles, high-water mark 1,290 samples; 591 grants, 129,693 engine entries and 1,251 bursts equal to the model | `make test` (`dv/top/load:review`) |
| sixteen carriers at 360 Msym/s (BPSK, QPSK, OQPSK, 8PSK, 250 ksym/s to 50 Msym/s, +100 ppm), 560,000 cycles, bus stalls | no beat lost, no stream gap, no dropped job or frame, no late grant, every carrier granted; longest wait 941 cycles, high-water mark 1,528 samples; 1,717 grants, 365,290 entries and 3,724 bursts equal to the model; two buffers reached their threshold in the same cycle 3 times; payload check fails (known issues) | `make test` (`dv/top/load:mix`) |
| loss of signal at 250 ksym/s (k = 8) | reported 119 symbols after the fade, limit 512 | `make test` (`dv/top/load:los_slow`) |
| channel events under full load (16 carriers, 360 Msym/s): loss of signal at 50 Msym/s, 45, 90 and 180 degree phase steps | loss of signal reported after 138 symbols (limit 512), timing unlock reported and flagged, frame lock again 2,641 symbols after the return (limit 4,096), one frame lost; every step flagged SLIP with the interrupt 353 to 468 symbols after it; no unflagged frame with wrong data after acquisition | `make test` (`dv/top/load:events`) |
| DMA ring pointers never overtake, each record written once and in slot order (2 carriers, 4 slots) | proved by k-induction at depth 4 | `make formal` (`formal/nzc_dma_ring.sby`) |
| frame-sync progress | proved (PDR), and bounded to depth 26 | `make formal` (`formal/nzc_frame.sby`) |
| scheduler ownership, grant conditions and data-age order; every ready job granted within 26 cycles (4 carriers, reduced model) | bounded to depth 30 and 40 | `make formal` (`formal/nzc_sched.sby`, `nzc_sched_live.sby`) |
| unit synthesis at the slow corner, 2,222 ps | see `doc/implementation.rst`: ingest +226 ps, sched +244 ps, tuner +709 ps, dma +15 ps; ctx, regs and buf miss (known issues) | `make synth NZC_UNIT=...` |
| nzc_ingest layout, 16 carriers | routed with no DRC violation; setup +98 ps (WC), +389 ps (BC); hold +50 ps (WC), -2 ps (BC) | `make pnr` |
| mutants (30 one-line faults in `dv/mutants/table.tsv`) | 24 killed by their unit tests, 2 waived as equivalent with reasons, 4 surviving (known issues) | `make mutants` |

## Known issues

Features not built yet:

- The equalizer (nzc_eq) is not built. Only NZC_HAS_EQ=0 builds elaborate: `rtl/nzc.f` (the default
  build) and `rtl/nzc_no_oqpsk.f` are refused at elaboration, so the shipped builds are `rtl/nzc_no_eq.f`
  and `rtl/nzc_lean.f`.
- OQPSK is not built. With NZC_HAS_OQPSK=1 an OQPSK carrier is processed as QPSK, which does not
  demodulate it. The timing error that nzc_carrier must return to nzc_timing for OQPSK (second review, case
  S1) has its port on nzc_timing only.
- Pilots are used for the rotation and slip check only; pilot-aided fine phase estimation is not built.

Tests and targets not met or not run:

- `dv/unit/tuner:los_neighbours_near` fails: loss of signal is measured after one halfband stage beyond the
  tuner output, so a stronger neighbour between 0.169 and 0.331 of the output rate still holds the power up
  at more than 2 samples a symbol (second review, case S6).
- `dv/unit/frame:uw_at_start` fails: with the unique word on the first symbol after a fresh start, every
  frame carries 10 to 17 wrong bits against the transmitted payload, while the RTL matches the unit's model
  (`uw_at_start_model` passes). The cause is not found.
- Acquisition at Es/N0 6 dB reaches frame lock within 4,096 symbols in 61 of 100 trials through the whole
  chain of the C model (`make acquisition`, target 95), with the carrier-stage settings for 6 dB (block
  estimate, SEARCH_THR 52, CHECK_THR 40). The outcome of a trial changes with the beat at which the carrier
  is started (30 to 61 of 100 for starts at beats 0 to 1,709). `dv/top/load:acquire_3` and `acquire_4`
  fail: no frame lock in the RTL, in agreement with the model.
- The symbol error rate is far from theory: `dv/top/load:ser_qpsk` (QPSK at 8.2 dB, SER 0.25, +7.3 dB) and
  `ser_8psk` (8PSK at 13.6 dB, SER 0.45, +10.7 dB) fail, with frames flagged SLIP, the RTL equal to the
  model. In the C model the timing lock flag of the same 50 Msym/s carrier (2.25 samples a symbol,
  +100 ppm) falls after about 2,300 symbols and comes back after about 5,000 even at 20 dB, and holds at
  0 ppm.
- `dv/top/load:mix` fails on its payload check only: the OQPSK carrier at 30 Msym/s writes unflagged frames
  that differ from the payload (OQPSK is not built), and the QPSK carrier at 10 Msym/s (k = 3, Es/N0 20 dB)
  writes one unflagged frame with one wrong bit after six error-free frames, the RTL equal to the model.
- `dv/top/load:los_neighbours` fails: the review case S6 itself (250 ksym/s at k = 8, neighbours 6 dB
  stronger at 1.2 times the symbol rate, roll-off 0.2) never reports loss of signal, because the
  neighbours' spectra reach into the passband of the loss-of-signal stage.
- Occupancy over the 2^24-cycle window of the specification was not measured: `make load-long` was not
  run, because it needs several hours of simulation.
- The block frequency estimate of nzc_carrier (BLK_EN) steps through its gears whether or not timing has
  locked and is not reset by a loss of lock. In the engine C model a 5 Msym/s carrier at -5% and 20 dB
  settled at -11.3% with it, and reached frame lock with the FLL instead. The top-level tests use the FLL,
  except the acquisition trials at 6 dB.
- The first frame after acquisition can carry bit errors without a flag (13 of 2,048 bits in
  `dv/top/system:qpsk_two`, 2 in `dv/top/system:reset_traffic`).
- Not run yet at the top level: phase steps after the last pilot and in frames without pilots, the system
  faults of use case 4 injected during traffic, and the corner cases of reprogramming a carrier during its
  own job and of OQPSK ambiguity.
- Timing at the slow corner misses in unit synthesis: nzc_regs by 295 ps (PENABLE to PRDATA), nzc_ctx by
  293 ps (request valid to ready) and nzc_buf by 65 ps (buffer settings to the occupancy and threshold
  logic). nzc_engine synthesis did not finish, the full-size design was not synthesized, and the nzc_ingest
  layout misses hold by 2 ps at the fast corner. The gate-level test and the Icarus run from X were not run.
- One tuner synthesizes to about 107,000 cells, so sixteen take about 1.7 M.
- The scheduler proofs are bounded (depths 30 and 40) on a reduced model of 4 carriers; the wait bound of
  the specification (5,184 cycles for 16 carriers) is checked by a simulation assertion only.
- The job flag ctx_reset marks the next job granted after a context error, so that one flag depends on
  grant time.
- Coverage and formal are not yet part of CI, because not every unit (the equalizer) runs at the top level.
- Mutants 3, 4, 14 and 26 survive their unit tests. Each reads as equivalent (the reasons are in
  `dv/known_issues.txt`), but no eqy or mcy proof has been made, and only two rows may be waived.
- The frame-sync proof was written after the first directed tests of nzc_frame, not before them.

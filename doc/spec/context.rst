Context store
=============

nzc_ctx holds the symbol-domain configuration and the loop state of every carrier. It is split into one
bank per engine stage (MF, TIMING, EQ, CARRIER, FRAME), and each bank is a one-port SRAM behind
``nzc_ram_1p`` in which every 64-bit word is stored as a (72,64) SECDED code word. The EQ bank is left out
when NZC_HAS_EQ is 0. A bank serves engine 0, engine 1, the register port and three internal requesters
(initialization sweep, write-back of corrected words, copy-back after a flip), one access a cycle. When the
EQ bank is left out, its engine ports never assert ready or a response.

Every carrier owns 64 words in every bank: two copies of 16 configuration words and one copy of 32 state
words. A per-carrier copy select bit names the active copy. Engines read configuration from the active
copy and read and write state. The register port reads and writes the shadow copy only.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 34 8 58

   * - port
     - dir
     - meaning
   * - ``engine_ctx_req_valid[e][b]``, ``engine_ctx_req[e][b]``
     - in
     - request of engine e on bank b: write, carrier, region (CFG or STATE), word, write data
   * - ``ctx_engine_req_ready[e][b]``
     - out
     - request accepted in a cycle with valid and ready both high; ready comes from flops and does
       not depend on any valid
   * - ``ctx_engine_rsp_valid[e][b]``, ``ctx_engine_rsp[e][b]``
     - out
     - read response: corrected data, sbe, dbe; writes have no response
   * - ``regs_ctx_req_valid``, ``regs_ctx_req``
     - in
     - register request: write, carrier, bank, word, half, 32-bit data, byte strobes
   * - ``ctx_regs_req_ready``
     - out
     - high when no register operation is in flight and the sweep is done
   * - ``ctx_regs_rsp_valid``, ``ctx_regs_rsp``
     - out
     - one response per register request, in order: 32-bit data, err
   * - ``sched_all_grant_valid``, ``sched_all_grant``
     - in
     - grant of a carrier to an engine (start of ownership)
   * - ``engine_sched_release_valid[e]``, ``engine_sched_release_carrier[e]``
     - in
     - end of ownership of a carrier
   * - ``regs_ctx_flip[c]``
     - in
     - level, a command on c asks for a flip; held until ``ctx_regs_flip_done[c]``
   * - ``ctx_regs_flip_done[c]``
     - out
     - pulse, flip and copy-back of c complete
   * - ``ctx_buf_reset[c]``, ``ctx_buf_reset_seq[c]``
     - out
     - pulse, double-bit error in a state word of c, with the sequence number of c's job that read it
   * - ``ctx_regs_cfg_error[c]``
     - out
     - pulse, double-bit error in an active configuration word of c
   * - ``ctx_regs_stat[c]``
     - out
     - single-bit and double-bit error counts of c, configuration error flag
   * - ``regs_ctx_clear``
     - in
     - pulse, clears the counts and flags of ``ctx_regs_stat``
   * - ``ctx_all_ready``
     - out
     - the initialization sweep is done

Word address
------------

A bank holds 64 x NZC_NUM_CARRIERS words (1,024 by 72 bits for 16 carriers). The word of carrier c is at
bank address c x 64 + offset:

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - region
     - offset
     - addressed by
   * - configuration copy 0
     - 0 to 15
     - engines when select(c) = 0, register port when select(c) = 1
   * - configuration copy 1
     - 16 to 31
     - engines when select(c) = 1, register port when select(c) = 0
   * - state
     - 32 to 63
     - engines only

An engine configuration request uses word bits [3:0]; word bit 4 must be 0. A register request with word 16
or above, or on the EQ bank of a build without the equalizer, is answered at once with err = 1 and does not
touch the bank. The copy select is read when a request is accepted, so an access always goes to the copy
that was selected in its acceptance cycle. An engine write to the configuration region is not performed.

Code word bits [63:0] hold the data and bits [71:64] the check bits of ``nzc_secded_enc``. Every write
goes through the encoder, so every stored word carries a valid code unless it has been disturbed since.

Context words
-------------

Every configuration and state word has one packed struct in ``nzc_ctx_word_pkg``, and every bank has a
packed union of its structs (``nzc_mf_ctx_word_t``, ``nzc_timing_ctx_word_t``, ``nzc_eq_ctx_word_t``,
``nzc_carrier_ctx_word_t`` and ``nzc_frame_ctx_word_t``) whose members must all be 64 bits wide. A stage
casts a read response to the union of its bank and reads fields, and builds every word it saves as a
struct with its reserved fields (``reserved0`` and up) at zero. The C model packs and unpacks the same
words with the helpers of ``dv/model/nzc_model_ctx.h``, which list each field as its lowest bit and width.
There the type is named after the bank and word (``nzc_ctx_mf_cfg_agc_t`` for ``nzc_mf_cfg_agc_t``), and
an array or complex field is split into one field per element and part (``coef0``, ``sample1_re``).

Bit positions and formats are those of the configuration and state tables of the stage specifications
(Symbol engine, Equalizer stage, Carrier stage, Frame stage). The fields below are listed from the lowest
bit up, under the name of the stage table in lower case or, where it differs, with that name in
parentheses.

.. list-table::
   :header-rows: 1
   :widths: 12 20 30 38

   * - bank
     - word
     - struct
     - fields
   * - MF
     - configuration 0
     - ``nzc_mf_cfg_job_t``
     - modulation
   * - MF
     - configuration 1
     - ``nzc_mf_cfg_agc_t``
     - agc_target, agc_init_gain, agc_step_shift, agc_tol_shift, agc_enable
   * - MF
     - configuration 2 to 6
     - ``nzc_mf_cfg_coef_t``
     - coef[0] to coef[3] (COEF)
   * - MF
     - configuration 7
     - ``nzc_mf_cfg_centre_t``
     - coef (COEF)
   * - MF
     - state 0
     - ``nzc_mf_state_gain_t``
     - gain
   * - TIMING
     - configuration 0
     - ``nzc_timing_cfg_loop_t``
     - step, kp, ki
   * - TIMING
     - configuration 1
     - ``nzc_timing_cfg_shift_t``
     - kp_shift, ki_shift, lock_shift, unlock_shift, loop_enable
   * - TIMING
     - state 0
     - ``nzc_timing_state_phase_t``
     - mu, lock (L)
   * - TIMING
     - state 1
     - ``nzc_timing_state_filter_t``
     - integral (I), v
   * - TIMING
     - state 2
     - ``nzc_timing_state_centre_t``
     - centre (cp)
   * - EQ
     - configuration 0
     - ``nzc_eq_cfg_cma_t``
     - cma_r2, mu_cma, cma_en, dd_gate, mu_dd, dd_en, div_en, dd_on, dd_off
   * - EQ
     - configuration 1
     - ``nzc_eq_cfg_limit_t``
     - tap_limit, err_limit
   * - EQ
     - configuration 2
     - ``nzc_eq_cfg_leak_t``
     - leak
   * - EQ
     - state 0 to 6
     - ``nzc_eq_state_taps_t``
     - rail[0] to rail[2] (taps)
   * - EQ
     - state 7
     - ``nzc_eq_state_mode_t``
     - rail (taps, rail 21), mode, acq, run_dd, run_nd, div_count, level
   * - EQ
     - state 8 to 12
     - ``nzc_eq_state_line_t``
     - sample[0], sample[1] (delay line)
   * - CARRIER
     - configuration 0
     - ``nzc_carrier_cfg_loop_t``
     - kp, ki, kf, pll_en, fll_en, blk_en, pilot_en, lock_on, lock_off, kb, kpil
   * - CARRIER
     - configuration 1
     - ``nzc_carrier_cfg_init_t``
     - nu_init, ref_radius (REF), drop_thr
   * - CARRIER
     - state 0
     - ``nzc_carrier_state_phase_t``
     - theta, nu
   * - CARRIER
     - state 1
     - ``nzc_carrier_state_lock_t``
     - phi_prev, prev_valid, drop_count (drop count), recover, framed, held, score (L), lock, gear, low,
       timing, detect, known_gap and known_span (G and K of the known-symbol countdown)
   * - CARRIER
     - state 2
     - ``nzc_carrier_state_history_t``
     - d510_re, d511_re, d511_im (d_510.re, d_511.re, d_511.im), swap (s), slip_carry, slip_locked,
       slip_pending (Cycle slips), hold_count (c of Frequency hold), turn and turn_back (t and b of Quarter
       turns)
   * - FRAME
     - configuration 0 to 2
     - ``nzc_frame_cfg_pattern_t``
     - pattern (UW, PW)
   * - FRAME
     - configuration 3
     - ``nzc_frame_cfg_length_t``
     - uw_len, payload_len, pilot_len, pilot_spacing, pilot_after_last
   * - FRAME
     - configuration 4
     - ``nzc_frame_cfg_threshold_t``
     - search_thr, check_thr, pilot_thr, max_miss, est_shift, llr_frac, lock_snr
   * - FRAME
     - configuration 5
     - ``nzc_frame_cfg_stamp_t``
     - step, ts_offset
   * - FRAME
     - state 0 to 3
     - ``nzc_frame_state_history_t``
     - signs (HI, HQ)
   * - FRAME
     - state 4
     - ``nzc_frame_state_estimate_t``
     - a_est, p_est, est_valid, block_im_high (block im bits 16 to 22)
   * - FRAME
     - state 5
     - ``nzc_frame_state_sync_t``
     - state, seg, pos, ch, pay, miss, hist_count (HC), prev_timing_lock, early, early_rot, late,
       block_re_high (block re bits 20 to 22)
   * - FRAME
     - state 6
     - ``nzc_frame_state_record_t``
     - next_seq, flags, block_im_low (block im bits 0 to 15)
   * - FRAME
     - state 7 and 8
     - ``nzc_frame_state_stamp_t``
     - ts (ts, closing ts)
   * - FRAME
     - state 9
     - ``nzc_frame_state_closing_t``
     - flags, count, since (d), valid, newer, all of the closing slot, and block_re_low (block re bits 0
       to 19)

Pipeline and latency
--------------------

Every engine port of a bank has a one-entry hold register. The port's ready is high when its hold register
is empty and the initialization sweep is done, whatever the valid inputs, so no path runs from a valid to a
ready. A request accepted in cycle t either takes the bank's slot in t or is placed in the hold register and
takes a slot in t+1 or t+2 (see Arbitration). While the hold register is full the port is not ready, so a
port has at most one request waiting.

The request that takes the slot in cycle s is encoded and registered at the end of s, the RAM is accessed
in s+1, its data is decoded and registered at the end of s+2, and the read response is valid in s+3
(NZC_CTX_RD_LATENCY). A read accepted in cycle t is therefore answered in t+3, t+4 or t+5. Responses of one
port come in acceptance order, one per accepted read. A read and a write of the same word see the order of
their slots: a read that takes its slot after a write returns the written data. The copy select and the
address of a request are fixed in its acceptance cycle.

Arbitration
-----------

Every cycle each bank gives its one slot to the first of these that is requesting:

1. the initialization sweep, which runs alone;
2. the background requesters, when the starvation guard has expired (below);
3. the hold register filled first, when both are full;
4. the other hold register;
5. a request of engine 0 accepted in this cycle;
6. a request of engine 1 accepted in this cycle;
7. the register operation;
8. the write-back entry;
9. the copy-back.

An accepted request that does not get the slot goes to its hold register. Because held requests go first and
the older of two goes first, a held request takes a slot at most two cycles after its acceptance (one cycle
behind the other hold register and at most one cycle given to the background by the guard), and no request
waits behind a newer one, so a state word saved by one engine is written before a later request of the other
engine can reach it. When both engines request in every cycle, they take the slots alternately. Items 7 to 9
are the background requesters. The guard counts the consecutive cycles in which a background requester is
waiting and an engine takes the slot. When the count reaches 64 (NZC_JOB_SWAP), the next slot goes to the
first waiting background requester, ahead of both engines, and the count restarts. Serving any background
requester also restarts the count.

Within the swap budget below, engine requests never keep a bank busy for more than 64 consecutive cycles,
so the guard never takes a slot from an engine that keeps to its budget. It only bounds the wait of the
register port when an engine exceeds it.

Register port
-------------

The store takes one register operation at a time. ``ctx_regs_req_ready`` is high when no operation is in
flight and ``ctx_all_ready`` is high. An accepted operation reaches its bank in the next cycle.

* A read reads the shadow word and returns the addressed half (half 0 is bits [31:0]) of the corrected
  data, with err set on a double-bit error.
* A write reads the shadow word, replaces the bytes of the addressed half whose strobes are set, and writes
  the merged word back with a fresh code. The response follows the write slot. Its data is the half as it
  was before the write, and err reports a double-bit error in the word that was read. The merged word is
  written even then, so software can repair a word by writing both halves.
* A read that finds a single-bit error writes the corrected word back in a second slot before it
  responds, except while ``regs_ctx_flip`` of the carrier is high (the copy-back rewrites the word).

An operation accepted in cycle a requests its read slot from a+1 and gets it by a+65 at the latest, because
the guard lets the engines take at most 64 slots in front of it. A read without a write slot responds three
cycles after its slot, so at most 69 cycles after acceptance (5 on an idle bank). A write slot is requested
four cycles after the read slot and is also served within 65 cycles, and the response follows it by one
cycle, so an operation with a write slot responds at most 134 cycles after acceptance (9 on an idle bank).

Flip and copy-back
------------------

The store keeps, per carrier, an ownership bit (set by ``sched_all_grant``, cleared by
``engine_sched_release``, a grant in the same cycle as a release of the same carrier leaving it set) and a
flipped bit for the request in progress. The copy select of c toggles at the end of the first cycle in which
``regs_ctx_flip[c]`` is high, the flipped bit is clear, c is not owned (or is released in that cycle) and
``ctx_all_ready`` is high. If
the scheduler grants c in that cycle, the granted job uses the new copy. If c is owned (a job queued or
running), the flip waits for the release, so the job that owns c reads only the copy selected before the
command, in every stage, and the next job reads only the new one.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - access
     - copy it sees
   * - engine configuration read of the job that owns c when the command arrives
     - the old active copy (the flip cannot happen while c is owned)
   * - engine configuration read of any later job of c
     - the new active copy
   * - register access accepted before the flip
     - the old shadow copy, which becomes the new active copy
   * - register read accepted between the flip and ``ctx_regs_flip_done``
     - the new shadow copy, word by word either before or after its copy-back write
   * - register access accepted after ``ctx_regs_flip_done``
     - the new shadow copy, equal to the new active copy until written

After the flip the carrier waits for the copy-back, which serves one carrier at a time, the lowest carrier
index first. For each of the 16 words in order, every bank reads the active word and then writes its
corrected data to the shadow word, both at the lowest priority. When every bank has copied all 16 words,
``ctx_regs_flip_done[c]`` pulses for one cycle, provided ``regs_ctx_flip[c]`` is still high. The flipped bit
is cleared when ``regs_ctx_flip[c]`` falls, so the request must fall in the cycle after the done pulse and a
flip happens once per request.

If ``regs_ctx_flip[c]`` falls before the done pulse (the register block cancels the command after a
configuration error), a flip that has not happened is dropped, and a copy-back in progress stops after its
current word. The shadow copy of c then holds a mix of both sets until software rewrites it.

With the bank otherwise idle, a copy-back takes five cycles a word, 80 cycles a carrier. The register port
takes at most two slots per APB access, the write-back at most one slot per error found, and the engines
at most 64 consecutive slots, so the copy-back always progresses.

Error handling
--------------

Every read is decoded, whoever issued it. A single-bit error is corrected in the returned data. Each
corrected or detected error is counted for the carrier of the word, once per read, in ``sbe_count`` or
``dbe_count`` of ``ctx_regs_stat``. The counts saturate at all ones. The pulses below come one cycle after
the response that reports the error.

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - read
     - single-bit error
     - double-bit error
   * - engine, configuration
     - sbe = 1, word written back
     - dbe = 1 with the data as read, ``ctx_regs_cfg_error[c]`` pulse, ``cfg_error`` flag set
   * - engine, state
     - sbe = 1 (the stage saves the word later)
     - dbe = 1, ``ctx_buf_reset[c]`` pulse
   * - register port
     - corrected, written back (see above)
     - err = 1
   * - copy-back
     - corrected data copied, active word written back
     - ``ctx_regs_cfg_error[c]`` pulse, data copied as read

``ctx_buf_reset_seq[c]`` names the job that read the word. The store counts the grants of every carrier
from reset, modulo 256, exactly as the buffer numbers its jobs, and reports the number of the last job
granted to c before the pulse. Engines read the state of c only while a job owns it, and c is granted
again only after its release, so that job is the one that read the word.

The write-back uses one entry per bank that holds the address and the corrected data. It is loaded when a
configuration read of an engine or of the copy-back finds a single-bit error and the entry is free, and it
is written at the next free slot (item 6 above). If the entry is occupied, the second word is not written
back and will be corrected again at its next read. The entry always drains before the copy-back takes a
slot, and no writer other than the write-back touches an active word while its carrier is owned, so a
write-back never overwrites newer data. The ``cfg_error`` flag of a carrier is cleared by its next flip and
by ``regs_ctx_clear``.

Initialization
--------------

After reset every bank writes all of its words with zero data and its valid code (all zeros for this code),
one address a cycle from address 0, so the sweep takes 64 x NZC_NUM_CARRIERS cycles (1,024). The copy
selects reset to 0. ``ctx_all_ready`` rises in the cycle after the last write. Until then every engine and
register ready is low and no flip happens, so no word is read before it has been written.

Swap budget
-----------

A job boundary opens a 64-cycle gap in front of each stage. In it the stage saves the old carrier's state
and loads the new carrier's configuration and state, on its own bank only. The store is sized for a stage
that loads at most 8 configuration words and 12 state words and saves at most 12 state words per job.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - accesses on one bank per job
     - engine 0
     - engine 1
     - both
   * - configuration loads
     - 8
     - 8
     - 16
   * - state loads
     - 12
     - 12
     - 24
   * - state saves
     - 12
     - 12
     - 24
   * - total slots
     - 32
     - 32
     - 64

Every access takes one slot, and reads and writes may follow each other in any order, so both engines
swapping on a bank in the same 64 cycles need exactly the 64 slots of the gap. No slot is left empty while
a request is held or accepted, and the two engines alternate, so both finish by cycle 63 of the gap. A
stage should request its loads first: then each engine has its 20 loads accepted by cycle 40 and their
data by cycle 45, inside the gap. The background requesters wait for the end of such a double swap, at most
64 cycles, which the guard allows without taking a slot from either engine.

The stages need less than this budget. Their counts, from the engine specifications, are:

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - bank
     - configuration loaded
     - state loaded
     - state saved
     - both engines
   * - MF
     - 8
     - 1
     - 1
     - 20
   * - TIMING
     - 2
     - 3
     - 3
     - 16
   * - EQ
     - 3
     - 13
     - 13
     - 58
   * - CARRIER
     - 2
     - 3
     - 3
     - 16
   * - FRAME
     - 6
     - 10
     - 10
     - 52

The EQ stage exceeds the 12 state words per job that the store is sized for, but its 29 accesses per
engine and job stay within the 32 slots, and both engines together need 58 of the 64 (Equalizer stage,
Context swap). The CARRIER counts are those of a build with OQPSK; without it the stage loads and saves
two state words.

Verification
------------

The unit testbench in ``dv/unit/ctx`` drives both engines and the register port of a 16-carrier store and
checks every response against a model of every word kept by physical copy. Errors are injected by
flipping bits of the code words in the macro models.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - run
     - checks
   * - init
     - no ready before the sweep ends; every word reads as zero without sbe, dbe or unknown bits, again
       after a reset in the middle of traffic
   * - traffic
     - 40,000 cycles of random reads and writes from both engines with random stalls and register reads
       and strobed writes, data, order and a latency of three to five cycles for every response, with
       both direct and held reads seen
   * - swap
     - both engines issue 8 configuration loads, 12 state loads and 12 saves on every bank in the same
       cycle: both are accepted within 64 cycles, with a register read and a copy-back waiting behind
       them
   * - progress
     - engines request on every bank in every cycle: register reads answer within 69 cycles and writes
       within 134
   * - flip
     - flip at once, flip held while the carrier is owned (the owning job reads the old copy), flip at a
       release and grant in one cycle, a request dropped before the flip and one dropped during the
       copy-back, four carriers at once under traffic, and the shadow equal to the active set after each
       copy-back
   * - ecc
     - single-bit errors at every seventh code bit of a state word, single-bit errors in active and shadow
       configuration words and in a word read by the copy-back (corrected, counted, written back),
       double-bit errors in state, configuration and shadow words and during a copy-back, repair of a
       shadow word by writing both halves, and the clear

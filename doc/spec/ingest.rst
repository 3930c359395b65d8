Ingest
======

nzc_ingest takes the 900 MSps input as one AXI4-Stream beat of two complex samples a cycle, removes DC,
flags and counts overrange samples and stream gaps, measures wideband power and owns the 64-bit timestamp.
It broadcasts one beat a cycle to every tuner, seven cycles after the beat arrived. The input is never
stalled.

Cycles are counted from the first cycle in which ``rst_n``, the synchronized reset, is high (cycle 0). Beat
c is the value of ``s_axis_tdata`` and ``s_axis_tvalid`` in cycle c. Every unit of the block leaves reset
in the same cycle, because they share the synchronized reset.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 26 8 66

   * - port
     - dir
     - meaning
   * - ``s_axis_tdata``
     - in
     - I0 [15:0], Q0 [31:16], I1 [47:32], Q1 [63:48], two's complement, sample 0 first in time
   * - ``s_axis_tvalid``
     - in
     - a beat is present; a cycle without it is a stream gap
   * - ``s_axis_tready``
     - out
     - equal to ``rst_n``, so it is high in every cycle out of reset and low in reset
   * - ``regs_ingest_cfg``
     - in
     - ``dc_enable``, ``dc_shift``, ``power_window_log2``, ``ovr_level``
   * - ``regs_ingest_clear``
     - in
     - one-cycle pulse that clears ``ovr_count`` and ``gap_count``
   * - ``ingest_tuner_beat``
     - out
     - ``smp[0]``, ``smp[1]`` (``re`` is I, ``im`` is Q), ``ovr[1:0]``, ``gap``
   * - ``ingest_all_timestamp``
     - out
     - timestamp of ``ingest_tuner_beat.smp[0]``
   * - ``ingest_regs_stat``
     - out
     - ``dc``, ``power``, ``ovr_count``, ``gap_count``
   * - ``ingest_regs_gap``
     - out
     - high for one cycle with the first beat of every stream gap
   * - ``ingest_regs_sat``
     - out
     - number of values saturated by DC removal in the beat on ``ingest_tuner_beat``, 0 to 4

Beats and timing
----------------

The beat of cycle c leaves on ``ingest_tuner_beat`` in cycle c + 7, and ``ingest_regs_gap`` and
``ingest_regs_sat`` belong to that beat. In cycles 0 to 6 the output carries fill beats with ``gap`` set,
zero samples and clear ``ovr`` bits. Fill beats are not counted as gaps, do not pulse
``ingest_regs_gap`` and are not measured.

``ingest_all_timestamp`` is 2t in cycle t, modulo 2^64. It counts input sample periods, and the value in
a cycle is the timestamp of ``smp[0]`` of the beat on the output in that cycle (``smp[1]`` is one later).
It advances by two every cycle out of reset whether or not a beat arrived, so a gap shows as a jump of
the timestamps between valid beats.

When ``s_axis_tvalid`` is low in cycle c, beat c is a gap beat. It leaves with ``gap`` set, zero samples,
clear ``ovr`` bits and no saturation, whatever ``s_axis_tdata`` held. Beat c starts a gap when it is a gap
beat and either c = 0 or beat c - 1 was valid. ``gap_count`` counts gap starts (runs of gap beats), not
gap cycles.

In reset, ``s_axis_tready`` is low, the output beat is a fill beat, ``ingest_all_timestamp``,
``ingest_regs_gap``, ``ingest_regs_sat`` and every field of ``ingest_regs_stat`` are zero, and the DC
estimates, power window and counters return to their reset values.

DC removal
----------

Each rail (I and Q) has its own estimate, computed the same way. Group m is beats 4m to 4m + 3 and holds
eight samples of the rail. Let S_m be the sum of those eight values as integers (zero for gap beats), and
let the group be complete when all four of its beats are valid. The estimate E is a signed integer in
units of 2^-16 (32 bits) with E_0 = 0, and after group m

* D_m = S_m x 2^13 - E_m, a signed 33-bit value,
* E_(m+1) = E_m + floor(D_m / 2^s) when group m is complete, else E_(m+1) = E_m,

where s is ``dc_shift`` (0 to 15) as sampled for group m (see the table of sampling cycles). Each update
moves the estimate by 2^-s of the distance to the group mean, once per eight samples, so the time
constant is about 2^(s+3) samples. E_m always lies between -2^31 and 2^31 - 2^16, so nothing wraps. The
applied estimate is R_m = floor((E_m + 2^15) / 2^16), which lies in -32768 to 32767.

Every sample x of beat c, in group m = floor(c / 4), is corrected with R_m, the estimate from the groups
before its own:

* with ``dc_enable`` set, y = x - R_m, saturated to -32768 to 32767; every value that saturates counts
  one in ``ingest_regs_sat`` for that beat;
* with ``dc_enable`` clear, y = x, and the estimate keeps running so that enabling it later starts from a
  settled value.

``ingest_regs_stat.dc`` shows the applied estimates (``re`` for I, ``im`` for Q). In cycle t it holds
R_j with j = max(0, floor((t - 6) / 4)).

Overrange
---------

Sample i of a valid beat is overrange when ``|I| >= ovr_level`` or ``|Q| >= ovr_level``, with the
magnitudes taken of the input values before DC removal as unsigned 17-bit numbers (``|-32768| = 32768``) and
``ovr_level`` unsigned. It sets ``ovr[i]`` of the beat. An ``ovr_level`` of zero marks every sample of
every valid beat.

Counters
--------

``ovr_count`` adds the number of set ``ovr`` bits of every beat on the output, and ``gap_count`` adds one
for every beat on the output that starts a gap. Both are 32 bits and saturate at 2^32 - 1. If C(t) is a
counter in cycle t and N(t) the amount to add for the beat on the output in cycle t, then
C(t+1) = min(2^32 - 1, B + N(t)), where B is 0 if ``regs_ingest_clear`` is high in cycle t and C(t)
otherwise. An event in the cycle of a clear is therefore counted after the clear.

Wideband power
--------------

Power is measured on the valid output beats (after DC removal and saturation). Gap beats and fill beats
are skipped and do not advance the window. For a valid beat, P = I0^2 + Q0^2 + I1^2 + Q1^2, an unsigned
33-bit value.

A window counter k starts at 0 after reset. For each valid beat on the output, in order:

1. if k = 0, the window sum starts at P, otherwise P is added to it (the sum is 64 bits and cannot wrap);
2. if the low W bits of k are all ones, where W is ``power_window_log2`` (0 to 31), the beat ends the
   window: the power becomes floor(sum / 2^(W + 1)) and k returns to 0;
3. otherwise k increases by one.

With a constant W, every window holds 2^W valid beats and the result is the mean of I^2 + Q^2 per sample,
rounded down. It is at most 2^31, so it fits in 32 bits. ``ingest_regs_stat.power`` takes the new
value 7 cycles after the cycle in which the window's last beat is on ``ingest_tuner_beat``, holds it until
the next window ends, and is zero until the first window ends. A clear does not touch it.

Configuration
-------------

``regs_ingest_cfg`` is registered on entry, and each field is sampled by one stage. A new setting is used
for every beat or group whose sampling cycle is at or after the cycle after it was presented.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - field
     - presented in the cycle that applies it to
   * - ``ovr_level``
     - c + 1, for beat c
   * - ``dc_shift``
     - 4m + 6, for the update after group m
   * - ``dc_enable``
     - c + 5, for beat c
   * - ``power_window_log2``
     - t + 1, for the valid beat on the output in cycle t (both the end test and the shift)

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - stage
     - work
   * - 1
     - register the beat (samples zeroed for a gap), the gap start and the group phase c mod 4
   * - 2
     - per-rail sum of the two samples, input magnitudes
   * - 3
     - group accumulation (S_m complete with beat 4m + 3), overrange compare
   * - 4 to 6
     - delay while the loop updates (difference, shift, add, rounding take one cycle each)
   * - 7
     - correction and saturation; the result is the output register
   * - power
     - four squares, two sums, the final sum, the low and high halves of the window sum, and a shift in
       two steps, one stage each

The DC loop runs once every four cycles: the difference D_m in cycle 4m + 6, the shift in 4m + 7, the
addition in 4m + 8 and the rounding in 4m + 9, so R_(m+1) is applied from cycle 4m + 10, which is the
correction cycle (c + 6) of the first beat of group m + 1.

Verification
------------

The unit test drives the input every cycle and compares every output in every cycle with a C model
written from this section, and checks the following directed cases against values computed
independently in the testbench. It runs at ``dc_shift`` and ``power_window_log2`` of 4 and 4, 0 and 0,
and 9 and 9, each on its own seed.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - case
     - checks
   * - DC step
     - the estimate settles on a constant level to within 4, then after a step it has moved by the
       first-order fraction 1 - (1 - 2^-s)^(2^s) (within 0.06) after 2^s groups, settles on the new level,
       and the output mean is below 4
   * - overrange
     - ``ovr_count`` against a count of the driven samples at or above ``ovr_level``
   * - gaps
     - single-cycle gaps, then gaps of up to 40 cycles; ``gap_count`` against the driven runs, and the
       timestamp equal to 2t in every cycle
   * - power
     - every window result against the mean computed from the output beats
   * - reset in traffic
     - reset asserted for three cycles in a valid stream, then a beat in cycle 0 that leaves uncorrected
       in cycle 7 with timestamp 14; ``s_axis_tready`` low and every output at its reset value in reset
   * - counter limits
     - counters deposited just below 2^32 - 1 stop at all ones
   * - random settings
     - 20,000 cycles of random settings, clears, gaps and full-scale spikes (saturation), against the
       model only

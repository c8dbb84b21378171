Preamble unit and delay line
============================

``pcr_pream`` sits beside the delay line, takes every converter beat of both polarizations and returns the seed, sync and no-sync events of that beat exactly ``PREAM_LAT`` = 10 clocks after the beat entered. Two delay lines of ``LAT_DELAY`` = 10 clocks in ``pcr_top`` hold the same beats, one for the symbols and phase steps and one for the sideband, and the events replace the seed, sync and no-sync fields of the sideband as the beat leaves, so the seed rides beat ``m`` into the tracker. The preamble unit and these delay lines exist only in the burst build.

The unit has ten register stages, split over three submodules and two event registers: ``pcr_pream_detect`` (stages 1 to 3), ``pcr_pream_seed`` (stages 4 to 7, the seeds alone in stage 7), ``pcr_pream_sync`` (stages 7 and 8) and the event registers of stages 9 and 10. ``pcr_pream_compress`` is the carry-save tree used for every multi-operand sum that stops at several words. The stages are clocked every cycle, as in the other units, and a bubble passes as a bubble. Every register that carries state from one beat to the next belongs to one stage and advances only when that stage holds a valid beat, so the events depend only on the sequence of valid beats. A beat with ``sb.first`` clears the state of each stage as it passes, and the clear applies to that beat.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - type
     - function
   * - ``clk_i``, ``rst_ni``
     - in
     - ``logic``
     - clock and asynchronous reset, active low
   * - ``valid_i``
     - in
     - ``logic``
     - input beat valid
   * - ``polar_i``
     - in
     - ``polar_t [NUM_POL-1:0][LANES-1:0]``
     - converter output, only the zero flag is used
   * - ``dphi_i``
     - in
     - ``logic [NUM_POL-1:0][LANES-1:0][PHASE_W-1:0]``
     - phase step of every symbol
   * - ``sb_i``
     - in
     - ``sideband_t``
     - uses ``first`` and the settings ``preamble_th``, ``sync_th``, ``sync_timeout`` and ``rate_seed``
   * - ``event_o``
     - out
     - ``burst_sb_t``
     - ``seed``, ``w_seed``, ``r_seed``, ``sync``, ``sync_lane`` and ``nosync`` of the beat that entered 10 clocks earlier, all other fields zero

``event_o`` is zero in every clock that carries no event. ``w_seed`` and ``r_seed`` are zero unless ``seed`` is set, and ``sync_lane`` is zero unless ``sync`` is set.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - stage
     - logic
     - registered
   * - 1
     - usable pairs, ``dphi(k) - dphi(k-1)`` per symbol (10 bits) and the test ``|change| < 128``, agreements of both polarizations per lane and per group of three lanes
     - lane and group counts
   * - 2
     - agreements of lanes 0 .. j for every lane j from the group and lane counts, compressed to two words, tail count less ``PREAMBLE_TH`` for every lane (10 bit)
     - count words, tail count less threshold
   * - 3
     - sign of count plus tail count less ``PREAMBLE_TH`` for every lane (one carry-save level, one 10 bit adder), first lane at the threshold, tail counts of the next beat from the final counts
     - detection, one-hot lane of ``kd``, tail counts
   * - 4
     - lane of ``kd`` and ``dphi(kd)`` of polarization 0 from the one-hot lane, position of every lane from ``kd``, ``dphi - dphi(kd)`` per symbol (10 bits), zero outside the window
     - window terms, second-half terms
   * - 5
     - two trees of ``2*LANES + 1`` operands, compressed to six words each
     - term words
   * - 6
     - accumulators (carry-save levels), step estimate less 128 (carry-save levels beside the accumulators, one 17 bit adder)
     - window sums in carry-save form, step estimate
   * - 7
     - ``w_seed`` and ``r_seed`` from the window sums (one 17 bit adder each), and the quadrant step of every symbol from an 8 bit compare and a 2 bit difference, correlation popcount of 128 bits at every end lane down to six words, searched lanes from the timeout
     - seeds, statistics as six words, searched lanes
   * - 8
     - sign of the statistic less ``SYNC_TH`` (carry-save levels, one 10 bit adder), first searched lane at the threshold, timeout
     - ``event_o``

No stage holds a wide tree behind a carry chain longer than a byte, and every tree that cannot finish in one clock stops at a few words, which the next stage adds with the operands it has to add anyway. Stage 7 replaces the 10 bit subtraction ahead of the correlation tree by a compare of the low bytes, whose borrow enters a 2 bit difference of the top bits.

The z terms are never formed. ``wrap10(z(k) - z(k-1))`` equals ``wrap10(dphi(k) - dphi(k-1))`` and ``wrap10(z - zb)`` equals ``wrap10(dphi - dphi(kd))``, so stages 1 and 4 subtract phase steps directly, and ``zb`` is ``dphi(kd)`` with its top bit inverted.

Detection
---------

``C(k)`` is split at the beat boundary. Stage 1 counts the agreements of each lane and of each group of three lanes, so that stage 2 counts the agreements of lanes 0 .. j of the current beat from at most 17 operands, as two words. Stage 3 holds, for every ``c`` from 1 to 63, the tail count of the beat, which is the number of agreements in the last ``c`` symbols before the beat. Each beat forms the tail counts of the next beat from its own final counts, and for ``c`` larger than ``LANES`` from its own tail counts as well, so the window can span any number of beats. Lane j needs the tail count for ``c = 63 - j``. While the beat is in stage 2, each lane subtracts ``PREAMBLE_TH`` from its tail count, which stage 3 forms in the same clock for the beat before or holds from it, and registers the difference. A beat with ``sb.first`` takes zero for the tail count. Stage 3 adds the difference and the two count words in one carry-save level, and the sign of the 10 bit result decides. With the counts of the previous beat as operands, the test and the priority select of the first lane missed the clock by 60 ps in ``make synth``, and with the tail counts and the threshold as two further rows by 38 ps.

A search flag in stage 3 is set by ``sb.first`` and cleared by the detection, so only the first symbol of a burst at the threshold counts, and nothing is detected after reset until the first burst-start beat.

Seed
----

Stage 4 holds the position of lane 0 of the next beat relative to ``kd``, which starts at ``LANES - j(kd)`` after the detection beat and saturates above 65,664 so it never wraps. Each lane compares its position with constants to select the first half ``kd+1 .. kd+32`` and the second half ``kd+33 .. kd+64``, and terms outside the window are set to zero. Stage 5 compresses the terms of both halves and the terms of the second half to six words each (one level of counters fewer than four words, which missed the clock by 22 ps in ``make synth``). Every term enters its tree as ``term + 512``, a 10 bit number without sign, and one constant operand subtracts ``2*LANES*512`` again, so the upper columns of the trees hold no sign extensions. A term outside the window is zero and enters as 512 like any other. Stage 6 adds the words into two accumulators, which are kept in carry-save form, 18 bits wide, so no carry runs through the one-beat loop. The detection beat starts both accumulators from zero, and the sums stay constant after the window until the next detection.

The results are formed from the sums after the beat:

* the step estimate less 128, bits 7 .. 16 of ``(zb << 7) + S1 + S2 - (128 << 7)``, in stage 6, because the sync search needs it for the same beat. Its tree takes the words and the accumulators of the beat rather than the new accumulator rows, which saves a level of counters in front of its adder,
* ``w_seed = ((zb << 7) + S1 + S2) << 7`` in stage 7, since only bits 0 .. 16 of the inner sum reach the 24 bit result,
* ``r_seed = (6*S2 - 3*(S1 + S2)) << 11`` in stage 7, which is ``((S2 - S1) << 12) + ((S2 - S1) << 11)`` modulo 2^28, or zero without ``rate_seed``.

The seeds of stage 7 are computed from the accumulators in the clock after the beat left stage 6, before the next beat can change them. The seed flag marks the beat that holds ``kd + 64``.

Sync search
-----------

Stage 7 forms ``o(k)`` as the top two bits of ``dphi(k)`` less the step estimate less 128 and keeps two bits per symbol, ``o = 1`` and ``o = 3``. Symbols before ``kd + 65`` give zero on both. A 63 symbol history per polarization, cleared on ``sb.first``, supplies the symbols before the beat. For end lane j, tap i reads the ``o = 3`` bit of symbol ``k - 63 + i`` when bit i of the sync constant is 1 and the ``o = 1`` bit otherwise, so the taps are wires and the 128 bits go straight into a carry-save tree. The tree stops at six words of 8 bits, which saves three levels in stage 7. Every partial sum of the tree is at most 128, so the words never overflow, and stage 8 adds them together with the complement of ``SYNC_TH`` and takes the sign.

A lane is searched when its position lies in ``kd + 65 .. kd + 64 + SYNC_TIMEOUT``. Stage 7 forms ``64 + SYNC_TIMEOUT`` less the position of lane 0 once per beat, and each lane compares it with its own index. Stage 8 sets ``sync`` at the first searched lane whose statistic reaches ``SYNC_TH`` and ``nosync`` on the beat whose lane holds ``kd + 64 + SYNC_TIMEOUT`` when no lane found the sync word. A done flag, cleared by ``sb.first``, blocks every event after a sync or no-sync until the next burst.

The seed event of a burst never comes after its sync or no-sync event, and both can fall on beat ``m``. With ``SYNC_TIMEOUT`` = 0 no symbol is searched and the no-sync event falls on beat ``m``.

Delay line
----------

``pcr_delay`` delays a beat by a number of clocks, counted in clocks so that bubbles change nothing, and the frequency tracker chapter describes it. In the burst build the line of symbols and phase steps holds 3,168 bits per beat at 48 lanes and goes through the memory wrapper, and the line of the sideband (294 bits) stays in registers. ``PREAM_LAT`` equals ``LAT_DELAY``, which an elaboration check enforces, so the events meet their beat at the output of the line. The fields that the preamble unit owns are cleared there and the event is ORed in, which is exact because the unit leaves every other field of the event zero.

Checks
------

.. list-table::
   :header-rows: 1

   * - assertion
     - module
     - property
   * - ``event_on_beat_a``
     - ``pcr_pream``
     - an event is only present for a valid beat at depth ``PREAM_LAT``
   * - ``event_fields_a``
     - ``pcr_pream``
     - the fields that other units own are zero
   * - ``found_once_a``
     - ``pcr_pream_detect``
     - the search ends with the detection
   * - ``search_hold_a``, ``window_hold_a``, ``state_hold_a``, ``sums_hold_a``
     - all submodules
     - state changes only on valid beats of its stage
   * - ``halves_apart_a``
     - ``pcr_pream_seed``
     - no lane is in both halves of the seed window
   * - ``expire_once_a``
     - ``pcr_pream_sync``
     - at most one lane of a beat holds the timeout symbol
   * - ``event_single_a``
     - ``pcr_pream_sync``
     - sync and no-sync never meet
   * - ``word_sum``
     - ``pcr_pream_compress``
     - the compressed words add up to the plain sum of the operands
   * - ``earliest_one_a``
     - ``pcr_pream_detect``
     - at most one lane is marked as ``kd``
   * - ``valid_kept_a``, ``bubble_kept_a``, ``beat_kept_a``
     - ``pcr_delay``
     - a beat leaves exactly ``DEPTH`` clocks after it entered, unchanged, and a bubble as a bubble

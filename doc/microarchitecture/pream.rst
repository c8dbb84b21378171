Preamble unit and delay line
============================

``pcr_pream`` sits beside the delay line, takes every converter beat of both polarizations and returns the seed, sync and no-sync events of that beat exactly ``PREAM_LAT`` = 10 clocks after the beat entered. Two delay lines of ``LAT_DELAY`` = 10 clocks in ``pcr_top`` hold the same beats, one for the symbols and phase steps and one for the sideband, and the events replace the seed, sync and no-sync fields of the sideband as the beat leaves, so the seed rides beat ``m`` into the tracker. The preamble unit and these delay lines exist only in the burst build.

The unit has ten register stages, split over four submodules and two event registers: ``pcr_pream_detect`` (stages 1 to 3), ``pcr_pream_seed`` (stages 4 to 7, the steps of both references in stage 4 and ``w_sync`` in stage 7), ``pcr_pream_sync`` (stages 7 and 8), ``pcr_pream_fit`` (stages 5 to 9, with the trees of ``pcr_pream_fit_tree``) and the event registers of stages 9 and 10. ``pcr_pream_compress`` is the carry-save tree used for every multi-operand sum that stops at several words. The stages are clocked every cycle, as in the other units, and a bubble passes as a bubble. Every register that carries state from one beat to the next belongs to one stage and advances only when that stage holds a valid beat, so the events depend only on the sequence of valid beats. A beat with ``sb.first`` clears the state of each stage as it passes, and the clear applies to that beat.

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
     - converter output, only the zero and saturation flags are used
   * - ``dphi_i``
     - in
     - ``logic [NUM_POL-1:0][LANES-1:0][PHASE_W-1:0]``
     - phase step of every symbol
   * - ``sb_i``
     - in
     - ``sideband_t``
     - uses ``first``, ``burst.open_lane`` of the burst-start beat, ``burst.gate_close`` and ``burst.gate_close_lane`` of the closing beat, and the settings ``preamble_th``, ``sync_th``, ``sync_timeout`` and ``rate_seed``
   * - ``cut_i``
     - in
     - ``logic``
     - the ingress's ``cut_o``, set in the slot after the last beat of a run that a disable ends, ``LAT_CORDIC`` clocks before that slot reaches this unit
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
     - kept and clean symbols, pairs and pairs of pairs, the class of each, ``dphi(k) - dphi(k-1)`` per symbol (10 bits) and the test ``|change| < 128``, agreements of both polarizations per lane (a lone polarization counted twice) and per group of three lanes
     - lane and group counts, usable pairs
   * - 2
     - agreements of lanes 0 .. j for every lane j from the group and lane counts, compressed to two words, tail count less ``PREAMBLE_TH`` for every lane (10 bit), or less 511 for a lane after a gate close
     - count words, tail count less threshold
   * - 3
     - sign of count plus tail count less ``PREAMBLE_TH`` for every lane (one carry-save level, one 10 bit adder), first lane at the threshold, tail counts of the next beat from the final counts
     - detection, one-hot lane of ``kd``, tail counts
   * - 4
     - lanes of ``kd`` and of the fit anchor ``g + 32`` and the base phase of each (one-hot select), position of every lane from ``kd``, steps ``t`` about both bases (10 bit differences, one 11 bit adder), window of the mean, beat count of the fit, seed beat and the lane of ``e`` (one 6 bit compare)
     - steps of the mean and of the fit, fit controls, lane of ``e``
   * - 5
     - tree of ``LANES + 1`` operands for the mean, compressed to six words, and the rotator of the fit steps into a virtual beat (six levels of 2:1 multiplexers)
     - mean words, virtual beat
   * - 6
     - accumulator of the mean (carry-save levels), step estimate less 128 (carry-save levels beside the accumulator, one 17 bit adder), first levels of the ``Nw`` and ``Nr`` trees
     - mean sum in carry-save form, step estimate, 18 words of each fit tree
   * - 7
     - ``w_sync`` from the mean sum (one 17 bit adder), and the quadrant step of every symbol from an 8 bit compare and a 2 bit difference, correlation popcount of 128 bits at every end lane down to six words, searched lanes from the timeout and the gate close, rest of the fit trees with the sums of the earlier virtual beats
     - ``w_sync``, statistics as six words, searched lanes, fit sums in carry-save form
   * - 8
     - sign of the statistic less ``SYNC_TH`` (carry-save levels, one 10 bit adder), first searched lane at the threshold, timeout, end of the search, scale of both fit sums (carry-save levels), carries out of the bits below both seeds (one 27 bit and one 13 bit adder)
     - sync and no-sync events, end of the search and its lane, scaled sums in carry-save form
   * - 9
     - final adders of ``w_seed`` (24 bits) and ``r_seed`` (28 bits), each with the carry from below, end lane against the lane of ``e`` (one 6 bit compare)
     - fit seeds, events of stage 8, end before ``e``
   * - 10
     - choice between the fit and ``w_sync`` by ``rate_seed``, cancel of the seed by an end of the search before ``e``
     - ``event_o``

No stage holds a wide tree behind a carry chain longer than a byte, and every tree that cannot finish in one clock stops at a few words, which the next stage adds with the operands it has to add anyway. Stage 7 replaces the 10 bit subtraction ahead of the correlation tree by a compare of the low bytes, whose borrow enters a 2 bit difference of the top bits.

The z terms are never formed. ``wrap10(z(k) - z(k-1))`` equals ``wrap10(dphi(k) - dphi(k-1))`` and ``wrap10(z - zd)`` equals ``wrap10(dphi - dphi(kd))``, so stages 1 and 4 subtract phase steps directly. Each reference (``zd`` at ``kd``, ``zf`` at ``g + 32``) is held as its base phase, the ``dphi`` of the first usable polarization of its symbol, or 512 when neither pair is usable, and the reference itself is the base phase with its top bit inverted.

A polarization that is not in the class of its pair is stood in for by the other one wherever the two are combined: the agreement bits of stage 1, the deviations of the steps in stage 4 and the quadrant bits of stage 7 take the other polarization's value, and both take zero when neither is in the class. The sums and the statistic then count a lone polarization twice, as the rule asks, with no change to the widths of the trees.

Detection
---------

``C(k)`` is split at the beat boundary. Stage 1 counts the agreements of each lane and of each group of three lanes, so that stage 2 counts the agreements of lanes 0 .. j of the current beat from at most 17 operands, as two words. Stage 3 holds, for every ``c`` from 1 to 63, the tail count of the beat, which is the number of agreements in the last ``c`` symbols before the beat. Each beat forms the tail counts of the next beat from its own final counts, and for ``c`` larger than ``LANES`` from its own tail counts as well, so the window can span any number of beats. Lane j needs the tail count for ``c = 63 - j``. While the beat is in stage 2, each lane subtracts ``PREAMBLE_TH`` from its tail count, which stage 3 forms in the same clock for the beat before or holds from it, and registers the difference. A beat with ``sb.first`` takes zero for the tail count. Stage 3 adds the difference and the two count words in one carry-save level, and the sign of the 10 bit result decides. With the counts of the previous beat as operands, the test and the priority select of the first lane missed the clock by 60 ps in ``make synth``, and with the tail counts and the threshold as two further rows by 38 ps.

Stage 1 forms the classes of the preamble rules from the zero and saturation flags and ``open_lane`` of the burst-start beat. Four flags per polarization carry them across the beat boundary (kept and clean for the last symbol and for the last pair), and a burst-start beat ignores them, so its lane 0 has no usable pair.

A search flag in stage 3 is set by ``sb.first`` and cleared by the detection, so only the first symbol of a burst at the threshold counts, and nothing is detected after reset until the first burst-start beat. A gate close and a cut also clear it (see End of the search).

Mean step
---------

Stage 4 holds the position of lane 0 of the next beat relative to ``kd``, which starts at ``LANES - j(kd)`` after the detection beat and saturates above 65,664 so it never wraps. Each lane compares its position with constants to find the window ``kd+1 .. kd+64``, and steps outside the window enter as zero. Stage 5 compresses the steps to six words. Every step enters its tree as ``t + 1024``, an 11 bit number without sign, and one constant operand subtracts ``LANES*1024`` again, so the upper columns of the tree hold no sign extensions. Stage 6 adds the words into an accumulator, kept in carry-save form, 18 bits wide, so no carry runs through the one-beat loop. The detection beat starts it from zero, and the sum stays constant after the window until the next detection.

The results are formed from the sum after the beat:

* the step estimate less 128, bits 7 .. 16 of ``(zd << 7) + S - (128 << 7)``, in stage 6, because the sync search needs it for the same beat. Its tree takes the words and the accumulator of the beat rather than the new accumulator rows, which saves a level of counters in front of its adder,
* ``w_sync = ((zd << 7) + S) << 7`` in stage 7, since only bits 0 .. 16 of the inner sum reach the 24 bit result.

Fit
---

The fit window ``i = 1 .. 96`` is fixed to the gate opening, symbols ``g + 33 .. g + 128`` of the burst, so its place in the beats is known on the burst-start beat. Stage 4 counts the beats of the burst and finds the beat and lane of the anchor ``g + 32`` (beat ``32 / LANES`` or the next, lane ``(g + 32) mod LANES``), takes ``zf`` there and forms the fit step of every lane about it. The window then covers whole virtual beats of ``LANES`` steps, each made of the lanes after the anchor lane in one beat and the lanes up to it in the next. The beat that completes virtual beat ``v`` is a turn beat, and stage 5 rotates its steps together with those of the beat before by the anchor lane plus one, so that lane ``j`` of the virtual beat holds step ``i = v*LANES + j + 1``. At 48 lanes there are two virtual beats.

Every step then has a constant weight in each virtual beat, ``(i-1)(97-i)(475i - 18669)`` for ``Nw`` and ``(i-1)(i-49)(97-i)`` for ``Nr``. ``pcr_pream_fit_tree`` writes each weight in non-adjacent form with a function that runs at elaboration and gives every nonzero digit one operand, the step shifted by the digit's position and complemented for a negative digit. An operand position serves the same lane in every virtual beat, so a lane has as many operands as its largest digit count and a one-hot select of the virtual beat picks the shifted step of its own digit, or zero. At 48 lanes this is 439 operands for ``Nw`` and 261 for ``Nr``. The steps enter as ``t + 1024`` as in the mean, and one operand per virtual beat holds the constant that removes the offsets of all its digits.

Stage 6 runs the first levels of both trees down to 18 words, and stage 7 adds those words to the carry-save sums of the earlier virtual beats (none for the first). The sums are not added out. ``Nw`` runs modulo 2^51 and ``Nr`` modulo 2^41, the widths of the scaled products, so stage 8 scales the two carry-save words directly: ``Nw*1619 + (zf << 41)`` and ``Nr*759`` as sums of shifted words and complements (the non-adjacent digits of 1619 and 759), and ``w_seed`` and ``r_seed`` are bits 27 .. 50 and 13 .. 40 of the final sums. Stage 8 also adds the bits below each seed, so that stage 9 adds only the seed bits and the carry out of them. Adding ``zf << 41`` before the shift is exact, because it is a multiple of 2^27.

The fit sums are set to zero when a burst-start beat passes stage 7, and no turn beat of a burst reads the rotator's last beat before the burst began.

Seed event
----------

The seed falls on ``e = max(kd + 64, g + 128)``, so stage 4 marks the first beat of the burst in which the mean window and the fit window have both ended, after a detection. The scaled fit sums do not change after the last turn beat, so a seed beat after it reads the same result. Stage 4 also gives the lane of ``e`` in the seed beat, the lane of ``kd + 64`` or of ``g + 128``, whichever window ends last, or the later lane when both end in that beat. With ``rate_seed`` set the event carries the fit seeds, and otherwise ``w_sync`` and a zero ``r_seed``. A seed is dropped in stage 10 when the search of its burst has ended before ``e`` (see End of the search).

Sync search
-----------

Stage 7 forms ``o(k)`` as the top two bits of ``dphi(k)`` less the step estimate less 128 and keeps two bits per symbol, ``o = 1`` and ``o = 3``. Symbols before ``kd + 65`` give zero on both, and a polarization outside the class of its pair takes the bits of the other one. A 63 symbol history per polarization, cleared on ``sb.first``, supplies the symbols before the beat. For end lane j, tap i reads the ``o = 3`` bit of symbol ``k - 63 + i`` when bit i of the sync constant is 1 and the ``o = 1`` bit otherwise, so the taps are wires and the 128 bits go straight into a carry-save tree. The tree stops at six words of 8 bits, which saves three levels in stage 7. Every partial sum of the tree is at most 128, so the words never overflow, and stage 8 adds them together with the complement of ``SYNC_TH`` and takes the sign.

A lane is searched when its position lies in ``kd + 65 .. kd + 64 + SYNC_TIMEOUT``. Stage 7 forms ``64 + SYNC_TIMEOUT`` less the position of lane 0 once per beat, and each lane compares it with its own index. Stage 8 sets ``sync`` at the first searched lane whose statistic reaches ``SYNC_TH`` and ``nosync`` on the beat whose lane holds ``kd + 64 + SYNC_TIMEOUT`` when no lane found the sync word. A done flag, cleared by ``sb.first``, blocks every event after a sync or no-sync until the next burst.

With ``SYNC_TIMEOUT`` = 0 no symbol is searched and the no-sync event falls on ``kd + 64``.

End of the search
-----------------

The search of a burst ends without sync on the no-sync symbol, on the gate-closing symbol of a closing beat when no earlier beat of the burst carried the sync, and on the last symbol of a run that a disable ends. The close and its lane travel with the beat through every stage. The cut enters as a slot without a beat, ``LAT_CORDIC`` clocks after ``cut_i``, which is the slot after the last beat of the run, and it is passed down with the stages of the detector.

.. list-table::
   :header-rows: 1

   * - stage
     - gate close in the beat
     - cut
   * - 2, 3
     - lanes after the close take a threshold of 511, which no count reaches, and the search flag is cleared after the beat
     - the search flag is cleared
   * - 4
     - none
     - the detection and the pending seed are cleared
   * - 7
     - lanes after the close are neither searched nor taken as the timeout symbol
     - none
   * - 8
     - the end of the search is set on the close lane, or on the no-sync lane when the timeout comes first, unless a beat before found the sync
     - none
   * - 9, 10
     - a seed is dropped after an end in an earlier beat of the burst, and after an end on a lane before ``e`` in its own beat
     - none

The threshold of 511 replaces a mask of the hits, which would lie on the path of the priority select in stage 3. It is chosen while the beat is in stage 2, beside the much later tails. The searched lanes of stage 7 take the close in the same way, so stage 8 needs no mask either. A sync on a lane up to the close of the closing beat is still given. The closing beat does not count it, so the close ends the search and cancels a seed whose ``e`` lies after the close.

The done flag of stage 8 is set by the end, so nothing of the burst is searched for after it. A seed that is still pending reaches stage 10, where a flag that records the end drops it, because stage 4 cannot know whether an earlier beat found the sync. Stage 9 compares the end lane with the lane of ``e``, so an end on ``e`` itself keeps the seed. The flag and the done flag are cleared by the next burst-start beat, and only that beat arms the search again.

A cut needs no cancel. The slot follows the last beat of the run through the pipeline and clears the search and the detection behind it, so the events of the last beat stand, a seed or sync due later is never formed, and no beat of the next run finds state of the cut burst. The drain of ``LATENCY_BURST`` + 2 clocks keeps the first beat of the next run behind the slot.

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
   * - ``found_once_a``, ``close_ends_a``
     - ``pcr_pream_detect``
     - the search ends with the detection and with a gate close
   * - ``close_lane_a``, ``sync_before_close_a``
     - ``pcr_pream_detect``, ``pcr_pream_sync``
     - a detection or sync of the closing beat lies on a lane up to the close
   * - ``cut_between_beats_a``, ``cut_clears_a``
     - ``pcr_pream_detect``, ``pcr_pream_seed``
     - the cut comes in a slot without a beat and clears the detection and the pending seed
   * - ``stop_once_a``, ``stop_on_beat_a``
     - ``pcr_pream_sync``, ``pcr_pream``
     - the end of the search sets the done flag and is carried by a valid beat
   * - ``window_after_found_a``
     - ``pcr_pream_seed``
     - the mean window never ends on the detection beat, so its end lane needs no detection lane
   * - ``search_hold_a``, ``window_hold_a``, ``state_hold_a``, ``sums_hold_a``
     - all submodules
     - state changes only on valid beats of its stage and on the cut
   * - ``part_range_a``, ``anchor_range_a``, ``rotate_range_a``
     - ``pcr_pream_seed``, ``pcr_pream_fit``
     - the virtual beat, the anchor lane and the rotation stay in range
   * - ``seed_once_a``, ``seed_on_beat_a``
     - ``pcr_pream_seed``, ``pcr_pream``
     - a burst has at most one seed, and it is carried by a valid beat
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

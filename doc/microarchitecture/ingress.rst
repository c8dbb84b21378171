Ingress
=======

``pcr_ingress`` registers the input stream, decides which beats belong to a run, aligns the two polarizations, flags saturated symbols and computes the envelope of each polarization. It also holds the run state machine and the active copy of the settings, and in the burst build the burst gate. The arithmetic is that of the Ingress section of the algorithm chapter and of the burst gate of the burst chapter, bit for bit. The unit has exactly ``LAT_INGRESS`` = 5 register stages from ``s_tdata_i`` to ``sample_o`` and ``sb_o`` in both builds, and a bubble passes as a bubble.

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
   * - ``s_tvalid_i``, ``s_tdata_i``
     - in
     - ``logic``, ``logic [LANES*40-1:0]``
     - input stream
   * - ``enable_i``
     - in
     - ``logic``
     - ``CTRL.ENABLE`` from the register block
   * - ``settings_i``
     - in
     - ``settings_t``
     - current register values
   * - ``gate_i``
     - in
     - ``gate_t``
     - current ``GATE_OPEN``, ``GATE_CLOSE`` and ``GATE_HOLD``, unused in the continuous build
   * - ``active_o``, ``draining_o``
     - out
     - ``logic``
     - state register active, and drain covering the coming edge
   * - ``gate_o``
     - out
     - ``logic``
     - gate open after the last beat that left the unit (``STATUS.GATE``), low in the continuous build
   * - ``burst_start_o``
     - out
     - ``logic``
     - one pulse per burst-start beat, with that beat on ``valid_o``, low in the continuous build
   * - ``count_valid_o``
     - out
     - ``logic``
     - one pulse per accepted beat
   * - ``sat_count_o``, ``zero_count_o``
     - out
     - ``logic [7:0]``
     - saturated and zero-magnitude symbols of that beat, both polarizations, before alignment
   * - ``valid_o``
     - out
     - ``logic``
     - output beat valid
   * - ``sample_o``
     - out
     - ``sample_t [NUM_POL-1:0][LANES-1:0]``
     - aligned symbols
   * - ``sat_o``
     - out
     - ``logic [NUM_POL-1:0][LANES-1:0]``
     - saturation flags of the aligned symbols
   * - ``sb_o``
     - out
     - ``sideband_t``
     - ``first``, ``env`` of the beat, the settings of the run or burst, and in the burst build ``gate_close``, ``gate_close_lane`` and ``sat_count``

``LANES`` must divide 48. In the continuous build ``sb_o.first`` marks beat 0 of a run and ``sb_o.burst`` is zero. In the burst build ``sb_o.first`` marks the burst-start beat, and beat 0 of a run is marked only inside the unit.

Run control
-----------

The state machine has three states: idle, active and draining. The register block loads ``CTRL`` at the edge *E* where the APB write completes, so ``enable_i`` first reads the new value at edge *E* + 1. A beat is accepted at an edge where ``s_tvalid_i`` and ``enable_i`` are high and the state is not draining. The decisions at each edge are:

.. list-table::
   :header-rows: 1

   * - state before the edge
     - condition
     - action at the edge
   * - idle
     - ``enable_i`` high
     - go active, latch ``settings_i`` into the active copy, accept the beat if ``s_tvalid_i`` is high
   * - active
     - ``enable_i`` high
     - accept the beat if ``s_tvalid_i`` is high
   * - active
     - ``enable_i`` low
     - go draining and load the drain counter with the drain length minus 2, accept nothing
   * - draining
     - counter above 0
     - decrement, accept nothing
   * - draining
     - counter 0
     - go idle, accept nothing

The drain length ``N`` is ``DRAIN_CLOCKS`` (``LATENCY_CONT`` + 2) in the continuous build and ``LATENCY_BURST`` + 2 in the burst build. For a disable write at edge *E* this gives the cycle relation of the interface chapter. The beat at *E* is the last one accepted, the state reads draining after edges *E* + 1 to *E* + ``N`` - 1 and idle after edge *E* + ``N``, no beat is accepted at edges *E* + 1 to *E* + ``N``, and a beat at edge *E* + ``N`` + 1 is accepted when ``enable_i`` is high then. An enable write at edge *E* from idle makes the state active at edge *E* + 1, where the first beat can be accepted. ``active_o`` is high while the state register is active. ``draining_o`` describes the coming edge. It is high while the state is draining and also in the clock after a disable write, where the state is still active but ``enable_i`` is low. A beat at the coming edge is accepted exactly when ``s_tvalid_i`` and ``enable_i`` are high and ``draining_o`` is low. The register block samples ``enable_i`` and ``draining_o`` one clock before a read completes, so a read that completes at edge *E* shows the state that decides the beat at edge *E* - 1.

Beat 0 of a run is the first beat accepted after the activation edge, which may come later than that edge. A flag set at activation and cleared by the first accepted beat marks it, and the flag travels with the beat. The active copy is read directly by the pipeline. It can change only at activation, which comes more than ``N`` clocks after the last accepted beat of the previous run, so every beat in the unit belongs to the run whose settings it carries. In the continuous build the active copy is placed on ``sb_o.settings``. In the burst build only its ``ALIGN`` fields are, and the other fields come from the burst settings described below.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - stage
     - logic
     - registers loaded
   * - 1
     - accept decision
     - input beat, valid, first, and in the burst build the settings and gate controls of the beat
   * - 2
     - raw saturation and zero flags, lane rotator, then ``|I|`` and ``|Q|`` (11 bit) of the aligned symbols and their compare
     - aligned beat, ``mx`` and ``mn`` per aligned symbol, raw flags
   * - 3
     - magnitude estimate ``a``, saturation flags of the aligned beat, flag counts as carry-save trees with a 7 bit final add
     - ``a`` per aligned symbol, aligned flags, ``sat_count_o``, ``zero_count_o``, ``count_valid_o``
   * - 4
     - lane sums and scaling by 57*48/LANES in carry-save form, gain of the beat, in the burst build the gate energies and their threshold compares
     - scaled sum as three rows, gain, and in the burst build the quiet and loud flags of every lane
   * - 5
     - envelope load, fast and slow updates (19 bit, one final add each) and the gain select, in the burst build the gate state machine, the burst start and the burst counts
     - ``sample_o``, ``sat_o``, ``valid_o``, envelope state, beat index, gate state, burst settings, sideband events

Stage 1 loads ``s_tdata_i`` with no logic in front of the register. The flag counts leave stage 3, so a beat accepted at edge *t* raises ``count_valid_o`` after edge *t* + 2 and the register block adds it at edge *t* + 3. The gate decides in stage 5, so a burst-start beat accepted at edge *t* raises ``burst_start_o`` after edge *t* + 4, and ``gate_o`` changes at the same edge.

Lane alignment
--------------

Each polarization is delayed by ``D`` symbols, ``D`` = min(``DELAY``, 47, ``LANES`` - 1). The rotator sees a window of the current input beat and the last ``D`` lanes of the previous valid input beat of the run (the history register), and output lane ``j`` takes window entry ``LANES + j - D``. The delay is stored at activation as a one-hot select per polarization, so every lane is a 48-input AND-OR mux with a registered select. The history register is loaded on every valid beat and is read as zero on the beat that carries the run's first flag.

Magnitude estimate
------------------

The estimate is computed on the aligned symbols, so the envelope and the gate use the same values. The rotator, the absolute values and their compare share stage 2. The maximum of three terms is found without comparing the terms. The term ``(30*mx + 12*mn) >> 5`` is at least ``mx`` exactly when ``6*mn >= mx``, and ``(25*mx + 20*mn) >> 5`` is at least the first term exactly when ``8*mn >= 5*mx``. Stage 3 evaluates both conditions beside the two sums and selects with one mux. Each condition is the sign of a sum of three rows (``mx - 6*mn - 1`` and ``8*mn - 5*mx``), taken from one level of 3:2 counters and a 15 bit carry prefix, because synthesis built the plain compares as ripple chains that set the length of the stage. The estimate is at most 720 and takes 10 bits.

Envelope
--------

Stage 4 reduces the ``LANES`` estimates of a polarization to a carry-save pair (nine levels of 3:2 counters at 48 lanes) and multiplies the pair by the constant 57*48/LANES (57 at 48 lanes, 684 at 4 lanes) in a second tree. The constant is written in non-adjacent form (57 = 64 - 8 + 1), subtracted terms enter inverted, and their +1 corrections are placed in the empty low bits of the highest term. The second tree stops at three rows, two levels at 48 lanes, so stage 4 has eleven levels of counters. The scaled sum ``X`` is below 2^21 but the rows are held on 26 bits, because the inverted rows make their sum wrap. Stage 5 uses the rows shifted right by at most 7 bits and truncated to 19 bits, where a wrap at bit 26 drops out.

Stage 5 closes the envelope loop with one carry-save reduction and one 19 bit adder for each of the three cases: the load of ``U``, the fast gain and the slow gain. The gain of the beat, registered one-hot as the beat enters stage 5, selects among the three results, so no select sits in front of the loop. With ``X = x0 + x1 + x2``, ``X >> k`` equals the sum of the three rows shifted by ``k`` plus the carry out of their low ``k`` bits, which is 0 to 2. One level of 3:2 counters on the low bits splits it into an early bit (the majority at bit ``k`` - 1), which enters the reduction, and a late bit (the carry of a six or seven bit prefix), which enters the final adder in the empty low bit of the carry row. For gain shift ``g`` and ``U = (X >> 6) << 4``, the update ``E + ((U - E) >>> g)`` is rewritten as ``E - (E >> g) + (U >> g) - b``, where the borrow ``b`` is 1 when the low ``g`` bits of ``U`` are smaller than those of ``E``. The six terms ``E``, ``~(E >> g)``, the three shifted rows and the early carry bit enter the reduction, and ``1 - b`` is the carry-in of the adder. With ``g`` = 2 the low two bits of the result depend on ``E`` alone, so they are added apart, their carry takes the empty low bit of the carry row and the late bit becomes the carry-in. The adders are written as parallel-prefix adders, because synthesis built ripple chains in the loop. Beat 0 of a run loads ``U``, beats 1 to 5 use ``g`` = 2 and later beats ``g`` = 5. A burst start loads ``U`` on the burst-start beat and again on the beat after it, and ``g`` = 2 follows for five beats. ``sb_o.env`` is bits 18 to 7 of the envelope state, which stage 5 loads together with the beat.

The beat index counts the valid beats that have left stage 5 since the last run start or burst start, saturating at 7, and a flag beside it records whether that start was a burst start. The gain of a beat entering stage 5 is taken from the index and the flag, counting the beat that leaves stage 5 in the same clock, so a burst start found in stage 5 sets the gain of the next beat although that beat has already passed stage 4.

Burst gate
----------

The gate exists only in the burst build. It works on the estimates ``a`` of the aligned symbols and follows the burst chapter, with every count and threshold taken per symbol in lane order.

Energy
  Stage 3 adds the estimates of the two polarizations of every symbol (11 bit, with a carry prefix) into registers of the gate's own, so the energy trees have half the rows and do not load the estimate registers of the lane sums. A history register holds these sums for the last 31 aligned symbols and is loaded on every valid beat in stage 4. It is cleared at activation, so the window holds zeros at a run start. For every lane a tree of 32 sums gives the energy as a carry-save pair in eight levels, and one more counter adds the threshold on 17 bits inverted. Bit 17 of the final sum plus one, taken from a carry prefix, is set exactly when the energy is at least the threshold. Stage 4 registers a loud flag (energy at least ``GATE_OPEN``) and a quiet flag (energy below ``GATE_CLOSE``) per lane, and ``GATE_HOLD`` + 1 with a mask of the lanes below it.

State
  The state register holds the mode (waiting for quiet, armed, open) and the count of consecutive quiet symbols, saturating at 2^17 - 1. Reset and beat 0 of a run start the wait with a count of zero. A lane reaches the hold when the count carried into the beat plus the quiet lanes from lane 0 reach ``GATE_HOLD`` + 1, or when the ``GATE_HOLD`` + 1 lanes up to it are all quiet. A waiting gate becomes armed at the first lane that reaches the hold, and opens at the first loud lane after that lane. An armed gate opens at its first loud lane. An open gate closes at the first lane that reaches the hold. After an opening or a closing the count restarts from the next lane.

Events per beat
  Stage 5 resolves one opening or one closing per beat. With ``GATE_HOLD`` of at least ``LANES`` - 1 the rules never give more than that, because two events are at least ``GATE_HOLD`` + 1 symbols apart. With a smaller ``GATE_HOLD`` a second change of mode in the same beat is left to the next beat, where it happens at lane 0 when that lane is still quiet. The wait that follows a closing and the armed state that follows the wait are changes of mode of this kind.

Burst start
  The beat that holds the opening lane is the burst-start beat. It sets ``sb_o.first`` and ``burst_start_o``, selects the load of ``U`` as the new envelope state, restarts the beat index, and copies the settings of the beat into the burst settings. The beat after it loads the envelope through the gain of stage 4. The settings and gate controls of every beat are sampled at the edge that accepts it and travel with it to stage 5. ``sb_o.settings`` carries the burst settings with ``delay0`` and ``delay1`` from the active copy of the run.

Closing
  The beat that holds the closing lane sets ``sb_o.burst.gate_close`` and ``sb_o.burst.gate_close_lane``.

Saturation count
  ``sb_o.burst.sat_count`` is the count of saturated input symbols, both polarizations and before alignment, from the burst-start beat up to and including the beat, saturating at 65535. The burst-start beat loads its own count, and every other valid beat adds its count.

Cross-beat state
----------------

.. list-table::
   :header-rows: 1

   * - state
     - loaded on
     - clear
   * - run state, drain counter, first flag
     - every clock
     - reset
   * - active copy, rotator select
     - activation
     - reset
   * - history (last 47 lanes of the previous input beat)
     - valid beats in stage 1
     - read as zero on a run's first beat, reset
   * - gain of the beat
     - valid beats in stage 4
     - reset
   * - beat index, burst start flag
     - valid beats in stage 5
     - restart on a run's first beat and on a burst start, reset
   * - envelope state
     - valid beats in stage 5
     - overwritten by a run's first beat and by a burst start, reset
   * - gate history (last 31 sums of both polarizations)
     - valid beats in stage 4
     - activation, reset
   * - gate mode and quiet count
     - valid beats in stage 5
     - restart on a run's first beat, reset
   * - burst settings, burst saturation count
     - burst starts, and valid beats for the count
     - reset

The data registers of the pipeline have no reset. Every valid and first bit and every register in the table above is reset.

Timing
------

Synthesis of the whole block at 48 lanes (ASAP7 slow corner, RVT cells, 1.667 ns clock) found two paths of the earlier structure too long: the lane sum of stage 4 (12 levels of counters behind the estimate registers) by 67 ps, and the envelope loop of stage 5 by 69 ps, most of it in the decode and fan-out of the encoded gain. Stage 4 now ends after eleven levels with three rows, which stage 5 takes without an extra level, the gain selects the result of the loop instead of its terms, and the loop adders and the estimate compares are written as carry prefixes.

The unit was then synthesized alone at 48 lanes with a clock on ``clk_i`` and 20 % of the period as input and output delay on every other port. The slacks are those of synthesis with an ideal clock and wires estimated by fan-out, before layout.

.. list-table::
   :header-rows: 1

   * - build
     - path
     - slack
   * - continuous, earlier structure
     - stage 5 loop, from the gain register
     - -103 ps
   * - continuous, earlier structure
     - stage 4 lane sum
     - -47 ps
   * - continuous
     - worst path (stage 2, rotator to ``mx`` and ``mn``)
     - +89 ps
   * - continuous
     - stages 3, 4 and 5
     - more than +110 ps
   * - burst
     - stage 4, gate energy to the loud and quiet flags
     - -208 ps
   * - burst
     - stage 5 gate state
     - -144 ps

The continuous build meets the clock. The burst build does not: the energy of a lane needs eight levels of counters and a 17 bit compare after the pair sums, and the gate state machine needs the flags at the start of stage 5, which together take about one stage more than ``LAT_INGRESS`` = 5 leaves after the estimate. Runs of synthesis on designs that differ only in code outside the elaborated build gave slacks up to 90 ps apart on the envelope loop before its late carry bits were moved to the final adders, so the margins above are not large. The area of the unit is 17 475 um2 in the continuous build (17 131 um2 before the change) and 21 767 um2 in the burst build.

Assertions
----------

The unit checks that the run state is legal and follows the allowed transitions, that the drain lasts exactly as above, that no beat enters while ``enable_i`` is low or the unit drains, that first flags come only with a valid beat, that the active copy and rotator select do not change while a beat is in the unit, that the select is one-hot, that the counts are at most ``2*LANES`` and zero between beats, that the history, gain, beat index and envelope state change only on valid beats, that every estimate equals the maximum of the three terms computed plainly, and that every envelope update equals ``E + ((U - E) >>> g)`` computed plainly from the three rows. Every carry-save tree checks on valid beats that its rows add up to the plain sum of its operands. In the burst build the gate checks that its history is empty on a run's first beat, its loud and quiet flags against plain energy sums, checks the mode, the count and the events of every beat against a lane-by-lane walk of the rules whenever ``GATE_HOLD`` is at least ``LANES`` - 1, and checks that the burst settings change only on a burst start and that events come only with valid beats.

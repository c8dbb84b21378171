Ingress
=======

``pcr_ingress`` registers the input stream, decides which beats belong to a run, aligns the two polarizations, flags saturated symbols and computes the envelope of each polarization. It also holds the run state machine and the active copy of the settings, and in the burst build the burst gate. The envelope is computed in ``pcr_ingress_envelope`` from the blind sample of the beat and from the decision-directed samples that ``pcr_amp`` forms beside the slicer. The arithmetic is that of the Ingress section of the algorithm chapter and of the burst gate of the burst chapter, bit for bit.

The aligned beat leaves the unit after exactly ``LAT_INGRESS`` = 5 register stages on ``valid_o``, ``sample_o`` and ``sat_o``. Its sideband leaves ``LAT_SIDEBAND`` = 10 clocks later on ``sb_valid_o`` and ``sb_o``, after stage 15, because the refined sample and the envelope update need ten stages more than the data. The converter takes the sideband in its own stage 11, so the latency of both builds does not grow. A bubble passes as a bubble on both outputs.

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
     - gate open after the last beat that left stage 9, registered once more (``STATUS.GATE``), low in the continuous build
   * - ``burst_start_o``
     - out
     - ``logic``
     - one pulse per burst-start beat, with its sideband on ``sb_valid_o``, low in the continuous build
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
   * - ``sb_valid_o``
     - out
     - ``logic``
     - sideband valid, ``valid_o`` delayed by ``LAT_SIDEBAND`` clocks
   * - ``sb_o``
     - out
     - ``sideband_t``
     - ``first``, ``env`` of the beat, the settings of the run or burst, and in the burst build ``gate_close``, ``gate_close_lane`` and ``sat_count``
   * - ``cut_o``
     - out
     - ``logic``
     - end of a run in the slot after its last beat, aligned with ``valid_o``, low in the continuous build
   * - ``dd_valid_i``, ``dd_sample_i``, ``dd_present_i``
     - in
     - ``logic``, ``logic [NUM_POL-1:0][SAMPLE_W-1:0]``, ``logic [NUM_POL-1:0]``
     - decision-directed sample of a beat and whether the beat had a usable symbol, from ``pcr_amp``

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

In the burst build the unit also marks the end of a run for the output formatter. In the clock where the state is active and ``enable_i`` is low, a beat at the coming edge would be the first one refused, and a flag set there travels down ``LAT_INGRESS`` stages to ``cut_o`` beside the data valid bits. It therefore leaves the unit in the slot that a beat accepted at edge *E* + 1 would take, one slot after the last beat of the run.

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
     - magnitude estimate ``a``, saturation and usable flags of the aligned beat, flag counts as carry-save trees with a 7 bit final add
     - ``a`` per aligned symbol, aligned flags, ``sat_count_o``, ``zero_count_o``, ``count_valid_o``
   * - 4
     - substitution of unusable symbols, in the burst build the pair sums of the gate
     - substituted ``a``, own ``a`` and saturation flags, pair sums
   * - 5
     - lane sum ``S`` and threshold sum ``R`` (carry-save pairs), gate energies
     - ``sample_o``, ``sat_o``, ``valid_o``, sum rows, clipped flag, energy pairs
   * - 6
     - blind sample ``u``, final add of ``S``, first thresholds from ``R``, gate threshold compares
     - ``u``, ``S``, first thresholds, loud and quiet flags
   * - 7
     - first step: ring classes and masked lane sums, gate lane positions
     - ``A_in`` and ``A_out`` rows, lane positions of the gate
   * - 8
     - first step: weighted sum (carry-save pair), gate tables per lane
     - weighted rows, tables of the gate
   * - 9
     - first step: final add and limit, gate state
     - ``v1``, gate mode, count and events
   * - 10
     - second thresholds from ``v1``
     - second thresholds, burst start for ``burst_start_o``
   * - 11
     - second step: ring classes and masked lane sums
     - ``A_in`` and ``A_out`` rows
   * - 12
     - second step: weighted sum (carry-save pair)
     - weighted rows
   * - 13
     - second step: final add and limit
     - ``v``
   * - 14
     - ``v`` and ``u`` held
     - ``v``, ``u``
   * - 15
     - envelope update, queue read, burst start, burst settings and counts
     - envelope state, ``sb_o``, ``sb_valid_o``

Stage 1 loads ``s_tdata_i`` with no logic in front of the register. The flag counts leave stage 3, so a beat accepted at edge *t* raises ``count_valid_o`` after edge *t* + 2 and the register block adds it at edge *t* + 3. The gate decides in stage 9 and the burst start is registered in stage 10, so a burst-start beat accepted at edge *t* raises ``burst_start_o`` after edge *t* + 9, and ``gate_o`` changes at the same edge.

Lane alignment
--------------

Each polarization is delayed by ``D`` symbols, ``D`` = min(``DELAY``, 47, ``LANES`` - 1). The rotator sees a window of the current input beat and the last ``D`` lanes of the previous valid input beat of the run (the history register), and output lane ``j`` takes window entry ``LANES + j - D``. The delay is stored at activation as a one-hot select per polarization, so every lane is a 48-input AND-OR mux with a registered select. The history register is loaded on every valid beat and is read as zero on the beat that carries the run's first flag.

Magnitude estimate
------------------

The estimate is computed on the aligned symbols, so the envelope and the gate use the same values. Stage 3 also flags each aligned symbol as usable when it is neither saturated nor zero (I = Q = 0), and zeros that the alignment inserts at a run start are therefore not usable. The rotator, the absolute values and their compare share stage 2. The maximum of three terms is found without comparing the terms. The term ``(30*mx + 12*mn) >> 5`` is at least ``mx`` exactly when ``6*mn >= mx``, and ``(25*mx + 20*mn) >> 5`` is at least the first term exactly when ``8*mn >= 5*mx``. Stage 3 evaluates both conditions beside the two sums and selects with one mux. Each condition is the sign of a sum of three rows (``mx - 6*mn - 1`` and ``8*mn - 5*mx``), taken from one level of 3:2 counters and a 15 bit carry prefix, because synthesis built the plain compares as ripple chains that set the length of the stage. The estimate is at most 720 and takes 10 bits.

Envelope
--------

The envelope of each polarization is computed in ``pcr_ingress_envelope`` from the estimates and usable flags of stage 3. Its submodule ``pcr_ingress_sample`` forms the blind and the refined sample of every beat (stages 4 to 14), and ``pcr_ingress_envelope`` itself holds the beat index, the queue of decision-directed samples and the update of stage 15.

Substitution
  Stage 4 replaces the estimate of every unusable symbol by the estimate of the lowest usable lane above it, and lanes above the last usable lane take the lowest usable lane of the beat. ``pcr_substitute`` finds these lanes with a parallel suffix scan of (found, value) pairs in six levels of muxes at 48 lanes, and one more mux wraps the lanes above the last usable one. It also reports whether the beat has a usable symbol at all. The same module serves ``pcr_amp``.

Blind sample
  Stage 5 reduces the substituted estimates to a carry-save pair in nine levels of 3:2 counters. Stage 6 multiplies the pair by 57*48/LANES in ``pcr_ingress_scale``, which writes the constant in non-adjacent form, enters subtracted rows inverted and adds their +1 corrections as one constant operand. One 22 bit adder then gives ``57*S``, and bits 20 to 6 are ``u``. Stages 7 to 14 only hold ``u``.

Refined sample
  Stage 5 also reduces the threshold terms, which take the own estimate of a saturated lane and the substituted one otherwise, and registers whether the beat has a saturated symbol. Stage 6 forms ``S`` with a 22 bit adder and the first thresholds with ``pcr_ingress_scale`` and one 24 bit adder each. Each step then takes three stages. The first compares every lane with the two thresholds and reduces the masked estimates of ``A_in`` and ``A_out`` (16 bits at 48 lanes) to five rows each in six levels of counters. The second scales ``S``, ``A_in`` and ``A_out`` by 107, 136 and 26 (times 48/LANES) and compresses the scaled rows, the ``A_out`` rows inverted with 2 added, to one pair. With the masked sums reduced to pairs, the compares and nine levels missed the clock by 112 ps in a synthesis of the burst ingress at 48 lanes (``make synth-one`` with ``TOP=pcr_ingress``), and the reduction to five rows has not been synthesized yet. The third adds the pair on 24 bits and limits bits 23 to 7 to 32767. Stage 10 forms the three thresholds of the second step from ``v1`` (factors 294, 473 and 426) with one 24 bit adder each. The second step runs twice side by side, with the midway outer threshold (473) and with the lower one (426), on the same inner threshold. Its compare stage also registers whether any lane reaches the midway threshold, and that flag selects between the two results as they leave stage 13, behind the sample registers. The substituted estimates are copied from stage 5 to stage 10 for the compares (5,760 bits of flops at 48 lanes). The gate finds the opening lane in stage 9, after the substitution and the lane sums, so the samples of a burst-start beat that opens above lane 0 contain the guard ahead of the opening. The update and ``pcr_amp`` drop them.

Burst events
  The gate decides in stage 9. Its opening, opening lane, close and close lane travel with their beat to stage 14, so the burst start clears the envelope on its own beat. The guard input of the update is the opening of the beat with a lane other than 0, formed there from these registers. ``burst_start_o`` and ``gate_o`` keep the gate's timing.

Update
  Stage 15 keeps the 19 bit state ``E`` per polarization and a beat index that counts valid beats from the clear and stops at ``ENV_LAG``. The clear is beat 0 of a run or the burst start of the gate. The fast gain runs on beats 1 to 5 of a run, and on beats 2 and 3 of a burst, which loads on its beats 0 and 1. The beat sample is ``u`` for QPSK and for a burst beat of 16-QAM without a saturated symbol, and ``v`` otherwise. Only a clear can change the mode that the index gives, the burst flag or the modulation, so each update registers them for the next beat. The sample in front of the adders is selected by these registered copies alone, and the clear, the burst flag of the gate and the modulation of the beat select only the loaded value after the adders. With the live burst flag in front of the adders, a synthesis of the envelope alone (``make synth-one TOP=pcr_ingress_envelope RTL_F=rtl/pcr_ingress_envelope.f SYN_SDC=syn/pcr_ingress_envelope.sdc SYN_PARAMS='LANES=48 BURST=1'``, which puts 333 ps on every input) missed the clock by 156 ps from the clear, and with the live modulation by 169 ps. With the registered copies it met with 20.5 ps to spare in the netlist report, on the update from ``next_decided_q``, and the refinement's compare stage had 33 ps. The update ``E + ((U - E) >>> g)`` is written as ``(U + (2^g - 1)*E) >> g``, which equals it for integers. Each gain has one level of 3:2 counters on ``U``, ``E << g`` and ``~E`` and one adder with carry-in 1, 21 bits for ``g`` = 2 and 24 bits for ``g`` = 5, and the mode selects among the load, the two sums and the held state. The guard clears the usable flag of a load, so a burst-start beat that opens above lane 0 loads 0 and the load of the next beat sets the envelope. The guard reaches that final select and never the adders. ``sb_o.env`` is bits 18 to 7 of the state.

Decision-directed samples
  ``pcr_amp`` sits beside the slicer. It carries ``rho`` and the saturation and zero flags of every symbol through ``LAT_SLICE`` stages, in step with the slicer, and then has ``LAT_AMP`` = 4 stages of its own: the ring of the slicer's nibble with the substitution, three masked lane sums of ``rho`` per polarization as carry-save pairs, the weighted sum ``181*P_in + 81*P_mid + 60*P_out`` (each factor times 48/LANES) as a carry-save pair, and one 24 bit adder with the shift by 6 and the limit at 32767. The weighted sum and its adder in one stage missed the clock by 114 ps (continuous build) and 153 ps (burst build) in ``make synth``. It also hands the delayed saturation flags to the output formatter, which clears the reliability of those symbols. For the beat with ``sb.first`` and a nonzero ``sb.burst.open_lane`` at the slicer output, the top asserts ``guard_i``, and the first stage registers the beat as having no usable symbol, so ``present_o`` is low and the update of beat ``ENV_LAG`` of the burst holds the envelope. The continuous build ties the guard low.

Queue
  A sample returns to the envelope ``RETURN`` = ``LAT_CORDIC`` + ``LAT_DELAY`` (burst build only) + ``LAT_CFO`` + ``LAT_MSDD`` + ``LAT_SLICE`` + ``LAT_AMP`` + 1 - ``LAT_SIDEBAND`` clocks after the update of its beat. It waits in a queue of ``ENV_LAG`` entries (72 entries of two 16 bit samples with their usable bit, 2,304 bits of flops behind the memory wrapper) until the update of the beat ``ENV_LAG`` valid beats later pops it. The read address runs one pop ahead, so the head is registered before its beat arrives. The envelope stops elaboration unless ``ENV_LAG`` is at least ``RETURN`` + 2. Because of that, the entry that a pop needs was written at least two clocks earlier whatever the bubbles, and the queue never holds more than ``ENV_LAG`` entries. A clear empties the queue and drops every sample that returns within ``RETURN`` - 1 clocks after it, because those samples belong to beats before the clear. The queue is read on every beat from ``ENV_LAG`` on and in QPSK too, so the pointers never depend on the modulation.

Burst gate
----------

The gate exists only in the burst build, in ``pcr_ingress_gate``. It works on the estimates ``a`` of the aligned symbols and follows the burst chapter, with every count and threshold taken per symbol in lane order. The substitution does not apply to the gate.

Energy
  Stage 4 adds the estimates of the two polarizations of every symbol (11 bit) into registers of the gate's own, so the energy trees do not load the estimate registers, which also feed the envelope. A history register holds these sums for the last 31 aligned symbols and is loaded on every valid beat in stage 5. It is cleared at activation, so the window holds zeros at a run start. For every lane a tree of 32 sums reduces the energy to three rows in seven levels, which stage 5 registers. With the eighth level in stage 5 the tree missed the clock by 5.7 ps in ``make synth`` (burst build). In stage 6 two more levels of counters add the threshold on 17 bits inverted, and bit 17 of the final sum plus one, taken from a carry prefix, is set exactly when the energy is at least the threshold. Stage 6 registers a loud flag (energy at least ``GATE_OPEN``) and a quiet flag (energy below ``GATE_CLOSE``) per lane, and ``GATE_HOLD`` + 1 with a mask of the lanes below it.

Lane positions
  Stage 7 reduces everything that does not depend on the gate state to lane positions, with the value ``LANES`` for none: the number of leading quiet lanes, the number of trailing quiet lanes, the first lane that ends ``GATE_HOLD`` + 1 quiet lanes inside the beat, the first loud lane, the first loud lane above every lane, and ``GATE_HOLD``. Stage 8 turns them into tables with one entry per lane (whether a loud lane lies above it, and the count that an opening at the next loud lane leaves) and into the first lane that the count cannot reach, which is the smaller of the leading quiet lanes and the first quiet window. The state therefore needs no priority encoder.

State
  The state register holds the mode (waiting for quiet, armed, open) and the gap ``GATE_HOLD`` - *c* on 19 bits, where *c* is the count of consecutive quiet symbols and ``GATE_HOLD`` is that of the beat in stage 8. The count reaches the hold at the lane given by the gap, or at lane 0 once the gap is zero or negative, so stage 9 only decodes the six low bits of the gap and tests the upper bits for zero. The reached lane counts when it lies below the first lane that the count cannot reach. Otherwise the first lane that ends a quiet window is reached, if there is one. A waiting gate becomes armed at the reached lane, and opens at the first loud lane above it. An armed gate opens at its first loud lane. An open gate closes at the reached lane and is armed from the next beat, so a loud lane above the closing lane does not open it. After an opening the count restarts from the next lane, as the smaller of the trailing quiet lanes and the lanes above the opening, and a beat with a lane that is not quiet restarts it at its trailing quiet lanes. A closing and the change from waiting to armed leave the count at zero, which the armed gate does not use.

  Every value that the next gap can take is formed beside the loop from registers, and the loop only selects one. A count that restarts is at most ``LANES`` - 1, so its gap differs from the next ``GATE_HOLD`` only in the low six bits and a borrow, which picks ``GATE_HOLD`` or its upper bits less one. A beat that is quiet throughout carries the count over, and its gap is the old gap plus the step ``GATE_HOLD`` (next beat) - ``GATE_HOLD`` (this beat) - ``LANES``. The step is kept in a register that follows stages 7 and 8, and a written ``GATE_HOLD`` reaches the gap through it. When the beat of stage 7 moves to stage 8 while stage 9 holds no beat, the gap takes the step without the ``LANES`` term. The hold of stage 8 after the clock, its upper bits less one and the step are registered a clock ahead of their use, so neither the valid bits, which load every register of the stage, nor any adder lies in the loop. With a compare of the count register against a table entry per lane the loop missed the clock by 46.5 ps in ``make synth`` (burst build).

  Reset and beat 0 of a run start the wait with a count of zero (the gap is ``GATE_HOLD``), written into the state while that beat is in stage 8, which keeps the restart out of the loop. The drain before every run leaves no other beat in stage 9 then. The gap cannot overflow, because a beat that carries the count over without reaching the hold leaves the count below ``GATE_HOLD`` + ``LANES``.

Events per beat
  Stage 9 resolves one opening or one closing per beat. The rules never put an opening after a closing in the same beat, because the gate is armed only from the beat after the closing. A closing needs ``GATE_HOLD`` + 1 quiet symbols after the opening, so with ``GATE_HOLD`` of at least ``LANES`` - 1 it falls in a later beat. With a smaller ``GATE_HOLD`` it is left to the next beat, where it happens at lane 0 when that lane is still quiet.

Burst start
  The beat that holds the opening lane is the burst-start beat. The gate registers the opening for ``burst_start_o`` in stage 10, and the opening travels with the beat to stage 15, where it sets ``sb_o.first``, loads the envelope, restarts the beat index of the envelope, and copies the settings of the beat into the burst settings. The settings and gate controls of every beat are sampled at the edge that accepts it and travel with it. ``sb_o.settings`` carries the burst settings with ``delay0`` and ``delay1`` from the active copy of the run.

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
   * - beat index, next mode and burst flag of the envelope
     - valid beats in stage 15
     - restart on a run's first beat and on a burst start, reset
   * - envelope state
     - valid beats in stage 15
     - overwritten by a run's first beat and by a burst start, reset
   * - queue pointers, fill count, discard counter
     - every clock
     - a run's first beat and a burst start, reset
   * - gate history (last 31 sums of both polarizations)
     - valid beats in stage 5
     - activation, reset
   * - gate mode and gap
     - valid beats in stage 9, and the gap also when a beat enters stage 8 while stage 9 is empty
     - restart on a run's first beat in stage 8, reset
   * - burst settings, burst saturation count
     - burst starts, and valid beats for the count
     - reset

The data registers of the pipeline and the queue entries have no reset. Every valid and first bit and every register in the table above is reset.

Timing
------

The unit alone was synthesized at 48 lanes in the burst build for the ASAP7 slow corner (RVT cells, 1.667 ns clock) by ``make synth`` with ``TOP=pcr_ingress``, a file list of the unit and its submodules, ``SYN_PARAMS='LANES=48 BURST=1'`` and a constraint file that gives 20 % of the period as input and output delay on every port but the clock. The slacks are those of the netlist with an ideal clock and wires estimated by fan-out, before layout.

.. list-table::
   :header-rows: 1

   * - path
     - earlier structure
     - this structure
   * - gate energy and threshold compare
     - -208 ps
     - more than +40 ps (tree and compare in stages of their own)
   * - gate state loop, count to count
     - -144 ps
     - -154 ps
   * - envelope update loop
     - more than +110 ps
     - -11.8 ps

The unit has 177,288 cells, 23,503 flip-flops and 25,358 um2, against 21,767 um2 before, and the layout estimate of synthesis meets the clock with 7 ps to spare. The burst build does not meet the clock by the netlist figure: 7 endpoints fail, all on the count loop of the gate state and the sum of the slow envelope gain. The count loop gave -11.5 ps, -55 ps and -154 ps in three runs of synthesis on nearly the same logic, so its margin is small either way. The continuous build, which has no gate, was not synthesized alone after the change.

Assertions
----------

The unit checks that the run state is legal and follows the allowed transitions, that the drain lasts exactly as above, that no beat enters while ``enable_i`` is low or the unit drains, that first flags come only with a valid beat, that the active copy and rotator select do not change while a beat is in the unit, that the select is one-hot, that the counts are at most ``2*LANES`` and zero between beats, that the history changes only on valid beats, that every estimate equals the maximum of the three terms computed plainly, and that a cut never comes with a beat. Every carry-save tree and every constant scaling checks on valid beats that its rows add up to the plain sum of its operands, and each substitution checks its lanes against a plain search.

The envelope checks every update against ``E + ((U - E) >>> g)`` computed plainly, every refined sample against the two steps and the choice of the second one computed plainly from the substituted estimates, that its state and index change only on updates, that every returned sample arrives exactly ``RETURN`` clocks after the update of its beat, that every pop finds the queue not empty and its head equal to the oldest sample of a plain queue model, and that the queue never holds more than ``ENV_LAG`` samples. ``pcr_amp`` checks that its delay runs in step with the slicer and its sample against a plain weighted sum.

In the burst build the gate checks that its history is empty on a run's first beat, its loud and quiet flags against plain energy sums, its openings, closings and closing lane against the lane masks of the earlier structure computed from the same flags, and the mode, the count and the events of every beat against a lane-by-lane walk of the rules whenever ``GATE_HOLD`` is at least ``LANES`` - 1. The unit checks that the burst settings change only on a burst start and that events come only with valid beats.

Ingress
=======

``pcr_ingress`` registers the input stream, decides which beats belong to a run, aligns the two polarizations, flags saturated symbols and computes the envelope of each polarization. It also holds the run state machine and the active copy of the settings. The arithmetic is that of the Ingress section of the algorithm chapter, bit for bit. The unit has exactly ``LAT_INGRESS`` = 5 register stages from ``s_tdata_i`` to ``sample_o`` and ``sb_o``, and a bubble passes as a bubble.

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
   * - ``active_o``, ``draining_o``
     - out
     - ``logic``
     - state register active, and drain covering the coming edge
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
     - ``first`` on beat 0 of a run, ``env`` of the beat, active copy of the settings, ``burst`` zero

The parameter ``BURST`` must be 0. The burst gate is not part of this unit yet, and elaboration stops with an error for ``BURST`` = 1. ``LANES`` must divide 48.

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
     - go draining and load the drain counter with ``DRAIN_CLOCKS`` - 2 = 29, accept nothing
   * - draining
     - counter above 0
     - decrement, accept nothing
   * - draining
     - counter 0
     - go idle, accept nothing

For a disable write at edge *E* this gives the cycle relation of the interface chapter. The beat at *E* is the last one accepted, the state reads draining after edges *E* + 1 to *E* + 30 and idle after edge *E* + 31, no beat is accepted at edges *E* + 1 to *E* + 31, and a beat at edge *E* + 32 is accepted when ``enable_i`` is high then. An enable write at edge *E* from idle makes the state active at edge *E* + 1, where the first beat can be accepted. ``active_o`` is high while the state register is active. ``draining_o`` describes the coming edge. It is high while the state is draining and also in the clock after a disable write, where the state is still active but ``enable_i`` is low. A beat at the coming edge is accepted exactly when ``s_tvalid_i`` and ``enable_i`` are high and ``draining_o`` is low. The register block samples ``enable_i`` and ``draining_o`` one clock before a read completes, so a read that completes at edge *E* shows the state that decides the beat at edge *E* - 1.

Beat 0 of a run is the first beat accepted after the activation edge, which may come later than that edge. A flag set at activation and cleared by the first accepted beat marks it, and ``sb.first`` travels with it. The active copy is read directly by the pipeline and placed on ``sb_o.settings``. It can change only at activation, which comes at least 32 clocks after the last accepted beat of the previous run, so every beat in the unit belongs to the run whose settings it carries.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - stage
     - logic
     - registers loaded
   * - 1
     - accept decision
     - input beat, valid, first
   * - 2
     - lane rotator, ``|I|`` and ``|Q|`` (11 bit) and their compare, raw saturation and zero flags
     - aligned beat, ``mx`` and ``mn`` per input symbol, raw flags
   * - 3
     - magnitude estimate ``a`` split by the head mask, saturation flags of the aligned beat, flag counts as carry-save trees with a 7 bit final add
     - head and tail copies of ``a`` per input symbol, aligned flags, ``sat_count_o``, ``zero_count_o``, ``count_valid_o``
   * - 4
     - head and tail lane sums, tail of the previous beat added, scaling by 57*48/LANES, all in carry-save form, gain of the beat
     - scaled sum as a carry-save pair, tail pair, gain, beat index
   * - 5
     - envelope update (19 bit, one final add)
     - ``sample_o``, ``sat_o``, ``valid_o``, envelope state

Stage 1 loads ``s_tdata_i`` with no logic in front of the register. The flag counts leave stage 3, so a beat accepted at edge *t* raises ``count_valid_o`` after edge *t* + 2 and the register block adds it at edge *t* + 3.

Lane alignment
--------------

Each polarization is delayed by ``D`` symbols, ``D`` = min(``DELAY``, 47, ``LANES`` - 1). The rotator sees a window of the current input beat and the last ``D`` lanes of the previous valid input beat of the run (the history register), and output lane ``j`` takes window entry ``LANES + j - D``. The delay is stored at activation as a thermometer mask over the lanes (the head mask, described below), and the rotator decodes its one-hot select from two adjacent mask bits, so every lane is a 48-input AND-OR mux. A separate select register is avoided because synthesis rebuilt the mask from it in front of the lane sum, which cost about 0.2 ns there. The history register is loaded on every valid beat and is read as zero on the beat that carries ``first``.

Magnitude estimate
------------------

The maximum of three terms is found without comparing the terms. The term ``(30*mx + 12*mn) >> 5`` is at least ``mx`` exactly when ``6*mn >= mx``, and ``(25*mx + 20*mn) >> 5`` is at least the first term exactly when ``8*mn >= 5*mx``. Stage 3 evaluates both conditions beside the two sums and selects with one mux. The estimate is at most 720 and takes 10 bits.

Envelope
--------

The estimate is computed for each input symbol before alignment, so the lane sum of an aligned beat is formed from two masked sums of input beats. The head sum covers the input lanes that stay in their own beat, ``j < LANES - D``, and the tail sum covers the other lanes, which open the next aligned beat. ``S(n)`` is the head sum of beat ``n`` plus the tail sum of beat ``n - 1``. Stage 3 registers a head and a tail copy of every estimate, one of them zero, so that no mask gate sits in front of the trees. The tail pair is held from beat to beat and is cleared at the edge where the beat that carries ``first`` enters stage 3, which stands for the zero symbols before the run.

Stage 4 reduces the head terms and the tail pair to one carry-save pair and multiplies it by the constant 57*48/LANES (57 at 48 lanes, 684 at 4 lanes) in a second carry-save tree. The constant is written in non-adjacent form (57 = 64 - 8 + 1), subtracted terms enter inverted, and their +1 corrections are placed in the empty low bits of the highest term, so the second tree has six rows at 48 lanes. The scaled sum ``X`` is below 2^21 but the pair is held on 26 bits, because the inverted rows make the pair wrap. Stage 5 uses the pair shifted right by at most 7 bits and truncated to 19 bits, where a wrap at bit 26 drops out.

Stage 5 closes the envelope loop with one carry-save reduction and one 19 bit adder. With ``X = s + c`` held as a pair, ``X >> k`` equals ``(s >> k) + (c >> k)`` plus the carry out of the low ``k`` bits, which a 7 bit adder gives early. For gain shift ``g`` and ``U = (X >> 6) << 4``, the update ``E + ((U - E) >>> g)`` is rewritten as ``E - (E >> g) + (U >> g) - b``, where the borrow ``b`` is 1 when the low ``g`` bits of ``U`` are smaller than those of ``E``. The five terms ``E``, ``~(E >> g)``, the two shifted halves of ``X`` and the low carry enter the reduction, and ``1 - b`` is the carry-in of the adder. Beat 0 loads ``U``, beats 1 to 5 use ``g`` = 2 and later beats ``g`` = 5. Stage 4 counts the beats with a 3 bit index that saturates at 6 and registers the gain of each beat beside it, so the envelope loop starts from a register. ``sb_o.env`` is bits 18 to 7 of the envelope state, which stage 5 loads together with the beat.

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
   * - active copy, head mask
     - activation
     - reset
   * - history (last 47 lanes of the previous input beat)
     - valid beats in stage 1
     - read as zero on the ``first`` beat, reset
   * - tail pair
     - valid beats in stage 3
     - cleared as the ``first`` beat enters stage 3, reset
   * - beat index
     - valid beats in stage 3
     - restarts on the ``first`` beat, reset
   * - envelope state
     - valid beats in stage 4
     - overwritten by the ``first`` beat, reset

The data registers of the pipeline have no reset. Every valid and first bit and every register in the table above is reset.

Timing
------

The unit was synthesized alone at 48 lanes for the ASAP7 slow corner (RVT cells) with a 1.667 ns clock and 150 ps of input and output delay. The results are estimates before layout.

.. list-table::
   :header-rows: 1

   * - synthesis goal
     - worst path
     - result
   * - speed
     - stage 4 tail sum
     - period of about 1.12 ns
   * - balanced
     - stage 4 head sum and scaling
     - 18 ps short of 1.667 ns, at 6 % less area

The lane sum has about 12 carry-save levels ahead of its register, and the envelope loop of stage 5 and the estimate of stage 3 are the next longest paths.

Assertions
----------

The unit checks that the run state is legal and follows the allowed transitions, that the drain lasts exactly as above, that no beat enters while ``enable_i`` is low or the unit drains, that ``first`` comes only with a valid beat, that the active copy and head mask do not change while a beat is in the unit, that the rotator select is one-hot, that the tail pair is zero when the ``first`` beat uses it, that the counts are at most ``2*LANES`` and zero between beats, and that the history, tail pair, beat index and envelope state change only on valid beats or the clear. Every carry-save tree checks on valid beats that its sum and carry add up to the plain sum of its operands.

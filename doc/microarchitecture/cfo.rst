Frequency tracker and derotator
===============================

``pcr_cfo`` estimates the carrier frequency offset that both polarizations share and removes it from the phase of every symbol. The arithmetic is that of the frequency tracker section of the algorithm chapter, bit for bit. The unit has two parts. The main path derotates each beat in exactly ``LAT_CFO`` = 3 register stages and never stalls. The tracker, in ``pcr_cfo_tracker`` and ``pcr_cfo_detector``, measures the residual offset of each beat and updates the loop state. Every tracker register advances only on a valid beat at the unit input, so the tracker is bound to beat indices and a bubble never changes its result. ``pcr_cfo_csa`` is the carry-save tree used for every multi-operand sum.

The parameter ``BURST`` selects the burst build. It only decides whether the unit writes its per-beat results into the sideband, because the continuous build keeps every burst field zero. The seed logic is present in both builds and stays idle without a seed.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - type
     - function
   * - ``clk_i``
     - in
     - ``logic``
     - clock
   * - ``rst_ni``
     - in
     - ``logic``
     - asynchronous reset, active low
   * - ``valid_i``
     - in
     - ``logic``
     - input beat valid
   * - ``polar_i``
     - in
     - ``polar_t [NUM_POL-1:0][LANES-1:0]``
     - phase, magnitude, tentative ring, zero and saturation flags
   * - ``dphi_i``
     - in
     - ``logic [NUM_POL-1:0][LANES-1:0][PHASE_W-1:0]``
     - phase step ``dphi`` of every symbol
   * - ``sb_i``
     - in
     - ``sideband_t``
     - uses ``first``, ``settings`` (modulation, bypass, gains, initial offset) and the seed fields ``seed``, ``w_seed`` and ``r_seed``
   * - ``valid_o``
     - out
     - ``logic``
     - output beat valid, ``valid_i`` delayed by 3 clocks
   * - ``polar_o``
     - out
     - ``polar_t [NUM_POL-1:0][LANES-1:0]``
     - phase field holds ``psi``, magnitude, ring and flags are passed through
   * - ``sb_o``
     - out
     - ``sideband_t``
     - ``sb_i`` of the same beat, with ``burst.w`` and ``burst.out_of_range`` written in the burst build
   * - ``w_est_o``
     - out
     - ``logic signed [W_W-1:0]``
     - applied frequency ``w`` of the most recent valid beat that has left stage c1

Main path
---------

.. list-table::
   :header-rows: 1

   * - stage
     - logic
     - registered
   * - c1
     - selects ``REF(n)`` (``W0`` on a clear) and the ramp rate ``u(n)``, takes ``w(n) = REF(n) >>> 4`` and ``B(n)``, and advances the ramp by ``LANES*w(n) + (u(n) << 6)``
     - ``w``, ``u``, ``B``, symbols, sideband
   * - c2
     - forms ``B + j*w + G[j]*u + 8192`` per lane with a carry-save tree and adds the 14 low bits of sum and carry
     - upper 10 bits of sum and carry and the low carry per lane (shared by both polarizations), symbols, sideband
   * - c3
     - ``psi = phase - rot`` with one 3:2 level and a 10 bit adder
     - output

The ramp register holds ``B(n)`` while beat ``n`` is at the input, and the clear selects 0 instead. ``LANES*w`` is the sum of ``w`` shifted to each set bit of ``LANES`` (32 and 16 for 48 lanes), compressed together with ``B`` and the sign-extended ``u << 6`` into one 24 bit adder. The next ramp value is formed twice, once from the ramp register and the ``w`` and ``u`` of a beat that continues the run, and once from 0 and the ``w`` of a clear (``INIT_OFFSET``, or 0 with the bypass set), whose ``u`` is 0. ``sb.first`` only selects between the two sums, so it is off the adders. The ramp register wraps modulo 2^24 like the sums that feed it.

In c2 each lane index ``j`` is written in non-adjacent form, so ``j*w`` has at most four shifted terms for ``j`` below 48 and most lanes need two or three. The weight ``G[j]`` of the rate term is a constant of the lane, computed at elaboration from the rule of the algorithm chapter. Its magnitude is written in non-adjacent form as well, with plus and minus digits swapped for a negative weight, which takes at most five terms of the sign-extended ``u`` for 48 lanes. A lane therefore sums at most ten operands, in five 3:2 levels. Negative terms enter the tree complemented. Their +1 corrections and the rounding constant 8192 of the rotation form one constant operand, so the rounding costs no extra adder. The tree and a full 24 bit adder do not fit in one clock, so c2 adds only the 14 low bits of the tree's sum and carry and registers their carry out with the upper 10 bits of both vectors. The rotation depends on the lane alone, so the two polarizations share these registers.

The constant operand also holds -2^14, which makes the registered upper bits add up to ``rot - 1``. Then ``phase - rot`` equals ``phase + ~sum + ~carry`` plus the inverted low carry, and c3 forms it with one 3:2 level, whose free low carry bit takes the inverted low carry, and one 10 bit adder per symbol.

Magnitude, ring, zero and saturation flags and the sideband are copied from stage to stage untouched. An assertion compares them at the output with the input three clocks earlier.

``u`` is 18 bits and reaches 24 bits by sign extension before any shift, so the rate term wraps with the ramp. c1 registers ``w`` and ``u`` eight times, and each copy feeds the trees of an eighth of the lanes. A single copy would drive about 200 tree inputs from every bit, and with four copies the buffers behind the rate bits still made the low carry of c2 miss the clock in synthesis. ``w_est_o`` is loaded from the c1 register when the beat moves on to c2, so it shows ``w(n)`` from the second clock after beat ``n`` was at the input until the next valid beat replaces it. It is reset to zero.

Tracker pipeline
----------------

The tracker has eight register stages, each enabled by ``valid_i``. A stage holds beat ``n`` from the valid beat at which it captures it until the next valid beat.

.. list-table::
   :header-rows: 1

   * - stage
     - captures beat ``n`` at valid beat
     - logic
   * - fold
     - ``n``
     - ``f = fold14((dphi << 6) - (REF(n) >>> 12))`` and the pair mask for the ``2*LANES`` pairs, the first two 3:2 levels of the ``f`` and mask-bit trees in groups of four pairs, gear ``g(n)`` from the beat counter
   * - tree
     - ``n+1``
     - the rest of both carry-save trees, capture of ``REF(n+1)`` beside ``REF(n)``, gain pair of the gear
   * - total
     - ``n+2``
     - final adders of ``e(n)`` and ``N(n)``, ``recip(N)``, the three terms of ``e*m`` selected by ``m`` and shifted left by ``12 - s`` as well, ``dref(n)`` negated
   * - scale
     - ``n+3``
     - a 3:2 level of the three terms and one adder, which gives ``eps``, and ``eps >>> 4*kw[3:2]``
   * - shift
     - ``n+4``
     - ``eps >>> kw`` and ``eps >>> kr``, zero when ``N = 0`` or the beat is not live
   * - loop
     - ``n+5``
     - ``V(n)`` and ``R(n)`` from ``V(n-1)`` and ``R(n-1)``
   * - W
     - ``n+6``
     - ``REF(n+1) + V(n) + 8*R(n) - R(n)``, which is ``W(n) + 7*R(n)``, compressed to one sum and carry pair, and ``R(n) >>> 10``
   * - REF
     - ``n+7``
     - ``REF(n+8) = W(n) + 7*R(n)`` with one adder, and ``u(n+8) = R(n) >>> 10``

The pair mask takes the diagonal pairs when the beat has any, and otherwise the middle pairs whose ``f`` lies in -3072 .. 3071. The flag of any diagonal pair is an OR of the diagonal pair bits, which depend on the ring and flag fields alone and are ready long before ``f``. Each pair then needs one AND-OR gate between its window test and the mask, and the groups of four pairs, one 3:2 level fewer than groups of six, make room for it in the fold stage. Two registers keep whether the last symbol of each polarization was diagonal or middle, for the pairs of lane 0.

The fold and tree stages keep ``REF(n)``, and the total stage subtracts the ``REF(n+1)`` captured beside it. From the total stage on, every stage carries ``REF(n+1)``, the negated ``dref(n)``, the gain pair and a live bit beside the measurement. ``m`` is written as at most three shifted copies of ``e`` (8, 16, 2, 4 and 1 times, with at most one copy subtracted), and each copy is shifted left by ``12 - s`` as well before the total register. Each copy is therefore a one-hot select of ``e`` over the bit positions 2 .. 12, whose decode depends on the count alone and runs beside the adder of ``e``. The terms are sign-extended to 28 bits and wrap exactly as ``eps`` does. A subtracted copy enters complemented, and its +1 is the carry into the adder of the scale stage. ``12 - s`` lies in 2 .. 8 for a nonzero count, and the measurement of a zero count is discarded anyway.

The beat counter restarts at 0 with a clear or a seed and saturates at 65535, which is ``c(n)``. The fold stage compares it with the 15 thresholds ``GEAR_LEN << i`` as ``(c >> i) >= GEAR_LEN``, which is the same test without a wide shift. The thresholds rise with ``i``, so the passed bits form a thermometer code and the gear is the position of its top bit. The comparators read the counter register, and the restart only selects the gear of beat 0 after them (15 with ``GEAR_LEN`` = 0, otherwise 0). The tree stage adds ``g`` to ``ACQ_KW`` and ``2*g`` to ``ACQ_KR`` and limits the sums to the tracking pair, on 5 and 6 bits so that no sum wraps.

The loop stage holds the only one-beat feedback of the unit. Beside ``V`` and ``R`` its registers hold three values formed for the beat that reaches the loop next: the step ``R - dref + (eps >>> kw)``, ``V >>> kw`` and ``V >>> kr``. That beat sits in the scale stage at this point, so its gains, ``dref`` and ``eps >>> kw`` are known. The scale stage registers the gains a second time as one-hot selects, cleared when the beat has no live measurement. For each gain two selects of four bits, one for ``k[3:2]`` and one for ``k[1:0]``, shift in two steps. ``eps`` takes its first step of ``eps >>> kw`` behind the adder of the scale stage and its second in front of the step tree, which splits the shifter between the two stages. The copies of ``V`` take both steps after the loop adder, which keeps the fan-out of every ``V`` bit low. The copies are then already zero for a beat without a measurement, and the loop holds neither a binary shifter nor a gate. The copies are shifted from the adder output alone. ``V`` is zero whenever the beat at the loop is not live, because only a clear or a seed empties the loop and both set ``V`` to zero, so the first select is also cleared for such a beat and for a restart, and no hold select follows the shift.

``V`` then takes three operands (``V``, the step and ``-(V >>> kw)``) and ``R`` three (``R``, ``eps >>> kr`` and ``-(V >>> kr)``), each through one 3:2 level into a 28 bit adder. The step for the next beat comes from a tree of five operands, the three of ``R`` with ``-dref`` and ``eps >>> kw`` of the next beat, so it never waits for the new ``R``. A clear or a seed needs no special value for the step or the copies, because it empties the stages in front of the loop, and both are formed again on every valid beat before the first live beat after it reaches the loop. The +1 of each complement enters as the carry of the final adder. Only ``V``, ``eps`` and ``R`` are ever shifted. They are small, and a wrapped difference of two large references is never shifted, which is the reason the state is held as ``V`` and not as ``W``.

Wide adders
-----------

Synthesis builds plain ripple adders where its own estimate of the layout shows slack, and the report of the netlist, which times wires by fan-out, then finds the longer chains short of the clock. Every carry-propagate adder of the unit is therefore written with a Kogge-Stone carry network: the 28 bit adders of the tracker (``V``, ``R``, the step, the reference, the seed, ``dref`` and ``eps``), the final adders of ``e`` and ``N``, the 24 bit adder of the ramp and the low carry of each lane in c2, which is the carry out of a 14 bit sum.

Lag
---

``REF(n) = W(n-8) + 7*R(n-8)`` holds exactly. The REF register holds ``REF(n)`` while beat ``n`` is at the input, and at that valid beat it loads ``REF(n+1)``. By the table, the W stage holds ``W(n-7) + 7*R(n-7)`` in carry-save form between valid beats ``n-1`` and ``n``, which is ``REF(n+1)`` before its adder. The rate register beside REF follows the same steps, so ``u(n) = R(n-8) >>> 10`` comes from the same state as ``REF(n)``. The W stage holds the reference in carry-save form because ``R`` drives the loop trees, and a 28 bit adder of ``8*R - R`` behind that load missed the clock in synthesis of the whole block. The loop stage computes ``V(n)`` at valid beat ``n+5`` from the shift stage, which has held beat ``n`` since valid beat ``n+4``, and from the loop registers, which hold ``V(n-1)`` and ``R(n-1)`` because the previous valid beat processed beat ``n-1``. The trace after a clear shows the count.

.. list-table::
   :header-rows: 1

   * - valid beat
     - fold
     - tree
     - total
     - scale
     - shift
     - loop registers
     - W
     - REF after the beat
   * - 0 (clear)
     - 0
     - dead
     - dead
     - dead
     - dead
     - ``V = R = 0``
     - dead
     - ``W0 = REF(1)``
   * - 1
     - 1
     - 0
     - dead
     - dead
     - dead
     - held
     - dead
     - ``W0 = REF(2)``
   * - 4
     - 4
     - 3
     - 2
     - 1
     - 0
     - held
     - dead
     - ``W0 = REF(5)``
   * - 5
     - 5
     - 4
     - 3
     - 2
     - 1
     - ``V(0)``, ``R(0)``
     - dead
     - ``W0 = REF(6)``
   * - 6
     - 6
     - 5
     - 4
     - 3
     - 2
     - ``V(1)``, ``R(1)``
     - ``W(0)``
     - ``W0 = REF(7)``
   * - 7
     - 7
     - 6
     - 5
     - 4
     - 3
     - ``V(2)``, ``R(2)``
     - ``W(1)``
     - ``W(0) + 7*R(0) = REF(8)``
   * - 8
     - 8
     - 7
     - 6
     - 5
     - 4
     - ``V(3)``, ``R(3)``
     - ``W(2)``
     - ``REF(9)``

Beat 8 at the input therefore reads ``REF(8)``. The five detector stages, the loop stage, the W stage and the REF stage give exactly ``TRACK_LAG`` = 8, and a change in any of them changes the lag and breaks the bit match with the model.

Clear and bypass
----------------

A valid beat with ``sb.first`` clears the tracker as it passes the input. The clear applies to that beat itself.

* The input selects ``W0 = INIT_OFFSET << 4`` as ``REF(0)`` and 0 as ``u(0)``, and the REF register loads ``W0``. It holds ``W0`` while the W stage carries no live beat, which gives ``REF(1)`` to ``REF(7)``, and the rate register holds 0 for the same beats.
* ``V`` and ``R`` are set to zero, which are ``V(-1)`` and ``R(-1)``.
* The live bits of tree, total, scale, shift, loop and W are cleared, so no measurement taken before the clear reaches the loop. The fold stage takes beat 0 as live.
* The beat counter restarts at 0, which restarts the gear, and lane 0 of beat 0 is paired with a predecessor that is treated as zero magnitude, so its pair is masked out.
* The ramp selects ``B(0) = 0``.

With ``sb.settings.bypass`` set, ``W0`` is 0, the REF register is loaded with 0 on every beat and the fold stage takes no beat as live. ``V`` and ``R`` keep their cleared value, ``w`` is 0 and the phase passes through unrotated. The bypass belongs to the active settings, which change only on a beat with ``sb.first``, so a bypassed beat without ``sb.first`` always finds 0 in the REF register and no pending seed. The input select of the reference therefore does not look at the bypass. The detector also folds a clear beat against ``INIT_OFFSET << 4`` whatever the bypass, because a bypassed run takes no beat as live and its folds are discarded. The bypass then reaches only the ramp and the registers of the tracker, and never the fold stage.

Seed
----

In the burst build the beat ``m`` that carries ``sb.burst.seed`` loads the seed into the tracker as it passes the input, and the next valid beat ``m + 1`` restarts the tracker from it.

* Beat ``m`` sets a pending flag and stores ``w_seed << 4``, ``(w_seed << 4) + r_seed`` and ``r_seed``. Beat ``m`` itself still uses the reference of the old trajectory.
* Beat ``m + 1`` reads ``REF(m+1) = w_seed << 4``, and the REF register loads ``REF(m+2)``, the stored sum.
* Beat ``m + 1`` acts as a clear for the tracker pipeline. The live bits of tree, total, scale, shift, loop and W are cleared, so the measurements of beats up to ``m`` are discarded, ``V`` is set to 0 and ``R`` to ``r_seed``, and the beat counter restarts, which restarts the acquisition gains.
* Until the W stage carries the live result of beat ``m + 1``, which happens at valid beat ``m + 8``, the REF register adds the held rate on every valid beat, so ``REF(m+1+j) = (w_seed << 4) + j*r_seed`` for ``j`` up to 7, and the rate register holds ``r_seed >>> 10``, which beat ``m + 1`` also reads from the stored seed. The held rate is zero after a clear, which keeps the continuous build's reference constant and ``u`` at zero until the first live W.

The seed does not clear the ramp, and the pair of lane 0 of beat ``m + 1`` with the last symbol of beat ``m`` is measured as usual, because the symbol stream is not cleared. A beat with ``sb.first`` cancels a pending seed. With the bypass set a seed is ignored.

Burst results
-------------

In the burst build stage c2 writes into the sideband of every beat the applied ``w(n)`` and the out-of-range flag, which is set when ``|w(n) - w_ref|`` is at least 2^21, with the difference taken on 25 bits without wrap. ``w_ref`` is ``INIT_OFFSET`` from the burst-start beat on and ``w_seed`` from the beat that carries the seed on, that beat included. It is held in a register that advances on valid beats.

Checks
------

.. list-table::
   :header-rows: 1

   * - assertion
     - module
     - property
   * - ``magnitude_kept_a``
     - ``pcr_cfo``
     - every field except the phase is unchanged three clocks later
   * - ``first_kept_a``
     - ``pcr_cfo``
     - the sideband is unchanged three clocks later, apart from the burst results
   * - ``result_w_a``
     - ``pcr_cfo``
     - in the burst build ``burst.w`` is the ``w`` applied to the beat
   * - ``input_legal_a``
     - ``pcr_cfo``
     - a valid beat has known symbols and sideband and no ring value 3
   * - ``valid_known_a``
     - ``pcr_cfo``
     - valid bits are never unknown
   * - ``state_hold_a``
     - ``pcr_cfo_tracker``
     - REF, V, R and the live bits change only on valid beats
   * - ``step_copy_a``, ``shift_w_copy_a``, ``shift_r_copy_a``
     - ``pcr_cfo_tracker``
     - while a live beat waits at the loop, the step and the shifted copies match ``V``, ``R`` and that beat's gains, measurement and ``dref``
   * - ``start_w_a``
     - ``pcr_cfo``
     - the ``w`` of the beat at the input is the one the ramp sums were formed with
   * - ``idle_zero_a``
     - ``pcr_cfo_tracker``
     - ``V`` is zero while the beat at the loop is not live
   * - ``clear_state_a``
     - ``pcr_cfo_tracker``
     - after a clear ``V`` and ``R`` are zero and no loop result is live
   * - ``seed_state_a``
     - ``pcr_cfo_tracker``
     - after a seeded restart ``V`` is zero, ``R`` is ``r_seed``, no loop result is live and REF holds ``REF(m+2)``
   * - ``seed_ramp_a``
     - ``pcr_cfo_tracker``
     - without a live W the reference advances by the held rate
   * - ``fold_ref_a``
     - ``pcr_cfo_tracker``
     - outside a bypassed run the detector folds against ``REF(n)``
   * - ``rate_ramp_a``, ``bypass_rate_a``
     - ``pcr_cfo_tracker``
     - without a live W the ramp rate is the held rate shifted, and a bypassed beat has ``u = 0``
   * - ``v_wrap_a``, ``r_wrap_a``, ``ref_wrap_a``
     - ``pcr_cfo_tracker``
     - ``V``, ``R`` and REF take the sum of their operands modulo 2^28, with no saturation, where REF is checked against ``REF(n+1) + V(n) + 8*R(n) - R(n)`` formed apart from the tree
   * - ``ramp_wrap_a``
     - ``pcr_cfo``
     - the ramp register advances by ``LANES`` additions of ``w`` and by ``u << 6`` modulo 2^24
   * - ``copies_a``
     - ``pcr_cfo``
     - the eight c1 copies of ``w`` and ``u`` agree
   * - ``start_u_a``
     - ``pcr_cfo``
     - the ``u`` of the beat at the input is the one the ramp sums were formed with
   * - ``latency_a``
     - ``pcr_cfo``
     - a clock without an input beat gives a clock without an output beat three clocks later
   * - ``bypass_zero_a``
     - ``pcr_cfo_tracker``
     - the reference of a bypassed beat is zero and no seed is pending
   * - ``select_kw_a``, ``split_w_a``, ``split_r_a``
     - ``pcr_cfo_detector``
     - the one-hot selects match the gains of the scale stage, or are zero without a live measurement, and the ``eps >>> kw`` they form equals the plain shift
   * - ``count_range_a``
     - ``pcr_cfo_detector``
     - ``N <= 2*LANES``
   * - ``shift_range_a``
     - ``pcr_cfo_detector``
     - ``12 - s`` lies in 2 .. 8 when ``N > 0``
   * - ``gear_rise_a``
     - ``pcr_cfo_detector``
     - the gear never falls without a clear or a seed
   * - ``gear_thermometer_a``
     - ``pcr_cfo_detector``
     - the passed thresholds form a thermometer code that matches the gear
   * - ``stages_hold_a``
     - ``pcr_cfo_detector``
     - live bits and the beat counter change only on valid beats
   * - ``tree_sum``
     - ``pcr_cfo_csa``
     - sum and carry of the tree add up to the plain sum of the operands

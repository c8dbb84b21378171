Frequency tracker and derotator
===============================

``pcr_cfo`` estimates the carrier frequency offset that both polarizations share and removes it from the phase of every symbol. The arithmetic is that of the frequency tracker section of the algorithm chapter, bit for bit. Every beat is derotated with the frequency of the applied loop after that loop has taken the measurement of the same beat. The unit is a pipeline of ``LAT_CFO`` = 13 register stages that advances every clock, and a bubble passes through it as a bubble. The symbols and the sideband of a beat wait in a delay line of ``LAT_TRACK`` = 11 clocks while the detector and both loops work on the beat, so the latency is fixed and the output depends only on the valid beats.

The unit has five modules. ``pcr_cfo_detector`` measures the residual offset of a beat in eight stages, ``pcr_cfo_loop`` holds one type-2 recursion and is instantiated twice (reference loop and applied loop), ``pcr_cfo_tracker`` holds the fold reference, the seed and the applied frequency, and ``pcr_cfo`` holds the delay line, the ramp and the derotation. ``pcr_cfo_csa`` is the carry-save tree used for every multi-operand sum. The delay line is ``pcr_delay``.

The parameter ``BURST`` only decides whether the unit writes its per-beat results into the sideband. The seed logic is present in both builds and stays idle without a seed.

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
     - uses ``first``, ``settings`` (modulation, bypass, rate seed, gains, applied gains, initial offset) and ``burst.open_lane``, ``burst.seed``, ``burst.w_seed`` and ``burst.r_seed``
   * - ``valid_o``
     - out
     - ``logic``
     - output beat valid, ``valid_i`` delayed by 13 clocks
   * - ``polar_o``
     - out
     - ``polar_t [NUM_POL-1:0][LANES-1:0]``
     - phase field holds ``psi``, magnitude, ring and flags are passed through
   * - ``sb_o``
     - out
     - ``sideband_t``
     - ``sb_i`` of the same beat, with ``burst.w`` and ``burst.out_of_range`` written in the burst build and ``burst.end_lane`` in both builds
   * - ``w_est_o``
     - out
     - ``logic signed [W_W-1:0]``
     - applied frequency ``w`` of the most recent valid beat that has left tracker stage 11

Pipeline
--------

Clock 0 is the clock in which beat ``n`` is valid at the input. The register of each row is loaded at the end of its clock.

.. list-table::
   :header-rows: 1

   * - clock
     - stage
     - logic
   * - 0
     - d1
     - measurable symbols, pairs, weights and mask, ``f = fold14((dphi << 6) - (REF(n) >>> 12))``, the weighted ``f`` and the weights into groups of four (two 3:2 levels), the gears of both loops from the beat counter
   * - 1
     - d2
     - rest of the carry-save trees of ``e1`` and ``N``, final adder of ``N``, gain pairs of both loops
   * - 2
     - d3
     - final adder of ``e1``, ``recip(N)`` from a constant table, the three shifted copies of ``e1`` selected by ``(m, s)``, ``-dref(n)``
   * - 3
     - d4
     - 3:2 level and 28 bit adder, ``mu = (e1*m) >>> s`` as bits 27 .. 12 of ``(e1*m) << (12 - s)``, in four copies
   * - 4
     - d5
     - ``f - mu`` of every pair on 17 bits, whether it lies above 8191 or below -8192
   * - 5
     - d6
     - carry-save tree of the weights below plus the weights not above
   * - 6
     - d7
     - ``e2 = e1 + 16384*(c_lo - c_hi)`` with one 3:2 level and a 24 bit adder, its three copies by the selects of d3
   * - 7
     - d8
     - 3:2 level and 28 bit adder, ``eps = (e2*m) << (12 - s)``, ``eps`` shifted by four times ``kw[4:2]`` and by four times ``kr[4:2]`` for each loop
   * - 8
     - l1
     - for each loop: ``eps >>> kw``, ``eps >>> kr``, the step ``R(n-1) - dref(n) + (eps >>> kw)`` and the shifted copies of ``V`` for beat ``n``
   * - 9
     - l2
     - for each loop: ``V(n)`` and ``R(n)``, one 3:2 level and a 28 bit adder each
   * - 10
     - a
     - ``F(n) = REF(n+1) + V2(n) - R2(n-1)`` and the history entry ``W(n) + 12*R(n) = REF(n+1) + V(n) + 12*R(n)``, a carry-save level and a 28 bit adder each, ``w(n)`` and ``u(n) = R2(n) >>> 10`` registered eight times
   * - 11
     - c1
     - ramp per lane ``B(n) + j*w(n) + G[j]*u(n) + 8192`` as a carry-save tree and the carry out of its 14 low bits, ``B(n+1)`` from the same copies
   * - 12
     - c2
     - ``psi = phase - rot`` with one 3:2 level and a 10 bit adder

Beat ``n`` leaves the delay line in clock 11, when the registers of stage a hold ``w(n)`` and ``u(n)``. An assertion checks that the valid bit of the delay line and that of stage a agree in every clock.

Reference
---------

``REF(n) = W(n-13) + 12*R(n-13)`` is read from a history of 16 entries indexed by the beat number modulo 16, which stage a of beat ``m`` writes at the end of clock 10. The registers ``ref_q`` and ``ref_next_q`` are loaded in every clock with the reference of the next beat and of the beat after it. The entry of beat ``n - 13`` is written at least 13 clocks before beat ``n`` arrives, and read into ``ref_q`` in the clock before, so ``TRACK_LAG`` can be no smaller than ``LAT_TRACK`` + 2. The entry of beat ``n + 1 - 13``, which ``ref_next_q`` needs at the same time, sets that bound. An elaboration check enforces it.

During the 13 beats from a clear or seed the registers take the restart ramp instead, which holds ``W0 + (n - n0)*R0`` for the next beat and the one after it. A counter of the beats since the restart, saturating at 13, selects between ramp and history. Beats of the previous run that are still in flight write the history after the restart, but only into the entries of their own beat numbers, and every entry that a beat after the restart reads is written by a beat after the restart.

The beat at the input replaces the registers on a clear (``W0 = INIT_OFFSET << 4``, or 0 with the bypass) and on the beat after a seed (``W0 = (w_seed << 4) + r_seed``). The seed beat stores ``W0``, ``W0 + r_seed`` and ``W0 + 2*r_seed`` beside the pending flag. The detector folds a clear beat against ``INIT_OFFSET << 4`` whatever the bypass, which keeps the bypass out of the fold path, because a bypassed run takes no measurement.

Detector
--------

A symbol is measurable when it is neither zero magnitude nor saturated, its lane is not below ``sb.burst.open_lane``, which is 0 on every beat but the burst-start beat, and its lane is below the end lane of the payload window, which is ``LANES`` on every beat but the end of a payload.

The payload window of the burst build sits in front of the detector and repeats the egress's state machine (search, payload, idle) on the sync, no-sync and gate-close fields of the sideband and the burst's ``PAYLOAD_LEN``. It gives the end lane of the sync beat (payload symbol 0 plus ``PAYLOAD_LEN`` when the payload ends in that beat) and of each payload beat, and 0 for the closing beat of a truncated burst. Whether the payload ends in the next beat, and its number of payload lanes there, are registered with the remaining count, so only the compare of the gate-closing lane and the sync beat's sum lie in front of the mask. The continuous build ties the end lane to ``LANES``. The end lane is written into ``sb.burst.end_lane`` at the input of the sideband delay line, so it reaches the detector with its own beat. Three registers per polarization keep whether the last symbol of the previous beat was diagonal, middle or outer, for the pair of lane 0, and a beat with ``sb.first`` pairs lane 0 with nothing. The weight of a masked pair is 4, 2 or 1 from the number of outer-class symbols in it, and the weighted residual is the sign-extended ``f`` shifted left by 2, 1 or 0.

The table of ``recip`` covers every count from 1 to ``4*2*LANES`` and is built at elaboration from the rule of the algorithm chapter, which keeps the division out of the logic. ``12 - s`` lies in 0 .. 8. Each product ``e*m << (12 - s)`` is at most three shifted copies of ``e``, at most one of them negated, selected one-hot by the count, and the selects of d3 serve the second mean as well.

The second fold needs only the sign of a whole turn for each pair, because ``fold14(f - mu)`` differs from ``f - mu`` by a turn exactly where the difference leaves -8192 .. 8191. ``c_lo - c_hi`` is formed as the weights of the pairs below plus the weights of the pairs not above, less ``N``. The tree wraps at 10 bits, and the shift by 14 moves that wrap past the top of the 24 bit ``e2``, so sum and carry of the tree enter ``e2`` without their own adder. ``N`` enters complemented, with its +1 as the carry of the adder.

Loops
-----

Both loops take the same ``eps``, ``dref``, restart and measurement flag and differ only in their gains. The reference loop takes ``GAIN`` and the applied loop ``APPLY_GAIN``, whose ``TRK_KR`` has 5 bits, so every shift is written as two one-hot selects, one of eight for multiples of four and one of four for the rest. The first select of each shift of ``eps`` is applied in d8 behind the adder and is cleared without a measurement, and the second in l1 in front of the step tree.

The loop registers update only when stage l2 holds a beat. Stage l1 forms, for the beat it holds, the step ``R(n-1) - dref(n) + (eps >>> kw)`` and the copies ``V(n-1) >>> kw`` and ``V(n-1) >>> kr``. ``V(n-1)`` and ``R(n-1)`` are the results that the loop adders form in the same clock for the beat ahead, which keeps the new ``R`` out of the step tree. A clock without a beat at l1 loads zero into step, copies and ``eps >>> kr``, and the loop adders then return the state unchanged, so the next beat needs no select between old and new state.

A restart beat replaces the state in the same adders. l1 forms its step from ``R0`` in an adder of its own beside the running step, and the restart flag picks between the two sums at the end of l1, because the flag drives every loop copy and would otherwise sit in front of the step's carry-save tree. l1 loads the whole ``V`` as its copy, zero as the copy of ``R`` and ``R0 + (eps >>> kr) - R(n-1)`` as the rate operand, with ``R(n-1)`` taken from the operands of the R adder, so l2 gives ``V(n0) = R0 - dref + (eps >>> kw)`` and ``R(n0) = R0 + (eps >>> kr)``. Beats ahead of the restart finish with the state they started with.

The zero copies of a clock without a beat and the whole ``V`` of a restart are made by the selects of the shifts, which are formed from registered flags beside the loop adders. The loop path from ``V`` back to its copies therefore holds one 3:2 level, the 28 bit adder and the two select levels, and no mux behind them.

The gear of each loop comes from one beat counter that restarts with a clear or seed and saturates at 65535. After a seed with ``RATE_SEED`` clear, a flag forces gear 15 on the applied loop until the next clear, which is its tracking pair.

Ramp and derotation
-------------------

Stage c1 forms the ramp of every lane from ``B(n)``, the eight copies of ``w(n)`` and ``u(n)`` and a constant operand. Each lane index ``j`` and each weight ``G[j]`` is written in non-adjacent form, so a lane sums at most ten operands. Negative terms enter complemented, and their +1 corrections, the rounding constant 8192 and -2^14 form the constant operand. The tree and a full 24 bit adder do not fit in one clock, so c1 adds only the 14 low bits of sum and carry and registers their carry with the upper 10 bits of both vectors, which makes the registered bits add up to ``rot - 1``. c2 forms ``phase + ~sum + ~carry`` with the inverted low carry in the free carry bit of its 3:2 level, which is ``phase - rot``. The rotation depends on the lane alone, so both polarizations share it.

The ramp register is loaded in c1 with ``B(n) + LANES*w(n) + (u(n) << 6)``, formed once with the ramp register and once without it, and ``sb.first`` only selects between the two sums. A second register loaded with the same value feeds the 48 lane trees, so the fan-out of the lanes stays off the one-beat recursion of the ramp. Every carry-propagate adder of the unit is written with a Kogge-Stone carry network, because synthesis builds ripple adders where its own estimate of the layout shows slack and the report of the netlist then finds them short of the clock.

``w_est_o`` is loaded from the copies of stage a when the beat leaves stage a, so it shows ``w(n)`` from clock 12 after beat ``n`` was at the input until the next valid beat replaces it. It is reset to zero.

Burst results
-------------

In the burst build stage c2 writes into the sideband the applied ``w(n)``, which c1 registers, and the out-of-range flag, which is set when ``|w(n) - w_ref|`` is at least 2^21 on 25 bits without wrap. ``w_ref`` is ``INIT_OFFSET`` from the burst-start beat and ``w_seed`` from the beat that carries the seed, held in a register that advances with the beats that leave the delay line.

Delay line
----------

``pcr_delay`` delays a vector and its valid bit by ``DEPTH`` clocks. The valid bits form a reset shift register. Where ``WIDTH * (DEPTH - 1)`` exceeds 4,096 bits the data goes through ``pcr_mem`` as a circular buffer of ``DEPTH - 1`` entries, written in every clock with a beat and read in every clock whose beat leaves next. Read and write share the slot, and the wrapper returns the old word then, so the buffer needs one entry less than the delay. Smaller vectors go through a chain of registers, each loaded when the stage before it holds a beat. In ``pcr_cfo`` the line holds the symbols and the sideband of a beat (2,502 bits at 48 lanes, 10 entries), and in the burst build a second line of ``LAT_DELAY`` clocks ahead of the unit holds the symbols, phase steps and sideband (3,462 bits, 9 entries).

Checks
------

.. list-table::
   :header-rows: 1

   * - assertion
     - module
     - property
   * - ``aligned_a``
     - ``pcr_cfo``
     - the delay line and the applied frequency carry the same beat in every clock
   * - ``magnitude_kept_a``, ``first_kept_a``
     - ``pcr_cfo``
     - every field except the phase, and the sideband apart from the burst results, leave c2 as they left the delay line
   * - ``result_w_a``
     - ``pcr_cfo``
     - in the burst build ``burst.w`` is the ``w`` applied to the beat
   * - ``ramp_wrap_a``, ``ramp_copy_a``
     - ``pcr_cfo``
     - the ramp register advances by ``LANES`` additions of ``w`` and by ``u << 6`` modulo 2^24, and its copy for the lanes agrees with it
   * - ``valid_kept_a``, ``bubble_kept_a``, ``beat_kept_a``
     - ``pcr_delay``
     - a beat leaves exactly ``DEPTH`` clocks after it entered, unchanged, and a bubble as a bubble
   * - ``bypass_zero_a``
     - ``pcr_cfo_tracker``
     - the references of a bypassed beat are zero and no seed is pending
   * - ``fold_ref_a``
     - ``pcr_cfo_tracker``
     - outside a bypassed run the detector folds against ``REF(n)``
   * - ``history_a``
     - ``pcr_cfo_tracker``
     - the history entry is ``REF(n+1) + V(n) + 12*R(n)`` modulo 2^28
   * - ``state_hold_a``
     - ``pcr_cfo_tracker``
     - beat number, restart ramp and seed flag change only on valid beats
   * - ``v_wrap_a``, ``r_wrap_a``
     - ``pcr_cfo_loop``
     - ``V`` and ``R`` take the sum of their operands modulo 2^28
   * - ``restart_state_a``, ``restart_rate_a``
     - ``pcr_cfo_loop``
     - a restart beat leaves ``V`` equal to its step and ``R`` equal to ``R0 + (eps >>> kr)``
   * - ``bubble_zero_a``, ``loop_hold_a``
     - ``pcr_cfo_loop``
     - a clock without a beat leaves zero operands and the state unchanged
   * - ``eps_w_a``, ``eps_r_a``, ``split_one_hot_a``
     - ``pcr_cfo_loop``
     - the split shift of ``eps`` equals the plain shift, and the selects are one-hot
   * - ``refold_total_a``
     - ``pcr_cfo_detector``
     - ``e2`` equals the weighted sum of the residuals folded one by one about ``mu``
   * - ``count_range_a``, ``shift_range_a``
     - ``pcr_cfo_detector``
     - ``N <= 8*LANES``, ``s <= 12`` and ``m`` in 8 .. 16
   * - ``turn_single_a``
     - ``pcr_cfo_detector``
     - no pair turns both ways
   * - ``tree_sum``
     - ``pcr_cfo_csa``
     - sum and carry of the tree add up to the plain sum of the operands

MSDD
====

``pcr_msdd`` turns the derotated phase ``psi`` of one polarization into the differential phase ``d`` that the slicer decides. The top level places one instance per polarization, and the parameter ``POL`` selects which envelope of the sideband the instance uses. The arithmetic is that of the MSDD section of the algorithm chapter, bit for bit.

The serial algorithm has a loop from symbol to symbol, because the decision of one symbol feeds the reference of the next. Forty-eight symbols arrive in every clock, so the unit breaks the loop with a three-pass block look-ahead. Pass 1 estimates the carrier phase of every lane from raw inputs only and makes a tentative decision with it. Passes 2 and 3 each refine a lane's estimate about its own estimate of the pass before, with the decisions of that pass as taps. The output stage takes the quadrant from the pass-2 decision of the nearest predecessor. No result of a pass feeds another lane of the same pass, and the only state carried from beat to beat is held in history registers. The unit has exactly ``LAT_MSDD`` = 19 register stages and no stall. A bubble passes as a bubble.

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
     - ``polar_t [LANES-1:0]``
     - derotated phase ``psi``, magnitude, tentative class, zero and saturation flags
   * - ``sb_i``
     - in
     - ``sideband_t``
     - uses ``first``, ``env[POL]``, ``settings.modulation`` and ``settings.lsel``
   * - ``valid_o``
     - out
     - ``logic``
     - output beat valid, ``valid_i`` delayed by 19 clocks
   * - ``polar_o``
     - out
     - ``polar_t [LANES-1:0]``
     - phase field holds ``d``, ring field holds ``ring_3``, magnitude and flags are passed through
   * - ``sb_o``
     - out
     - ``sideband_t``
     - ``sb_i`` of the same beat

Structure
---------

.. list-table::
   :header-rows: 1

   * - module
     - instances
     - function
   * - ``pcr_msdd``
     - 1
     - pass-1 window, outer base and anchor, beat pipeline, output stage
   * - ``pcr_msdd_norm``
     - 3 (one inside each refinement)
     - weighted tap sum, scaling and ``offset - corr`` in three stages, four with a total weight in carry-save form
   * - ``pcr_msdd_thresholds``
     - 1
     - the 16 ring thresholds of the beat from ``env[POL]`` in two stages
   * - ``pcr_msdd_decide``
     - 3
     - ring rule and sub-point removal of one pass, one stage
   * - ``pcr_msdd_refine``
     - 2
     - tap window of passes 2 and 3 and its normalization, five stages

Every pass carries its result as the error ``ep = psi - Cp`` rather than the estimate ``Cp``. The decision of a pass needs only ``tp = fold8(ep)``, and the taps of the next pass are ``fold8(x - C) = fold8(x - psi + e)``, which needs eight bits of each operand.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - stage
     - logic
     - registers loaded
   * - 1
     - pass-1 window, diagonal flags, all but the last level of the anchor prefix within the beat, latest outer symbol of each lane's window
     - window, partial prefix, outer base, anchor history
   * - 2
     - last prefix level, selection of ``base1`` from the outer base or the anchor, ``fold8`` differences to ``base1`` (8 bit), ``psi - base1`` (10 bit), total weight ``Wt1``
     - differences, tap enables and classes, ``Wt1``, offset, anchor
   * - 3
     - weighted tap terms, carry-save tree of 16 terms, scale table read
     - sum and carry rows (15 bit), ``m``, ``s``, table constant
   * - 4
     - shifted copies of both rows selected by ``m``, offset shifted by ``s``, ten terms in five 3:2 levels, the 16 threshold products in carry-save form
     - two 21 bit rows, ``s``, threshold rows
   * - 5
     - final add (21 bit), bits ``s + 9`` .. ``s`` as ``e1``, final adds of the thresholds (22 bit)
     - ``e1``, thresholds
   * - 6
     - pass-1 decision: angle bin of ``t1``, threshold select, ring rule, choice of ``x1``, and ``e1 - psi`` (8 bit)
     - ``x1``, ``ring_1``, ``e1``, ``e1 - psi``
   * - 7
     - usable flags, pass-2 window over 8 taps, ``x1 + (e1 - psi)`` per tap (8 bit), 64 LSB limit, weights of the enabled taps in a carry-save tree
     - differences, tap enables and rings, ``Wt2`` as a carry-save pair, ``e1``, pass-2 history
   * - 8
     - final add of ``Wt2`` (8 bit), weighted tap terms, carry-save tree of 16 terms (two per tap)
     - ``Wt2``, sum and carry rows (15 bit), ``e1``
   * - 9
     - scale table read from ``Wt2``
     - sum and carry rows, ``m``, ``s``, table constant, ``e1``
   * - 10 and 11
     - the tap tree part of stages 4 and 5, giving ``e2``
     - two 21 bit rows and ``s``, then ``e2``
   * - 12
     - pass-2 decision, ``e2 - psi``, tap limit of ``L`` for pass 3
     - ``x2``, ``ring_2``, ``e2``, ``e2 - psi``, limit
   * - 13
     - pass-3 window over ``L`` taps, as stage 7
     - as stage 7, pass-3 history
   * - 14 to 17
     - as stages 8 to 11, giving ``e3``
     - as stages 8 to 11
   * - 18
     - pass-3 decision, ``psi - e3 + 128``, tap limit of ``L`` and clear for the output
     - ``ring_3``, ``e3``, ``C3 + 128``, limit, clear
   * - 19
     - balanced select of the nearest non-zero predecessor within ``L``, 10 bit subtraction, quadrant add
     - ``d``, ring and passed fields, output history

Every stage holds at most one adder of up to 22 bits in series, or two of up to 10 bits, with their muxes. Stage 1 holds no adder. Its path runs from the input ports through the diagonal flags, whose modulation bit reaches all lanes, and five levels of 2:1 muxes in the anchor prefix at 48 lanes. The last prefix level and the selection of ``base1`` sit in front of the subtractions of stage 2, which had the most slack. The decided phase ``x3`` is not used, because the quadrant comes from ``x2``, so its register is removed in synthesis and ``x2`` travels with the beat from stage 12 to stage 18 instead. The tap limits of ``L`` and the clear of the output window reach all 48 lanes, so they are decoded one stage ahead of their use and registered.

The thresholds depend only on the envelope of the beat. They are computed once per beat and carried in the beat pipeline from stage 5 to stage 17, where each decision selects the pair of its lane's bin.

Pass 1
------

A symbol is diagonal when it is not zero magnitude and its tentative class is inner or outer. Every non-zero QPSK symbol is diagonal. Stage 1 lays out a window of the 16 symbols before the beat followed by the ``LANES`` symbols of the beat, so that tap ``i`` of lane ``j`` is window entry ``16 + j - i``.

For 16-QAM, ``base1`` of a lane is the phase of the latest outer-class symbol among the 16 before it. A second parallel prefix over the window of ``16 + LANES`` entries finds it in four levels, since each entry then covers itself and the 15 entries before it, and lane ``j`` reads entry ``15 + j``. QPSK symbols enter the window as inner, so the outer base is never found for QPSK. The class alone decides, as the algorithm states it, so a zero-magnitude symbol of outer class would be taken. Its class is inner whenever ``ENV`` is 11 or more, because ``T1`` is then at least 1.

When a lane has no outer symbol in its window, and always for QPSK, ``base1`` is the anchor, the phase of the latest diagonal symbol before the lane at any distance. A parallel prefix over ``LANES + 1`` entries finds the latest diagonal lane of the beat before each lane, with entry ``n + 1`` holding lane ``n`` and entry 0 never found. It takes ``ceil(log2(LANES + 1))`` levels (six at 48 lanes, three at 4 lanes), all but the last in stage 1. A lane with no diagonal lane before it in the beat takes the anchor register, which is phase 0 on the beat with ``sb.first``. The last entry of the prefix, or the anchor register when the beat has no diagonal symbol, becomes the new anchor.

A tap of pass 1 is enabled when its symbol is diagonal, at every distance from 1 to 16 and for every ``L``. Its weight (``weight1``) is 1 for inner and 8 for outer in 16-QAM and 1 in QPSK. No pass-1 tap is middle, so ``Wt1`` is the count of inner taps plus eight times the count of outer taps and reaches 128 when all 16 taps are outer. The normalization receives ``psi - base1`` as its offset and returns ``e1 = psi - C1``.

Decisions
---------

``pcr_msdd_decide`` applies the slicer's ring rule to ``rho`` and ``tp = fold8(ep)`` with the thresholds of the beat, and removes the sub-point offset by a mux between ``psi``, ``psi - 76`` and ``psi + 76``. The two sums are formed beside the ring rule, so no adder follows the decision. A zero-magnitude symbol and every QPSK symbol are decided inner with ``x = psi``.

Passes 2 and 3
--------------

``pcr_msdd_refine`` holds the window of one refinement pass. A tap is enabled when its symbol is usable, its distance is within the pass's limit (8 for pass 2, ``L`` for pass 3) and, for 16-QAM, its difference lies in -64 .. 64. A symbol is usable when it is not zero magnitude and, for 16-QAM, its decided ring of the pass before is middle exactly when its tentative class is middle. ``pcr_msdd`` forms the usable flag of each symbol from the decision register and the class bit that travels with the symbol, in front of the window. The weight of a tap follows the decided ring of the pass before (1 inner, 5 middle, 9 outer), so ``Wtp`` is at most 72. The difference of a tap is ``fold8(x - psi + e)`` of the lane. ``e - psi`` is formed once per lane beside the decision of the pass before and registered, so the window stage holds one 8 bit add per tap, the limit and the weight sum. With the subtraction in the window stage as well, the same synthesis missed the clock there by 21 ps. The limit of 64 needs only the two top bits of the difference and a test for 64 itself (``v[7] == v[6]`` or ``v`` = 64), so it follows the add without a comparator. The normalization receives ``e(p-1)`` as its offset and returns ``ep = e(p-1) - corr(Sp, Wtp)``. With no enabled tap the correction is zero, which gives ``Cp = C(p-1)`` without a special case.

Output stage
------------

With ``a`` the pass-2 decided phase ``x2`` of the nearest non-zero predecessor within ``L``, the algorithm forms ``ref = a + fold8(C3 - a)`` and ``d = psi - ref``. Since ``fold8(v) = v - 256 q`` with ``q`` the top two bits of ``v + 128``, the reference equals ``C3 - 256 q``, and::

    q = bits 9 .. 8 of (C3 + 128 - a)
    d = e3 + (q << 8)                  modulo 2^10

``C3 + 128 = psi - e3 + 128`` is formed in stage 18, so stage 19 holds the priority select of ``a``, one 10 bit subtraction and a 2 bit add. With no non-zero predecessor within ``L``, ``q`` is 0 and ``d = e3``. The low eight bits of ``d`` are always those of ``e3``, so the slicer's ring of a symbol equals ``ring_3``, which the unit passes on in the ring field.

Normalization
-------------

``pcr_msdd_norm`` computes ``offset - corr(S, Wt)`` per lane with ``corr(S, Wt) = (S * m + 2^(s-1)) >>> s`` and ``S`` the weighted sum of the tap differences ``v``. It never forms ``S`` or the correction in binary. Every tap enters the tree as ``127 - v`` (``v`` with its low seven bits inverted), so every term is positive and the tree needs no sign extension. A weight is split into its set bits, and each tap contributes one shifted copy of its term per set bit, selected by its ring (one copy per tap for the weights 1, 4 and 8 of pass 1, two for the weights 1, 5 and 9 of passes 2 and 3). The tree sum ``T`` equals ``127 * Wt - S``. Since ``offset - floor(z / 2^s) = floor((offset * 2^s - z + 2^s - 1) / 2^s)`` for every integer ``z``, the result is::

    phase = ((offset << s) + T * m + K) >> s        modulo 2^10
    K     = 2^(s-1) - 1 - 127 * Wt * m              modulo 2^21

``K`` depends on ``Wt`` alone. A constant table of ``m``, ``s`` and ``K``, indexed by the total weight, is filled at elaboration. The total weight reaches the normalization one stage ahead of the table read, in binary from pass 1 and as a carry-save pair from passes 2 and 3. The final 8 bit add of a carry-save pair takes a stage of its own (``SPLIT_TABLE``), in which the tap tree is formed and registered as well, and the table is read from the registered sum in the next stage. A synthesis that formed the whole weight sum in front of the table read missed the clock there by up to 207 ps, one that formed the weights of passes 2 and 3 in binary in their window stage missed it there by 33 ps, and with the final add and the table read in one stage ``make synth`` missed it by 44 ps at full size. The product ``T * m`` with ``m`` in 8 .. 16 is formed from ``m``'s bits as at most four shifted copies of each of the two rows of the tree, which are compressed with ``offset << s`` and ``K`` into one 21 bit add. Only bits ``s + 9`` .. ``s`` of the sum are kept, and every sum may wrap at 21 bits because ``s`` is at most 11.

The table follows the algorithm's formula for ``recip``. It equals ``pcr_pkg::recip`` for the totals 1 .. 127, which the simulation checks for every total at its start, and gives ``m`` = 16, ``s`` = 11 for the total of 128, which ``recip`` cannot take on its seven bit input. The reference model returns ``m`` = 8, ``s`` = 10 for 128. Both pairs give the same correction for every ``S``, because 16 * 2^-11 equals 8 * 2^-10 and the rounding constant scales with it. A total of zero takes ``m`` = 8, ``s`` = 10, as ``recip`` does.

.. list-table:: Value ranges
   :header-rows: 1

   * - quantity
     - range
     - width
   * - ``fold8`` difference ``v``
     - -128 .. 127
     - 8 bit signed
   * - tree term ``127 - v``
     - 0 .. 255
     - 8 bit
   * - ``T`` in pass 1, passes 2 and 3
     - 0 .. 32640, 0 .. 18360
     - 15 bit
   * - ``Wt1``, ``Wt2``, ``Wt3``
     - 0 .. 128, 0 .. 72, 0 .. 72
     - 8 bit
   * - product sum
     - taken modulo 2^21
     - 21 bit
   * - ring thresholds
     - 0 .. 6966
     - 13 bit

Cross-beat history and its clear
--------------------------------

Taps that reach into earlier beats read registered results of those beats. With fewer lanes than taps a tap can reach more than one beat back, so each history holds as many symbols as its window has taps rather than the last lanes of one beat.

.. list-table::
   :header-rows: 1

   * - register
     - contents
     - loaded
   * - ``anchor_history_q``
     - phase, diagonal flag and weight class of the last 16 input symbols
     - on ``valid_i``
   * - ``anchor_q``
     - phase of the latest diagonal symbol since the clear
     - on a valid beat leaving stage 1
   * - ``u_refine_2.decided_history_q``
     - ``x1``, usable flag and ``ring_1`` of the last eight symbols
     - on a valid beat leaving stage 6
   * - ``u_refine_3.decided_history_q``
     - ``x2``, usable flag and ``ring_2`` of the last eight symbols
     - on a valid beat leaving stage 12
   * - ``output_history_q``
     - ``x2`` and non-zero flag of the last eight symbols
     - on a valid beat leaving stage 18

Every history register is reset and changes only on valid beats, so the output depends only on the sequence of valid beats. The clear is applied to the beat that carries ``sb.first``. That beat sees history entries of zero-magnitude symbols and an anchor of phase 0 in place of the registers, and the registers then load from the cleared window. Stages 1, 2, 7, 13 and 19 apply the clear as the beat passes each of them. A cleared entry of a refinement or output window keeps its phase and ring, because only its usable or non-zero flag decides whether it is used.

Values the algorithm leaves open
--------------------------------

The decided ring of a zero-magnitude symbol and of every QPSK symbol is output as inner. Zero-magnitude symbols are never taps and QPSK weights are all 1, so neither value reaches ``d``. The tentative class of a QPSK symbol is not used.

Penalty against the serial algorithm
------------------------------------

Pass 1 decides without any earlier decision, and passes 2 and 3 decide with the decisions of the pass before, so ``d`` can differ from that of a serial detector, in which every reference uses final decisions. The penalty is measured by ``make lookahead`` in the look-ahead penalty section of the performance chapter. The figures there were taken with the two-pass detector and must be measured again for this one.

Timing
------

The unit alone was synthesized at 48 lanes for the ASAP7 slow corner at 1667 ps with ``make synth TOP=pcr_msdd RTL_F=rtl/pcr_msdd.f SYN_SDC=syn/pcr_msdd.sdc SYN_PARAMS='LANES=48 POL=0'``. The constraints put the port budgets of the top level (333 ps, a fifth of the period) on the unit's own ports. Its inputs are register outputs of the tracker in the block, so the budget is pessimistic for stage 1. Every endpoint meets setup. The report script of ``make synth`` stops on the empty list of failing endpoints that a run without violations writes, so the figures below were read from the report files of that run.

.. list-table::
   :header-rows: 1

   * - figure
     - value
   * - worst setup slack, netlist (ideal clock, wires by fan-out)
     - +7.8 ps, anchor prefix of stage 1 from the modulation bit
   * - total negative slack, netlist
     - 0
   * - worst setup slack, estimate of the layout
     - +0.3 ps, total weight of pass 3
   * - cells
     - 429,437
   * - flip-flops
     - 64,652
   * - area
     - 57,449 um2
   * - run time
     - 121 s wall with two threads

The slack of a path varies by up to about 50 ps between runs on nearly the same RTL. With the whole anchor prefix in stage 1 the same synthesis missed the clock by 38 ps at ``base1``, and with a chain of eight muxes in place of the balanced select of stage 17 the estimate of the layout met the output stage with 5 ps to spare. The unit is about 1.7 times the size of the two-pass detector it replaces (254,529 cells and 34,398 um2 in the same synthesis). It adds a third normalization, a second tap term per tap in passes 2 and 3, the outer base and seven stages of beat pipeline. Both figures are met with almost nothing to spare, so stage 1 and the window stages of passes 2 and 3 are the first places to look when the unit changes.

The figures above were taken before the final add of the total weights of passes 2 and 3 was given a stage of its own. With the add and the table read in one stage, ``make synth`` at full size missed the clock at the scale registers of passes 2 and 3 by 44 ps in the continuous build and by 20 ps in the burst build. With the stage added, no endpoint of the unit failed in either build of ``make synth``.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - name
     - module
     - check
   * - ``InputKnown``
     - ``pcr_msdd``
     - ``valid_i`` and the used fields of every valid input beat are known
   * - ``AnchorHistoryHolds``, ``AnchorHolds``, ``HistoryHolds``, ``OutputHistoryHolds``
     - ``pcr_msdd``, ``pcr_msdd_refine``
     - no history register changes in a clock without a valid beat at its stage
   * - ``HistoryClears``
     - ``pcr_msdd_refine``
     - with fewer lanes than taps, the history entries older than a clear beat load as unusable
   * - ``NormOneAligned``, ``NormTwoAligned``, ``NormThreeAligned``
     - ``pcr_msdd``
     - the three normalizations stay aligned with the valid pipeline
   * - ``FixedLatency``, ``FirstKeepsItsBeat``
     - ``pcr_msdd``
     - ``valid_o`` is ``valid_i`` of 19 clocks before, and ``sb_o.first`` belongs to that beat, checked against a shift register that moves every clock
   * - ``OffsetOfPassThree``
     - ``pcr_msdd``
     - ``fold8(d)`` equals ``fold8(e3)`` of the same beat
   * - ``QpskRingInner``, ``ZeroRingInner``, ``QpskInner``
     - ``pcr_msdd``, ``pcr_msdd_decide``
     - QPSK and zero-magnitude symbols leave with the inner ring
   * - ``InnerMatches``, ``OuterMatches``
     - ``pcr_msdd_thresholds``
     - both threshold tables equal ``threshold_inner`` and ``threshold_outer`` of the package for the envelope of their beat
   * - ``TotalMatches``
     - ``pcr_msdd_norm``
     - each total weight equals the sum of the enabled tap weights
   * - ``CorrectionBounded``
     - ``pcr_msdd_norm``
     - every correction lies in -135 .. 134, the range of a weighted mean of ``fold8`` values scaled by ``recip`` for any total up to 128
   * - ``PhaseMatches``
     - ``pcr_msdd_norm``
     - each result equals ``offset - corr(S, Wt)`` computed plainly from its inputs with the package's shift-add product
   * - ``ScaleMatchesRecip``
     - ``pcr_msdd_norm``
     - the scale table equals ``recip`` for the totals 1 .. 127, once at the start of simulation
   * - ``OutputKnown``
     - ``pcr_msdd``
     - every valid output beat is known

The carry-save trees check their rows against a plain sum in simulation.

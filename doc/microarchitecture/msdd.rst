MSDD
====

``pcr_msdd`` turns the derotated phase ``psi`` of one polarization into the differential phase ``d`` that the slicer decides. The top level places one instance per polarization, and the parameter ``POL`` selects which envelope of the sideband the instance uses. The arithmetic is that of the MSDD section of the algorithm chapter, bit for bit.

The serial algorithm has a loop from symbol to symbol, because the decision of one symbol feeds the reference of the next. Forty-eight symbols arrive in every clock, so the unit breaks the loop with a four-pass block look-ahead. Pass 1 estimates the carrier phase of every lane from raw inputs only and makes a tentative decision with it. Passes 2 and 3 each refine a lane's estimate about its own estimate of the pass before, with the decisions of that pass on a window of 16 symbols centred on the lane. Pass 4 refines once more over the ``L`` symbols before the lane. The output stage takes the quadrant from the pass-3 decision of the nearest predecessor. No result of a pass feeds another lane of the same pass, and the only state carried from beat to beat is held in history registers. The unit has exactly ``LAT_MSDD`` = 25 register stages and no stall. A bubble passes as a bubble.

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
     - uses ``first``, ``burst.open_lane``, ``burst.end_lane``, ``env[POL]``, ``settings.modulation`` and ``settings.lsel``
   * - ``valid_o``
     - out
     - ``logic``
     - output beat valid, ``valid_i`` delayed by 25 clocks
   * - ``polar_o``
     - out
     - ``polar_t [LANES-1:0]``
     - phase field holds ``d``, ring field holds ``ring_4``, magnitude and flags are passed through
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
     - input flags, beat pipeline, the passes as one generated block, output stage
   * - ``pcr_msdd_anchor``
     - 1
     - pass-1 window, anchor and outer base, differences, tap flags and total weight in stages 1 and 2
   * - ``pcr_msdd_norm``
     - 4 (one for pass 1, one inside each refinement)
     - weighted tap sum, scaling and ``offset - corr`` in three stages, four when it sums the total weight itself
   * - ``pcr_msdd_thresholds``
     - 1
     - the 16 ring thresholds of the beat from ``env[POL]`` in two stages
   * - ``pcr_msdd_decide``
     - 4
     - ring rule and sub-point removal of one pass, one stage
   * - ``pcr_msdd_refine``
     - 3
     - tap window of passes 2, 3 and 4 and its normalization, five stages

Every pass carries its result as the error ``ep = psi - Cp`` rather than the estimate ``Cp``. The decision of a pass needs only ``tp = fold8(ep)``, and the taps of the next pass are ``fold8(x - C) = fold8(x - psi + e)``, which needs eight bits of each operand.

Input flags
-----------

On the beat with ``sb.first`` the lanes below ``sb.burst.open_lane`` are handled as zero magnitude (absent), and so are the lanes at or above ``sb.burst.end_lane`` on every beat. A symbol is a tap symbol when it is neither absent nor saturated. Only tap symbols enter a tap, a base, the anchor or a sub-point average. An absent symbol is decided inner and is never the quadrant predecessor, while a saturated symbol is decided as usual and may be the quadrant predecessor. The zero flag passed on to the slicer is the input's own. In the continuous build ``open_lane`` is always 0 and ``end_lane`` always ``LANES``.

Pipeline
--------

A pass takes six stages, so pass ``p`` decides in stage ``6p`` and its normalization delivers ``ep`` in stage ``6p - 1``.

.. list-table::
   :header-rows: 1

   * - stage
     - logic
     - registers loaded
   * - 1
     - pass-1 window, diagonal flags, all but the last level of the anchor prefix within the beat, latest outer tap symbol of each lane's window, last tap symbol of the beat
     - window, partial prefix, outer base, last tap symbol, anchor history
   * - 2
     - last prefix level, selection of ``base1``, ``fold8`` differences to ``base1`` (8 bit), ``psi - base1`` (10 bit), sub-point mode and total weight ``Wt1``, new anchor
     - differences, tap enables by ring, ``Wt1``, offset, anchor
   * - 3
     - weighted tap terms and sub-point constants, carry-save tree of 32 terms, scale table read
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
     - usable flags, pass-2 window over 16 taps, ``x1 + (e1 - psi)`` per tap (8 bit), tap weights summed in groups of four
     - differences, tap enables by ring, weights of four taps summed, ``e1``, pass-2 history
   * - 8
     - sum of the four group weights (8 bit), weighted tap terms, carry-save tree of 32 terms (two per tap)
     - ``Wt2``, sum and carry rows (16 bit), ``e1``
   * - 9
     - scale table read from ``Wt2``
     - sum and carry rows, ``m``, ``s``, table constant, ``e1``
   * - 10 and 11
     - the tap tree part of stages 4 and 5, giving ``e2``
     - two 21 bit rows and ``s``, then ``e2``
   * - 12
     - pass-2 decision and ``e2 - psi``
     - ``x2``, ``ring_2``, ``e2``, ``e2 - psi``
   * - 13 to 18
     - pass 3 as stages 7 to 12, giving ``e3``, ``x3`` and ``ring_3``, and the tap limit of ``L`` for pass 4
     - as stages 7 to 12, pass-3 history, limit
   * - 19 to 23
     - pass 4 over ``L`` taps as stages 7 to 11, with eight taps and a tree of 16 terms, giving ``e4``
     - as stages 7 to 11, pass-4 history
   * - 24
     - pass-4 decision, ``psi - e4 + 128``, tap limit of ``L`` and clear for the output
     - ``ring_4``, ``e4``, ``C4 + 128``, limit, clear
   * - 25
     - balanced select of the nearest predecessor within ``L`` that is not absent, 10 bit subtraction, quadrant add
     - ``d``, ring and passed fields, output history

Every stage holds at most one adder of up to 22 bits in series, or two of up to 10 bits, with their muxes. Stage 1 holds no adder. Its path runs from the input ports through the absent and tap flags, whose opening lane reaches all lanes, and five levels of 2:1 muxes in the anchor prefix at 48 lanes. The prefixes of stage 1 are formed for both modulations, since a QPSK tap symbol is always diagonal and never outer, and the modulation bit, which reaches every lane late, only selects behind them. The last prefix level and the selection of ``base1`` sit in front of the subtractions of stage 2. The decided phase ``x4`` is not used, because the quadrant comes from ``x3``, so its register is removed in synthesis and ``x3`` travels with the beat from stage 18 to stage 24 instead. The tap limits of ``L`` and the clear of the output window reach all 48 lanes, so they are decoded one stage ahead of their use and registered.

The thresholds depend only on the envelope of the beat. They are computed once per beat and carried in the beat pipeline from stage 5 to stage 23, where each decision selects the pair of its lane's bin.

Pass 1
------

A tap symbol is diagonal when its tentative class is inner or outer, and every QPSK tap symbol is diagonal. Stage 1 lays out a window of the 16 symbols before the beat followed by the ``LANES`` symbols of the beat, so that tap ``i`` of lane ``j`` is window entry ``16 + j - i``.

For 16-QAM, ``base1`` of a lane is the phase of the latest outer-class tap symbol among the 16 before it. A second parallel prefix over the window of ``16 + LANES`` entries finds it in four levels, since each entry then covers itself and the 15 entries before it, and lane ``j`` reads entry ``15 + j``. QPSK symbols enter the window as inner, so the outer base is never found for QPSK.

When a lane has no outer tap symbol in its window, and always for QPSK, ``base1`` is the phase of the latest diagonal tap symbol on an earlier lane of the beat, or the anchor register when there is none. A parallel prefix over ``LANES + 1`` entries finds that lane, with entry ``n + 1`` holding lane ``n`` and entry 0 never found. It takes ``ceil(log2(LANES + 1))`` levels (six at 48 lanes, three at 4 lanes), all but the last in stage 1. The anchor register is phase 0 on the beat with ``sb.first``. A third prefix in stage 1 finds the last tap symbol of the beat. The anchor register then takes, in this order, the phase of the last diagonal tap symbol of the beat, or for a beat with a tap symbol but no diagonal one (16-QAM) the sub-point of its last middle symbol that lies nearest the old anchor (``p - 76`` when ``fold8(p - anchor)`` is at least 0, else ``p + 76``), or keeps its value. Stage 2 forms both sums of ``p`` beside the 8 bit subtraction and selects one, so the loop of the register holds one subtraction and two muxes.

A tap of pass 1 is enabled when its symbol is diagonal, at every distance from 1 to 16 and for every ``L``. Its weight (``weight1``) is 1 for inner and 8 for outer in 16-QAM and 1 in QPSK, so ``Wt1`` is the count of inner taps plus eight times the count of outer taps and reaches 128 when all 16 taps are outer. A 16-QAM lane whose window holds no diagonal tap symbol is in sub-point mode. Its taps are the tap symbols of the window (all of middle class), each with weight 1 and the difference ``h = v - 76`` for ``v >= 0`` and ``v + 76`` otherwise, where ``v = fold8(psi - base1)``, so ``Wt1`` is their count. Stage 2 registers ``v`` and enables each tap of such a lane on the middle ring, which no other tap of pass 1 uses, and the normalization adds the 76 to every middle tap. A mode flag per lane, fanned out to every term of the lane's tree, missed the clock in stage 3. The normalization receives ``psi - base1`` as its offset and returns ``e1 = psi - C1``.

Decisions
---------

``pcr_msdd_decide`` applies the slicer's ring rule to ``rho`` and ``tp = fold8(ep)`` with the thresholds of the beat, and removes the sub-point offset by a mux between ``psi``, ``psi - 76`` and ``psi + 76``. The two sums are formed beside the ring rule, so no adder follows the decision. An absent symbol and every QPSK symbol are decided inner with ``x = psi``.

Passes 2, 3 and 4
-----------------

``pcr_msdd_refine`` holds the window of one refinement pass. Its parameter ``AHEAD`` is 8 for passes 2 and 3 and 0 for pass 4. Lane ``j`` takes ``F = min(AHEAD, LANES - 1 - j)`` taps from the lanes after it in the same beat and the rest of its taps from the symbols before it, 16 in all for passes 2 and 3 and 8 for pass 4, of which the distances beyond ``L`` are disabled. The results of the pass before are complete for the whole beat when its decision register loads, so the taps ahead need no extra stage.

A tap is enabled when its symbol is usable. For passes 2 and 3 a symbol is usable when it is a tap symbol and, for 16-QAM, its decided ring of the pass before is middle exactly when its tentative class is middle. For pass 4 it is usable when it is a tap symbol and, for 16-QAM, not a symbol of inner or outer class decided middle by pass 3. ``pcr_msdd`` forms the usable flag of each symbol from the decision register and the flags that travel with the symbol, in front of the window. The weight of a tap follows the decided ring of the pass before (1 inner, 5 middle, 9 outer), so ``Wtp`` is at most 144 in passes 2 and 3 and 72 in pass 4. The difference of a tap is ``fold8(x - psi + e)`` of the lane. ``e - psi`` is formed once per lane beside the decision of the pass before and registered, so the window stage holds one 8 bit add per tap and the tap flag. The normalization receives ``e(p-1)`` as its offset and returns ``ep = e(p-1) - corr(Sp, Wtp)``. With no enabled tap the correction is zero, which gives ``Cp = C(p-1)`` without a special case.

Output stage
------------

With ``a`` the pass-3 decided phase ``x3`` of the nearest predecessor within ``L`` that is not absent, the algorithm forms ``ref = a + fold8(C4 - a)`` and ``d = psi - ref``. Since ``fold8(v) = v - 256 q`` with ``q`` the top two bits of ``v + 128``, the reference equals ``C4 - 256 q``, and::

    q = bits 9 .. 8 of (C4 + 128 - a)
    d = e4 + (q << 8)                  modulo 2^10

``C4 + 128 = psi - e4 + 128`` is formed in stage 24, so stage 25 holds the priority select of ``a``, one 10 bit subtraction and a 2 bit add. With no such predecessor within ``L``, ``q`` is 0 and ``d = e4``. The low eight bits of ``d`` are always those of ``e4``, so the slicer's ring of a symbol equals ``ring_4``, which the unit passes on in the ring field.

Normalization
-------------

``pcr_msdd_norm`` computes ``offset - corr(S, Wt)`` per lane with ``corr(S, Wt) = (S * m + 2^(s-1)) >>> s`` and ``S`` the weighted sum of the tap differences ``v``. It never forms ``S`` or the correction in binary. Every tap enters the tree as ``127 - v`` (``v`` with its low seven bits inverted), so every term is positive and the tree needs no sign extension. A weight is split into its set bits, and each tap contributes one shifted copy of its term per set bit, selected by its ring (one copy per tap for the weights 1, 4 and 8 of pass 1, two for the weights 1, 5 and 9 of the refinements). Each tap arrives as one enable per ring, decoded in the stage before, so that the tap tree does not wait for a ring decode and its fan-out. A sub-point tap of pass 1 enters as the low seven bits of ``127 - v`` and a constant of 76 for ``v >= 0`` or 52 (128 - 76) otherwise, which together equal ``127 - h`` and keep both operands positive. The tree sum ``T`` equals ``127 * Wt - S``. Since ``offset - floor(z / 2^s) = floor((offset * 2^s - z + 2^s - 1) / 2^s)`` for every integer ``z``, the result is::

    phase = ((offset << s) + T * m + K) >> s        modulo 2^10
    K     = 2^(s-1) - 1 - 127 * Wt * m              modulo 2^21

``K`` depends on ``Wt`` alone. A constant table of ``m``, ``s`` and ``K``, indexed by the total weight (256 entries), is filled at elaboration. Pass 1 hands its total over in binary from stage 2, and the table is read in stage 3 beside the tree. A refinement hands over the tap enables and the weights of its taps summed in groups of four, which its window stage forms beside the differences (``SPLIT_TABLE``). The first stage of the normalization adds the four group sums (two in pass 4) beside the tap tree, and the table is read from the registered total in the next stage. Each placement of the whole weight tree missed the clock at full size: in the window stage, in the first stage of the normalization (by 53.0 ps in ``make synth`` of the continuous build), and with the final add beside the table read (by 44 ps). The product ``T * m`` with ``m`` in 8 .. 16 is formed from ``m``'s bits as at most four shifted copies of each of the two rows of the tree, which are compressed with ``offset << s`` and ``K`` into one 21 bit add. Only bits ``s + 9`` .. ``s`` of the sum are kept, and every sum may wrap at 21 bits because ``s`` is at most 11.

The table follows the algorithm's formula for ``recip`` (``s = floor(log2 Wt) + 4`` and the largest ``m`` with ``2 * Wt * m <= 2^(s+1) + Wt``) for every total from 1 to 255, and it equals ``pcr_pkg::recip`` for the totals 1 .. 127, which the simulation checks for every total at its start. A total of zero takes ``m`` = 8, ``s`` = 10, as ``recip`` does.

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
   * - ``T`` in pass 1, passes 2 and 3, pass 4
     - 0 .. 32640, 0 .. 36720, 0 .. 18360
     - 15, 16 and 15 bit
   * - ``Wt1``, ``Wt2``, ``Wt3``, ``Wt4``
     - 0 .. 128, 0 .. 144, 0 .. 144, 0 .. 72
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
   * - ``u_anchor.anchor_history_q``
     - phase, tap and diagonal flags and weight class of the last 16 input symbols
     - on ``valid_i``
   * - ``u_anchor.anchor_q``
     - the anchor register
     - on a valid beat leaving stage 1
   * - ``g_pass[2].g_refine.u_refine.decided_history_q``
     - ``x1``, usable flag and ``ring_1`` of the last 16 symbols
     - on a valid beat leaving stage 6
   * - ``g_pass[3].g_refine.u_refine.decided_history_q``
     - ``x2``, usable flag and ``ring_2`` of the last 16 symbols
     - on a valid beat leaving stage 12
   * - ``g_pass[4].g_refine.u_refine.decided_history_q``
     - ``x3``, usable flag and ``ring_3`` of the last eight symbols
     - on a valid beat leaving stage 18
   * - ``output_history_q``
     - ``x3`` and present flag of the last eight symbols
     - on a valid beat leaving stage 24

Every history register is reset and changes only on valid beats, so the output depends only on the sequence of valid beats. The clear is applied to the beat that carries ``sb.first``. That beat sees history entries of absent symbols and an anchor of phase 0 in place of the registers, and the registers then load from the cleared window. Stages 1, 2, 7, 13, 19 and 25 apply the clear as the beat passes each of them. A cleared entry of a refinement or output window keeps its phase and ring, because only its usable or present flag decides whether it is used.

Values the algorithm leaves open
--------------------------------

The decided ring of an absent symbol and of every QPSK symbol is output as inner. Absent symbols are never taps and QPSK weights are all 1, so neither value reaches ``d``. The tentative class of a QPSK symbol is not used.

Penalty against the serial algorithm
------------------------------------

Pass 1 decides without any earlier decision, and each later pass decides with the decisions of the pass before, so ``d`` can differ from that of a serial detector, in which every reference uses final decisions. The penalty is measured by ``make lookahead`` in the look-ahead penalty section of the performance chapter.

Timing
------

The three-pass unit was synthesized alone at 48 lanes for the ASAP7 slow corner at 1667 ps with ``make synth-one TOP=pcr_msdd RTL_F=rtl/pcr_msdd.f SYN_SDC=syn/pcr_msdd.sdc SYN_PARAMS='LANES=48 POL=0'``. The constraints put the port budgets of the top level (333 ps, a fifth of the period) on the unit's own ports. Its inputs are register outputs of the tracker in the block, so the budget is pessimistic for stage 1. That run met every endpoint: +7.8 ps in the netlist report (anchor prefix of stage 1 from the modulation bit), +0.3 ps by the estimate of the layout (total weight of pass 3), 429,437 cells, 64,652 flip-flops and 57,449 um2.

The four-pass unit misses the clock in the netlist report of the same command, and the estimate of the layout meets it with 4 ps to spare. The three failing groups are stage 1 from the sideband (the opening lane and the modulation in front of the anchor prefix) and the first stage of the normalization of pass 1 (32 tree terms beside the table read) and of the refinements.

.. list-table::
   :header-rows: 1

   * - figure
     - value
   * - worst setup slack, netlist (ideal clock, wires by fan-out)
     - -142.8 ps, sideband into the anchor prefix of stage 1 (42 endpoints)
   * - other failing groups, netlist
     - -70.2 ps into the normalization of pass 1 (53 endpoints), -66.5 ps into a refinement's normalization (19 endpoints)
   * - total negative slack, netlist
     - -5,651 ps over 114 endpoints
   * - worst setup slack, estimate of the layout
     - +4 ps
   * - cells
     - 690,084
   * - flip-flops
     - 103,459
   * - area
     - 93,301 um2
   * - run time
     - 1,674 s wall with two threads on a loaded machine

The slack of a path varies by up to about 50 ps between runs on nearly the same RTL.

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
     - ``pcr_msdd_anchor``, ``pcr_msdd_refine``, ``pcr_msdd``
     - no history register changes in a clock without a valid beat at its stage
   * - ``HistoryClears``
     - ``pcr_msdd_refine``
     - with fewer lanes than taps, the history entries older than a clear beat load as unusable
   * - ``TapsOneAligned``, ``NormAligned``
     - ``pcr_msdd``
     - the pass-1 window and the four normalizations stay aligned with the valid pipeline
   * - ``FixedLatency``, ``FirstKeepsItsBeat``
     - ``pcr_msdd``
     - ``valid_o`` is ``valid_i`` of 25 clocks before, and ``sb_o.first`` belongs to that beat, checked against a shift register that moves every clock
   * - ``OffsetOfLastPass``
     - ``pcr_msdd``
     - ``fold8(d)`` equals ``fold8(e4)`` of the same beat
   * - ``QpskRingInner``, ``ZeroRingInner``, ``QpskInner``
     - ``pcr_msdd``, ``pcr_msdd_decide``
     - QPSK and zero-magnitude symbols leave with the inner ring, and every pass decides them inner
   * - ``InnerMatches``, ``OuterMatches``
     - ``pcr_msdd_thresholds``
     - both threshold tables equal ``threshold_inner`` and ``threshold_outer`` of the package for the envelope of their beat
   * - ``TotalMatches``
     - ``pcr_msdd_norm``
     - each total weight equals the sum of the enabled tap weights
   * - ``CorrectionBounded``
     - ``pcr_msdd_norm``
     - every correction lies in -135 .. 134, the range of a weighted mean of ``fold8`` values scaled by ``recip`` for any total up to 255
   * - ``PhaseMatches``
     - ``pcr_msdd_norm``
     - each result equals ``offset - corr(S, Wt)`` computed plainly from its inputs with the package's shift-add product, with the sub-point differences ``h`` in sub-point mode
   * - ``ScaleMatchesRecip``
     - ``pcr_msdd_norm``
     - the scale table equals ``recip`` for the totals 1 .. 127, once at the start of simulation
   * - ``OutputKnown``
     - ``pcr_msdd``
     - every valid output beat is known

The carry-save trees check their rows against a plain sum in simulation.

MSDD
====

``pcr_msdd`` turns the derotated phase ``psi`` of one polarization into the differential phase ``d`` that the slicer decides. The top level places one instance per polarization, and the parameter ``POL`` selects which envelope of the sideband the instance uses. The arithmetic is that of the MSDD section of the algorithm chapter, bit for bit.

The serial algorithm has a loop from symbol to symbol, because the sub-point decision of a middle-ring symbol feeds the reference of the next symbols. Forty-eight symbols arrive in every clock, so the unit breaks the loop with a two-pass block look-ahead. Pass 1 forms a reference for every lane from raw inputs only and makes a tentative ring decision with it. Pass 2 removes the tentative sub-point offsets and forms the final reference. Within a beat no result of one lane feeds another lane of the same pass, and the only state carried from beat to beat is held in history registers. The unit has exactly ``LAT_MSDD`` = 10 register stages and no stall. A bubble passes as a bubble.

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
     - derotated phase ``psi``, magnitude, tentative ring, zero and saturation flags
   * - ``sb_i``
     - in
     - ``sideband_t``
     - uses ``first``, ``env[POL]``, ``settings.modulation`` and ``settings.lsel``
   * - ``valid_o``
     - out
     - ``logic``
     - output beat valid, ``valid_i`` delayed by 10 clocks
   * - ``polar_o``
     - out
     - ``polar_t [LANES-1:0]``
     - phase field holds ``d``, ring field holds the pass-1 ring, magnitude and flags are passed through
   * - ``sb_o``
     - out
     - ``sideband_t``
     - ``sb_i`` of the same beat

Pipeline
--------

The two passes share one normalization block, ``pcr_msdd_norm``, which is instanced twice, with 16 taps for pass 1 and 8 for pass 2. It takes per lane the tap differences with their enables and ring classes, the total weight of the enabled taps and an offset, and returns the offset minus the normalized correction three stages later. Stages 2 and 7 assemble the tap windows and feed it. Stage 6 makes the pass-1 decisions.

.. list-table::
   :header-rows: 1

   * - stage
     - logic
     - registers loaded
   * - 1
     - pass-1 window, diagonal flags, anchor prefix select
     - window, ``base1`` of every lane, anchor history, anchor
   * - 2
     - ``fold8`` differences to ``base1`` (8 bit), ``psi - base1`` (10 bit), total weight ``Wt1``
     - differences, tap enables and classes, ``Wt1``, offset
   * - 3
     - weighted tap terms, carry-save tree of 16 terms in six 3:2 levels, scale table read
     - sum and carry rows (15 bit), ``m``, ``s``, table constant
   * - 4
     - shifted copies of both rows selected by ``m``, offset shifted by ``s``, ten terms in five 3:2 levels, carry-save form of the 16 ring thresholds
     - two 21 bit rows, ``s``, threshold sum and carry
   * - 5
     - final add (21 bit), bits ``s + 9`` .. ``s`` as ``e1 = psi - ref1``, final add of the thresholds (22 bit), ``psi - 76`` and ``psi + 76``
     - ``e1``, thresholds, offset candidates
   * - 6
     - angle bin of ``t1 = fold8(e1)``, threshold select, ring rule, choice of ``x``
     - ``x``, pass-1 ring
   * - 7
     - pass-2 window, nearest non-zero tap as ``base2``, ``fold8`` differences, ``psi - base2``, total weight ``Wt2``
     - differences, tap enables and classes, ``Wt2``, offset, decided history
   * - 8
     - as stage 3 on 8 terms in four 3:2 levels
     - rows, ``m``, ``s``, table constant
   * - 9
     - as stage 4
     - rows, ``s``
   * - 10
     - as stage 5, giving ``d = psi - ref2``
     - outputs

Every stage holds at most one adder of up to 22 bits in series, or two of up to 13 bits, with their muxes. Stage 1 holds no adder. Its path runs from the modulation bit of the sideband through the diagonal flags and six levels of 2:1 muxes in the prefix select at 48 lanes. The differences to ``base1`` are taken from registers in stage 2, so that the fan-out of ``base1`` to 17 subtractors is not on the prefix path. The total weights are formed one stage ahead of the scale table that reads them.

Timing
------

The unit alone was synthesized at 48 lanes for the slow corner at 1667 ps, with the port budgets of the top level on its own ports. Every stage meets setup. The table gives the worst slack of each stage by the netlist figure (ideal clock, wires by fan-out). Stage 1 is timed from the input ports, which carry an input delay of 333 ps there and are register outputs of the tracker in the block. The estimate of the layout meets the period with 5 ps to spare, on the path of stage 7. The unit has 254,529 cells, 36,855 flip-flops and an area of 34,398 um2. In the synthesis of the whole continuous build no endpoint inside either detector fails.

.. list-table::
   :header-rows: 1

   * - stage
     - worst endpoint
     - slack
   * - 1
     - ``base1``
     - +28 ps
   * - 2
     - ``Wt1``
     - +374 ps
   * - 3
     - rows of the pass-1 tree
     - +111 ps
   * - 4
     - thresholds in carry-save form
     - +349 ps
   * - 5
     - ``e1``
     - +268 ps
   * - 6
     - ``x``
     - +89 ps
   * - 7
     - offset of pass 2
     - +64 ps
   * - 8, 9
     - rows of the pass-2 tree and product
     - above +400 ps
   * - 10
     - ``d``
     - +223 ps

Pass 1
------

A symbol is diagonal when it is not zero magnitude and its tentative class is inner or outer. Every non-zero QPSK symbol is diagonal. Stage 1 lays out a window of the 16 symbols before the beat followed by the ``LANES`` symbols of the beat, so that tap ``i`` of lane ``j`` is window entry ``16 + j - i``.

``base1`` of a lane is the phase of the latest diagonal symbol before it. A parallel prefix over ``LANES + 1`` entries finds it, with entry 0 holding the anchor register and entry ``n + 1`` holding lane ``n``. Entry 0 always counts as found, so every lane receives a valid ``base1`` after ``ceil(log2(LANES + 1))`` levels (six at 48 lanes, three at 4 lanes). The last entry of the prefix becomes the new anchor.

Only the low eight bits of the tap phases enter ``fold8``, so the differences are 8 bit subtractions. A tap of pass 1 is enabled when its symbol is diagonal, at every distance from 1 to 16 and for every ``L``. Its weight is 1 for inner and 8 for outer in 16-QAM and 1 in QPSK, so ``Wt1`` is the count of inner taps plus eight times the count of outer taps and reaches 128 when all 16 taps are outer.

With no enabled tap the weighted sum is zero and the normalization returns zero, so ``ref1 = base1`` needs no special case. The unit never forms ``ref1`` itself. It carries ``e1 = psi - ref1`` instead, computed as ``(psi - base1) - corr``, since ``t1`` is ``fold8(e1)``.

Stage 6 applies the slicer's ring rule to ``mag`` and ``t1``. The 16 thresholds of the beat are computed once per beat from ``env[POL]`` in stages 4 and 5. The offset ``o1`` is removed by a mux between ``psi``, ``psi - 76`` and ``psi + 76``, which stage 5 prepares.

Pass 2
------

A tap of pass 2 is enabled when its symbol is not zero magnitude and its distance is at most ``L``. Its weight follows the pass-1 ring (1 inner, 4 middle, 8 outer), so ``Wt2`` is at most 64. ``base2`` is ``x`` of the nearest enabled tap, found by a priority select over the eight taps. When no tap is enabled, ``ref2 = ref1``, so stage 7 hands the normalization ``e1`` as its offset and the correction is zero, which gives ``d = e1``.

Normalization
-------------

``pcr_msdd_norm`` computes ``offset - corr(S, Wt)`` per lane with ``corr(S, Wt) = (S * m + 2^(s-1)) >>> s`` and ``S`` the weighted sum of the tap differences ``v``. It never forms ``S`` or the correction in binary. Every tap enters the tree as ``127 - v`` (``v`` with its low seven bits inverted), so every term is positive and the tree needs no sign extension. Its sum ``T`` equals ``127 * Wt - S``. Since ``offset - floor(z / 2^s) = floor((offset * 2^s - z + 2^s - 1) / 2^s)`` for every integer ``z``, the result is::

    phase = ((offset << s) + T * m + K) >> s        modulo 2^10
    K     = 2^(s-1) - 1 - 127 * Wt * m              modulo 2^21

``K`` depends on ``Wt`` alone. A constant table of ``m``, ``s`` and ``K``, indexed by the total weight, is filled at elaboration. The product ``T * m`` with ``m`` in 8 .. 16 is formed from ``m``'s bits as at most four shifted copies of each of the two rows of the tree, which are compressed with ``offset << s`` and ``K`` into one 21 bit add. Only bits ``s + 9`` .. ``s`` of the sum are kept, and every sum may wrap at 21 bits because ``s`` is at most 11.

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
   * - ``T`` in pass 1, pass 2
     - 0 .. 32640, 0 .. 16320
     - 15 bit, 14 bit
   * - ``Wt1``, ``Wt2``
     - 0 .. 128, 0 .. 64
     - 8 bit
   * - product sum
     - taken modulo 2^21
     - 21 bit
   * - ring thresholds
     - 0 .. 6966
     - 13 bit

Cross-beat history and its clear
--------------------------------

Taps that reach into earlier beats read registered results of those beats. With fewer lanes than taps a tap can reach more than one beat back, so the histories hold the last 16 and the last eight symbols rather than the last lanes of one beat.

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
     - on ``valid_i``
   * - ``decided_history_q``
     - ``x``, non-zero flag and pass-1 ring of the last eight symbols
     - on a valid beat leaving stage 6

Every history register is reset and changes only on valid beats, so the output depends only on the sequence of valid beats. The clear is applied to the beat that carries ``sb.first``. That beat sees history entries of zero-magnitude symbols and an anchor of phase 0 in place of the registers, and the registers then load from the cleared window. Stage 1 and stage 7 apply the clear as the beat passes each of them.

Values the algorithm leaves open
--------------------------------

The pass-1 ring of a zero-magnitude symbol and of every QPSK symbol is output as inner, and its ``o1`` is 0. Neither value reaches ``d``, because zero-magnitude symbols are never taps and QPSK weights are all 1. The slicer makes its own ring decision from ``d``.

Penalty against the serial algorithm
------------------------------------

Pass 1 decides middle-ring sub-points without the final decisions of the symbols just before it, so ``d`` can differ from that of a serial detector, in which every reference uses final decisions. The penalty is measured in the look-ahead penalty section of the performance chapter. Its figures were taken with a pass-1 window of ``L`` symbols and must be measured again for the window of 16.

Assertions
----------

The unit checks that ``valid_i`` and the fields of every valid input beat that it uses are known, that the history registers hold their value in clocks without a valid beat, that both normalization blocks stay aligned with the valid pipeline, that every valid output beat is known and that the pipelined thresholds equal the package's threshold functions. The normalization block checks that each total weight equals the sum of the enabled tap weights, that its table equals ``recip`` for the totals 1 .. 127, and that each result equals ``offset - corr(S, Wt)`` computed plainly from its inputs with the package's shift-add product. Every correction must lie in -135 .. 134, the range of a weighted mean of ``fold8`` values scaled by ``recip`` for any ``Wt`` up to 128, so ``d`` stays within that distance of ``psi - base2``. The carry-save trees check their rows against a plain sum in simulation.

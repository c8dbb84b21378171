MSDD
====

``pcr_msdd`` turns the derotated phase ``psi`` of one polarization into the differential phase ``d`` that the slicer decides. The top level places one instance per polarization, and the parameter ``POL`` selects which envelope of the sideband the instance uses. The arithmetic is that of the MSDD section of the algorithm chapter, bit for bit.

The serial algorithm has a loop from symbol to symbol, because the sub-point decision of a middle-ring symbol feeds the reference of the next symbols. Forty-eight symbols arrive in every clock, so the unit breaks the loop with a two-pass block look-ahead. Pass 1 forms a reference for every lane from raw inputs only and makes a tentative ring decision with it. Pass 2 removes the tentative sub-point offsets and forms the final reference. Within a beat no result of one lane feeds another lane of the same pass, and the only state carried from beat to beat is held in history registers. The unit has exactly ``LAT_MSDD`` = 9 register stages and no stall. A bubble passes as a bubble.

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
     - output beat valid, ``valid_i`` delayed by 9 clocks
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

The two passes share one normalization block, ``pcr_msdd_norm``, which is instanced twice. It takes per lane the eight tap differences with their enables and ring classes and an offset, and returns the offset minus the normalized correction three stages later. Stage 1 and stage 6 assemble the tap windows and feed it. Stage 5 makes the pass-1 decisions.

.. list-table::
   :header-rows: 1

   * - stage
     - logic
     - registers loaded
   * - 1
     - pass-1 window, anchor prefix select, ``fold8`` differences to ``base1``, ``psi - base1``
     - differences, tap enables and classes, anchor history, anchor
   * - 2
     - weighted carry-save sum and final add (15 bit), total weight, ``recip`` lookup
     - ``S1``, ``m``, ``s``
   * - 3
     - ``S1 * m + 2^(s-1)`` as a carry-save sum of shifted terms with one final add (20 bit), carry-save form of the 16 ring thresholds
     - product, threshold sum and carry
   * - 4
     - shift by ``s``, ``e1 = psi - ref1`` (10 bit), final add of the thresholds (22 bit), ``psi - 76`` and ``psi + 76``
     - ``e1``, thresholds, offset candidates
   * - 5
     - angle bin of ``t1 = fold8(e1)``, threshold select, ring rule, choice of ``x``
     - ``x``, pass-1 ring
   * - 6
     - pass-2 window, nearest non-zero tap as ``base2``, ``fold8`` differences, ``psi - base2``
     - differences, tap enables and classes, decided history
   * - 7
     - as stage 2 on pass-2 taps
     - ``S2``, ``m``, ``s``
   * - 8
     - as stage 3
     - product
   * - 9
     - shift by ``s``, ``d = psi - ref2``
     - outputs

Every stage holds at most one adder of up to 22 bits in series, or two of up to 13 bits, with their muxes. The longest path is in stage 1. It runs from the modulation bit of the sideband through the diagonal flags, six levels of 2:1 muxes in the prefix select at 48 lanes and one 10 bit subtraction.

Pass 1
------

A symbol is diagonal when it is not zero magnitude and its tentative class is inner or outer. Every non-zero QPSK symbol is diagonal. Stage 1 lays out a window of the eight symbols before the beat followed by the ``LANES`` symbols of the beat, so that tap ``i`` of lane ``j`` is window entry ``8 + j - i``.

``base1`` of a lane is the phase of the latest diagonal symbol before it. A parallel prefix over ``LANES + 1`` entries finds it, with entry 0 holding the anchor register and entry ``n + 1`` holding lane ``n``. Entry 0 always counts as found, so every lane receives a valid ``base1`` after ``ceil(log2(LANES + 1))`` levels (six at 48 lanes, three at 4 lanes). The last entry of the prefix becomes the new anchor.

Only the low eight bits of the tap phases enter ``fold8``, so the differences are 8 bit subtractions. A tap of pass 1 is enabled when its symbol is diagonal and its distance is at most ``L``. Its weight is 1 for inner and 8 for outer in 16-QAM and 1 in QPSK.

With no enabled tap the weighted sum is zero and the normalization returns zero for any ``recip`` entry, so ``ref1 = base1`` needs no special case. The unit never forms ``ref1`` itself. It carries ``e1 = psi - ref1`` instead, computed as ``(psi - base1) - corr``, since ``t1`` is ``fold8(e1)``.

Stage 5 applies the slicer's ring rule to ``mag`` and ``t1``. The 16 thresholds of the beat are computed once per beat from ``env[POL]`` in stages 3 and 4. The offset ``o1`` is removed by a mux between ``psi``, ``psi - 76`` and ``psi + 76``, which stage 4 prepares.

Pass 2
------

A tap of pass 2 is enabled when its symbol is not zero magnitude and its distance is at most ``L``. Its weight follows the pass-1 ring (1 inner, 4 middle, 8 outer). ``base2`` is ``x`` of the nearest enabled tap, found by a priority select over the eight taps. When no tap is enabled, ``ref2 = ref1``, so stage 6 hands the normalization ``e1`` as its offset and the correction is zero, which gives ``d = e1``.

Normalization
-------------

``pcr_msdd_norm`` computes ``offset - corr(S, Wt)`` per lane with ``corr(S, Wt) = (S * m + 2^(s-1)) >>> s``. The eight weighted taps are reduced by a tree of four carry-save levels to one 15 bit add. ``Wt`` is at most 64. The product ``S * m`` with ``m`` in 8 .. 16 is formed from ``m``'s bits as at most four shifted copies of ``S``, which are compressed together with the rounding constant into one 20 bit add. Only the low 10 bits of the shifted product are kept, since every phase sum wraps at 10 bits.

.. list-table:: Value ranges
   :header-rows: 1

   * - quantity
     - range
     - width
   * - ``fold8`` difference
     - -128 .. 127
     - 8 bit signed
   * - ``S1``, ``S2``
     - -8192 .. 8128
     - 15 bit signed
   * - ``Wt1``, ``Wt2``
     - 0 .. 64
     - 7 bit
   * - ``S * m + 2^(s-1)``
     - -131072 .. 130560
     - 20 bit signed
   * - ring thresholds
     - 0 .. 6966
     - 13 bit

Cross-beat history and its clear
--------------------------------

Taps that reach into earlier beats read registered results of those beats. With fewer than eight lanes a tap can reach two beats back, so both histories hold the last eight symbols rather than the last lanes of one beat.

.. list-table::
   :header-rows: 1

   * - register
     - contents
     - loaded
   * - ``anchor_history_q``
     - phase, diagonal flag and weight class of the last eight input symbols
     - on ``valid_i``
   * - ``anchor_q``
     - phase of the latest diagonal symbol since the clear
     - on ``valid_i``
   * - ``decided_history_q``
     - ``x``, non-zero flag and pass-1 ring of the last eight symbols
     - on a valid beat leaving stage 5

Every history register is reset and changes only on valid beats, so the output depends only on the sequence of valid beats. The clear is applied to the beat that carries ``sb.first``. That beat sees history entries of zero-magnitude symbols and an anchor of phase 0 in place of the registers, and the registers then load from the cleared window. Stage 1 and stage 6 apply the clear as the beat passes each of them.

Values the algorithm leaves open
--------------------------------

The pass-1 ring of a zero-magnitude symbol and of every QPSK symbol is output as inner, and its ``o1`` is 0. Neither value reaches ``d``, because zero-magnitude symbols are never taps and QPSK weights are all 1. The slicer makes its own ring decision from ``d``.

Penalty against the serial algorithm
------------------------------------

Pass 1 decides middle-ring sub-points without the final decisions of the symbols just before it, so ``d`` can differ from that of a serial detector, in which every reference uses final decisions. The penalty of the two-pass structure has not been measured yet. It is to be measured against the floating-point serial model at BER 1e-3 for L = 1, 2, 4 and 8.

Assertions
----------

The unit checks that ``valid_i`` and the fields of every valid input beat that it uses are known, that the history registers hold their value in clocks without a valid beat, that both normalization blocks stay aligned with the valid pipeline, that every valid output beat is known, that the carry-save products equal the package's shift-add product and that the pipelined thresholds equal the package's threshold functions. Every correction must lie in -135 .. 134, the range of a weighted mean of ``fold8`` values scaled by ``recip`` for any ``Wt`` up to 64, so ``d`` stays within that distance of ``psi - base2``.

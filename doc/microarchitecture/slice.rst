Slicer
======

``pcr_slice`` decides every symbol of both polarizations from its differential phase ``d`` and magnitude ``rho``, and gives the 4 bit nibble and the 3 bit reliability of the Slicer section of the algorithm chapter, bit for bit. Every lane is decided on its own. The only state carried from beat to beat is the zero flag of lane ``LANES - 1`` of each polarization, which the reliability of the next beat's lane 0 needs. The unit has exactly ``LAT_SLICE`` = 4 register stages and no stall, and a bubble passes as a bubble.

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
     - phase field holds ``d``, and the magnitude, zero flag and saturation flag are used
   * - ``sb_i``
     - in
     - ``sideband_t``
     - uses ``first``, ``env`` and ``settings.modulation``
   * - ``valid_o``
     - out
     - ``logic``
     - output beat valid, ``valid_i`` delayed by 4 clocks
   * - ``nibble_o``
     - out
     - ``logic [NUM_POL-1:0][LANES-1:0][3:0]``
     - ``{b3, b2, b1, b0}`` of each symbol
   * - ``rel_o``
     - out
     - ``logic [NUM_POL-1:0][LANES-1:0][2:0]``
     - reliability of each symbol
   * - ``sb_o``
     - out
     - ``sideband_t``
     - ``sb_i`` of the same beat

The ring field of ``polar_i`` is not used. It holds the detector's pass-3 ring, which equals the ring that the slicer finds for ``d``, but the slicer applies its own ring rule because the reliability needs the distances to both thresholds anyway.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - stage
     - per symbol
     - per beat and polarization
   * - 1
     - ``t = fold8(d)``, ``|t|``, bin ``b``, the three quadrant candidates, the zero and saturation rule
     - all sixteen products ``ENV * CIN[b]`` and ``ENV * COUT[b]`` in carry-save form, shift ``sh``
   * - 2
     - held
     - final adds, tables ``Tin[0..7]`` and ``Tout[0..7]``
   * - 3
     - thresholds of bin ``b``, ring, distances to both thresholds, phase margins
     -
   * - 4
     - magnitude margin, ``rm``, ``rel``, nibble
     -

The constants ``CIN`` and ``COUT`` are the package tables ``RING_CIN`` and ``RING_COUT``, which the detector's ring decisions use as well. The thresholds depend only on the envelope of the beat, so the tables ``Tin[0..7]`` and ``Tout[0..7]`` are computed once per polarization and stage 3 selects the pair of each lane's bin with a multiplexer. Each product has one shifted copy of the 12 bit envelope per set bit of its constant, up to seven for 871 and 127. Stage 1 compresses them with a tree of 3:2 compressors (``pcr_cfo_csa``) into a sum and a carry word of 22 bits, and stage 2 adds the two and keeps bits 21 to 9. The products stay below 2^22, so the result equals ``threshold_inner`` and ``threshold_outer`` of the package. The tree and the 22 bit adder together do not fit one clock after the detector's output register, which is why the tables take a stage of their own while the symbols wait.

The quadrant step ``q = uwrap10(d - o + 128) >> 8`` depends on the ring through the sub-point offset ``o``. Stage 1 forms it for all three offsets in parallel (``d + 128``, ``d + 52`` and ``d + 204``), and stage 4 selects one by the ring and the sign of ``t``, so no adder follows the ring decision.

Stage 3 subtracts each threshold from ``rho`` in both directions. The sign of ``rho - Tin`` and ``rho - Tout`` gives the ring, and the non-negative result of each pair is the distance to that threshold. The magnitude margin is then the inner distance for the inner ring, the outer distance for the outer ring, and the smaller of the two for the middle ring. The phase margins ``128 - |t|`` and ``min(|t|, 128 - |t|)`` are both formed, the second needing only a test of the two upper bits of ``|t|``, and each is reduced to ``min(7, pm >> 3)``.

The shift of the magnitude margin, ``sh = max(0, floor(log2(max(1, ENV >> 3))) - 4)``, is a priority encoding of the top four bits of ``ENV``, since ``sh`` is 4, 3, 2 or 1 when bit 11, 10, 9 or 8 is the highest bit set and 0 otherwise.

Zero and saturation rule
------------------------

A symbol gets ``rel = 0`` when it or its predecessor has zero magnitude, and when it is saturated itself. The symbol after a saturated one keeps its reliability. The predecessor of lane ``j > 0`` is lane ``j - 1`` of the same beat. Lane 0 takes the zero flag of lane ``LANES - 1`` of the previous valid beat from a register that is loaded only on valid beats, so bubbles do not change the result. On the beat with ``sb_i.first`` the predecessor counts as zero, so symbol 0 of a run always gets ``rel = 0``. The register resets to 1.

QPSK
----

With ``settings.modulation`` set to QPSK, the offset is 0, ``b3`` and ``b2`` are 0 and ``rel = rp`` with ``pm = 128 - |t|``. The zero and saturation rule applies in the same way.

Timing
------

The unit was synthesized alone for the ASAP7 slow corner (RVT cells) with a 1.667 ns clock and input and output budgets of a fifth of the period. The figures are the netlist slacks with wire loads by fan-out, before layout.

.. list-table::
   :header-rows: 1

   * - path
     - 48 lanes
     - 4 lanes
   * - ``sb_i.env`` to the carry-save products
     - +410 ps
     - +252 ps
   * - sum and carry to the tables
     - +556 ps
     - +605 ps
   * - stage 3, thresholds and ring decision
     - +158 ps
     - +316 ps
   * - stage 4 to ``rel_o``
     - +169 ps
     - +365 ps

At 48 lanes the unit has 71,376 cells, 11,576 flip-flops and 9,417 um2. With the tables computed in stage 1 the same synthesis misses the clock by 233 ps, from ``sb_i.env`` to the outer table.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - name
     - check
   * - ``ValidKnown``
     - ``valid_o`` is never unknown after reset
   * - ``OutputKnown``
     - nibbles, reliabilities and ``sb_o.first`` are known on every valid beat
   * - ``TablesMatchEnvelope``
     - both threshold tables equal ``threshold_inner`` and ``threshold_outer`` of the package for the envelope of their beat
   * - ``QpskUpperBitsZero``
     - ``b3`` and ``b2`` are 0 on QPSK beats
   * - ``FirstSymbolUnreliable``
     - lane 0 of both polarizations has ``rel = 0`` on the first beat of a run

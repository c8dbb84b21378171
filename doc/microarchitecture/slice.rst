Slicer
======

``pcr_slice`` decides every symbol of both polarizations from its differential phase ``d`` and magnitude ``rho``, and gives the 4 bit nibble and the 3 bit reliability of the Slicer section of the algorithm chapter, bit for bit. Every lane is decided on its own. The only state carried from beat to beat is the zero flag of lane ``LANES - 1`` of each polarization, which the reliability of the next beat's lane 0 needs. The unit has exactly ``LAT_SLICE`` = 3 register stages and no stall, and a bubble passes as a bubble.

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
     - phase field holds ``d``, and the magnitude and zero flag are used
   * - ``sb_i``
     - in
     - ``sideband_t``
     - uses ``first``, ``env`` and ``settings.modulation``
   * - ``valid_o``
     - out
     - ``logic``
     - output beat valid, ``valid_i`` delayed by 3 clocks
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

The ring field of ``polar_i`` (the pass-1 ring of the detector) and the saturation flag are not used, since the slicer applies its own ring rule to ``d``.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - stage
     - per symbol
     - per beat and polarization
   * - 1
     - ``t = fold8(d)``, ``|t|``, bin ``b``, the three quadrant candidates, the zero rule
     - all eight ``Tin`` and ``Tout``, shift ``sh``
   * - 2
     - thresholds of bin ``b``, ring, distances to both thresholds, phase margins
     -
   * - 3
     - magnitude margin, ``rm``, ``rel``, nibble
     -

The thresholds depend only on the envelope of the beat, so stage 1 computes the tables ``Tin[0..7]`` and ``Tout[0..7]`` once per polarization with the shift-add helpers ``threshold_inner`` and ``threshold_outer`` of the package. Stage 2 then selects the pair of each lane's bin with a multiplexer. Each constant product is a sum of up to seven shifted copies of the 12 bit envelope and is meant to be compressed in carry-save form ahead of one 22 bit adder.

The quadrant step ``q = uwrap10(d - o + 128) >> 8`` depends on the ring through the sub-point offset ``o``. Stage 1 forms it for all three offsets in parallel (``d + 128``, ``d + 52`` and ``d + 204``), and stage 3 selects one by the ring and the sign of ``t``, so no adder follows the ring decision.

Stage 2 subtracts each threshold from ``rho`` in both directions. The sign of ``rho - Tin`` and ``rho - Tout`` gives the ring, and the non-negative result of each pair is the distance to that threshold. The magnitude margin is then the inner distance for the inner ring, the outer distance for the outer ring, and the smaller of the two for the middle ring. The phase margins ``128 - |t|`` and ``min(|t|, 128 - |t|)`` are both formed, the second needing only a test of the two upper bits of ``|t|``, and each is reduced to ``min(7, pm >> 3)``.

The shift of the magnitude margin, ``sh = max(0, floor(log2(max(1, ENV >> 3))) - 4)``, is a priority encoding of the top four bits of ``ENV``, since ``sh`` is 4, 3, 2 or 1 when bit 11, 10, 9 or 8 is the highest bit set and 0 otherwise.

Zero rule
---------

A symbol gets ``rel = 0`` when it or its predecessor has zero magnitude. The predecessor of lane ``j > 0`` is lane ``j - 1`` of the same beat. Lane 0 takes the zero flag of lane ``LANES - 1`` of the previous valid beat from a register that is loaded only on valid beats, so bubbles do not change the result. On the beat with ``sb_i.first`` the predecessor counts as zero, so symbol 0 of a run always gets ``rel = 0``. The register resets to 1.

QPSK
----

With ``settings.modulation`` set to QPSK, the offset is 0, ``b3`` and ``b2`` are 0 and ``rel = rp`` with ``pm = 128 - |t|``. The zero rule applies in the same way.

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
   * - ``QpskUpperBitsZero``
     - ``b3`` and ``b2`` are 0 on QPSK beats
   * - ``FirstSymbolUnreliable``
     - lane 0 of both polarizations has ``rel = 0`` on the first beat of a run

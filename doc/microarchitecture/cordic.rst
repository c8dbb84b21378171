Converter
=========

``pcr_cordic`` converts every aligned symbol to polar form. It holds ``2*LANES`` instances of the single-symbol converter ``pcr_cordic_lane`` and adds the per-beat ring thresholds and the phase step between neighbouring symbols. The arithmetic is that of the Converter section of the algorithm chapter, bit for bit. The unit has exactly ``LAT_CORDIC`` = 13 register stages and no stall, and a bubble passes as a bubble.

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
   * - ``valid_i``
     - in
     - ``logic``
     - input beat valid
   * - ``sample_i``
     - in
     - ``sample_t [NUM_POL-1:0][LANES-1:0]``
     - aligned symbols
   * - ``sat_i``
     - in
     - ``logic [NUM_POL-1:0][LANES-1:0]``
     - saturation flags, passed through
   * - ``sb_valid_i``
     - in
     - ``logic``
     - sideband of the beat that entered ``LAT_SIDEBAND`` = 10 clocks earlier
   * - ``sb_i``
     - in
     - ``sideband_t``
     - uses ``first`` and ``env``
   * - ``valid_o``
     - out
     - ``logic``
     - output beat valid, ``valid_i`` delayed by 13 clocks
   * - ``polar_o``
     - out
     - ``polar_t [NUM_POL-1:0][LANES-1:0]``
     - phase, magnitude ``rho``, tentative ring, zero and saturation flags
   * - ``dphi_o``
     - out
     - ``logic [NUM_POL-1:0][LANES-1:0][PHASE_W-1:0]``
     - phase step to the previous symbol of the same polarization
   * - ``sb_o``
     - out
     - ``sideband_t``
     - ``sb_i`` of the same beat

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - stage
     - logic
     - registers loaded
   * - 1
     - pre-rotation and micro-rotation 0, zero detect
     - ``X``, ``Y``, ``Z``, zero flag
   * - 2
     - micro-rotation 1 on ``X`` and ``Y``
     - ``X``, ``Y``, ``Z``, direction of micro-rotation 1
   * - 3 to 11
     - micro-rotations 2 to 10 on ``X`` and ``Y``, one per stage, and the ``Z`` step of the micro-rotation before, in stage 11 the tentative thresholds ``T1`` and ``T2`` from ``sb_i.env``
     - ``X``, ``Y``, ``Z``, direction, sideband from stage 11, thresholds
   * - 12
     - micro-rotation 11 on ``X``, ``Z`` step of micro-rotation 10, ring biases ``64 - 128*T``
     - ``X``, ``Z``, direction of micro-rotation 11, biases
   * - 13
     - phase rounding with the ``Z`` step of micro-rotation 11, magnitude scaling, ring compares, zero handling, phase steps
     - ``polar_o``, ``dphi_o``, ``valid_o``, ``sb_o``, last phase

A micro-rotation is one 15 bit add or subtract on ``X`` and on ``Y`` in parallel, selected by the sign of ``Y``, with a 14 bit constant add on ``Z``. Each stage holds one of them, because two 15 bit carry chains in series, the second selected by the sign from the first, do not fit the clock. The saturation flags, the sideband and the per-beat biases travel beside the converters and load only on valid beats. The ingress computes the envelope of a beat ten clocks after the beat itself leaves the ingress, so the sideband joins its beat at stage 11, loaded when ``sb_valid_i`` is high. Nothing in the unit needs the sideband before the output stage, and the thresholds become biases in stage 12. A ``LAT_SIDEBAND`` above 10 stops elaboration.

The sign of ``Y`` drives the add or subtract selection of every bit of ``X`` and ``Y``, and this fan-out is the largest part of a stage after the carry chain. ``Z`` therefore takes its step one stage later, from a copy of the sign registered beside the next ``X`` and ``Y``, so that the sign bit of ``Y`` drives only the ``X`` and ``Y`` adders. ``Z`` feeds nothing but the phase, so the delay changes no value. A copy of the sign registered in the same stage as ``Y`` would be merged with it by synthesis. The step of micro-rotation 11 (``±1``) is folded into the phase rounding, which adds 9 or 7 instead of 8.

Stage 1 merges the pre-rotation with micro-rotation 0. With ``s`` the sign of I (+1 for I >= 0) and ``c`` = +1 when ``s*Q >= 0`` (the sign test of ``Y`` after the pre-rotation), micro-rotation 0 gives ``X = 4*s*(I + c*Q)`` and ``Y = 4*s*(Q - c*I)``. Both are one of ``I + Q``, ``I - Q``, ``-I - Q`` and ``Q - I``, which are formed side by side on 12 bits, and ``s`` and ``c`` only select among them. ``Z`` is one of four constants. The values are those of the algorithm chapter, since no sum of 10 bit inputs overflows 12 bits.

Output stage
------------

The phase is ``uwrap10((Z ± 1 + 8) >> 4)``, formed as ``Z[13:4]`` plus one when ``Z[3:0]`` is at least 7 (step +1) or 9 (step -1), where ``Z`` is the 14 bit angle before micro-rotation 11. The magnitude is ``(13*X + 64) >> 7`` with ``13*X`` written as three shifted terms, limited to 511. ``X`` stays below 4,800 for every input, so the limit is never reached, and it is kept to match the specification.

The ring compares do not wait for the magnitude. Stage 7 turns each threshold into a bias ``64 - 128*T``, and the class follows from the sign of ``13*X + bias`` computed beside the magnitude adder. ``rho < T1`` is the same as ``13*X + 64 - 128*T1 < 0``. ``rho >= T2`` is the same test against ``T2``, and it is suppressed when ``T2`` exceeds 511 because the limited magnitude can never reach it. A zero-magnitude symbol has ``X`` = 0 and gets the class of ``rho`` = 0. A saturated symbol gets class middle, selected by its flag at the output register, so it never counts as diagonal in the tracker or in pass 1 of the MSDD. The class is computed for QPSK as well.

A zero-magnitude input (I = Q = 0) forces phase 0 and ``rho`` 0 and sets the zero flag, whatever the iterations give.

Phase steps
-----------

``dphi`` of lane ``j`` is ``wrap10(phase(j) - phase(j - 1))`` on the rounded, zero-forced phases of the output stage, so the stage holds two 10 bit subtractions in series. Lane 0 takes its predecessor from the last-phase register of its polarization, which holds lane ``LANES - 1`` of the previous valid beat. On the beat that carries ``first`` the predecessor is read as 0, which is the phase of a zero-magnitude symbol, so ``dphi`` of symbol 0 is its own phase. The unit does not flag that predecessor as zero magnitude. The frequency tracker keeps its own predecessor flags and clears them on ``first``.

Cross-beat state
----------------

The last-phase register (one 10 bit value per polarization) is the only state carried between beats. It loads on valid beats at stage 13, is read as zero on the ``first`` beat and is reset. The valid bits and the sideband pipeline are reset, and the converter data registers are not.

Timing
------

The unit was synthesized alone for the ASAP7 slow corner (RVT cells) with a 1.667 ns clock and input and output budgets of a fifth of the period. The figures are the netlist slacks with wire loads by fan-out, before layout.

.. list-table::
   :header-rows: 1

   * - path
     - 48 lanes
     - 4 lanes
   * - ``sample_i`` to stage 1 (four 12 bit adders side by side, then the selection)
     - +328 ps
     - +406 ps
   * - one micro-rotation, stage to stage
     - +128 ps
     - +240 ps
   * - micro-rotation 11 to ``last_x_q``
     - +654 ps
     - +702 ps
   * - ``sb_i.env`` to the outer threshold (before the sideband moved to stage 4)
     - +270 ps
     - +106 ps
   * - output stage to ``polar_o``
     - +214 ps
     - +284 ps

At 48 lanes the unit has 290,039 cells, 52,306 flip-flops and 40,416 um2. With two micro-rotations per stage the same synthesis misses the clock by up to 185 ps over about 20,000 endpoints.

Assertions
----------

The unit checks that ``valid_o`` is known after reset, that a zero flag comes with phase 0 and magnitude 0, that every ring class is legal, that ``dphi`` of lane 0 on a ``first`` beat equals its phase, that the last-phase register changes only on valid beats, and that ``sb_valid_i`` comes exactly ``LAT_SIDEBAND`` clocks after ``valid_i``. Each converter checks that the pre-rotation leaves ``X`` non-negative and that a zero input keeps ``X`` at 0.

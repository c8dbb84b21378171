Output formatter
================

``pcr_egress`` packs the nibbles and reliabilities of a beat into the output stream of the interface chapter. It has exactly ``LAT_EGRESS`` = 1 register stage, and every output port is driven from a register that is reset, so the output stream is known from reset on.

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
   * - ``nibble_i``
     - in
     - ``logic [NUM_POL-1:0][LANES-1:0][3:0]``
     - decided bits
   * - ``rel_i``
     - in
     - ``logic [NUM_POL-1:0][LANES-1:0][2:0]``
     - reliabilities
   * - ``sb_i``
     - in
     - ``sideband_t``
     - uses ``first``
   * - ``m_tvalid_o``
     - out
     - ``logic``
     - output beat valid
   * - ``m_tdata_o``
     - out
     - ``logic [LANES*8-1:0]``
     - byte ``j`` is ``{nibble of pol 1, nibble of pol 0}`` of lane ``j``
   * - ``m_tkeep_o``
     - out
     - ``logic [LANES-1:0]``
     - all ones on every beat
   * - ``m_tuser_o``
     - out
     - ``logic [LANES*6:0]``
     - ``[3*(2*j + p) +: 3]`` is the reliability of lane ``j`` and polarization ``p``, ``[6*LANES]`` is the start marker
   * - ``m_tlast_o``
     - out
     - ``logic``
     - always 0

Operation
---------

The start marker is ``sb_i.first`` of the beat, so it is set on the first output beat of each run. ``m_tkeep_o`` has every bit set and ``m_tlast_o`` is low on every beat of the continuous build.

Between beats, while ``m_tvalid_o`` is low, ``m_tdata_o``, ``m_tkeep_o``, ``m_tuser_o`` and ``m_tlast_o`` are all zero. The same holds during reset and in the first clock after it. A receiver can therefore compare the output ports in every clock, not only on valid beats.

The unit has a ``BURST`` parameter for the burst build. The burst format is not built yet, and with ``BURST`` = 1 the unit gives the continuous format.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - name
     - check
   * - ``ValidKnown``
     - ``m_tvalid_o`` is never unknown after reset
   * - ``BeatKnown``
     - data, keep, user and last are never unknown after reset
   * - ``IdleIsZero``
     - data, keep, user and last are zero while ``m_tvalid_o`` is low
   * - ``KeepAllLanes``
     - every keep bit is set on a valid beat of the continuous build
   * - ``NoLast``
     - ``m_tlast_o`` stays low

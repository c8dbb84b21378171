Output formatter
================

``pcr_egress`` packs the nibbles and reliabilities of a beat into the output stream of the interface chapter. It has exactly ``LAT_EGRESS`` = 1 register stage, and every output port is driven from a register that is reset, so the output stream is known from reset on. In the burst build it also selects the payload lanes of each burst and builds the burst report, which leaves in the same register stage as the beat that ends the burst.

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
   * - ``sat_i``
     - in
     - ``logic [NUM_POL-1:0][LANES-1:0]``
     - saturation flags of the beat, from ``pcr_amp``
   * - ``sb_i``
     - in
     - ``sideband_t``
     - uses ``first``, and in the burst build ``settings.payload_len`` and the ``burst`` fields ``gate_close``, ``gate_close_lane``, ``sync``, ``sync_lane``, ``nosync``, ``sat_count``, ``w`` and ``out_of_range``
   * - ``cut_i``
     - in
     - ``logic``
     - end of a run from the ingress, in the slot after its last beat as it leaves the ingress, unused in the continuous build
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
     - all ones in the continuous build, payload lanes in the burst build
   * - ``m_tuser_o``
     - out
     - ``logic [LANES*6:0]``
     - ``[3*(2*j + p) +: 3]`` is the reliability of lane ``j`` and polarization ``p``, ``[6*LANES]`` is the start marker
   * - ``m_tlast_o``
     - out
     - ``logic``
     - last beat of a burst, always 0 in the continuous build
   * - ``report_valid_o``
     - out
     - ``logic``
     - the end-of-burst beat left the unit in this clock, always 0 in the continuous build
   * - ``report_o``
     - out
     - ``report_t``
     - report of that burst, held until the next report

Continuous build
----------------

Every valid beat is delivered. The reliability of a saturated symbol is replaced by 0 in both builds. The start marker is ``sb_i.first`` of the beat, so it is set on the first output beat of each run. ``m_tkeep_o`` has every bit set and ``m_tlast_o`` is low on every beat.

Between beats, while ``m_tvalid_o`` is low, ``m_tdata_o``, ``m_tkeep_o``, ``m_tuser_o`` and ``m_tlast_o`` are all zero. The same holds during reset and in the first clock after it, and in the burst build for every beat that is not delivered. A receiver can therefore compare the output ports in every clock, not only on valid beats.

Burst build
-----------

The unit follows each burst with a small state machine that advances only on valid beats. A beat with ``sb_i.first`` puts it into the search state and applies to that beat, so events carried by the burst-start beat belong to the new burst.

.. list-table::
   :header-rows: 1

   * - state
     - event of the beat
     - action
   * - idle
     - any
     - nothing delivered, no report
   * - search
     - ``gate_close`` or ``nosync``
     - no-sync report, back to idle. A close in the same beat as a sync wins, so that sync is ignored.
   * - search
     - ``sync`` with ``PAYLOAD_LEN`` = 0
     - report without payload, back to idle
   * - search
     - ``sync``
     - lanes ``sync_lane + 1`` and above carry payload, with the start marker. Payload state, or idle with ``m_tlast_o`` and the report when the whole payload fits in the beat.
   * - payload
     - none
     - a full beat, or the lanes up to the last payload symbol with ``m_tlast_o`` and the report
   * - payload
     - ``gate_close`` at a lane before the last payload symbol
     - the closing beat with ``m_tkeep_o`` zero and ``m_tlast_o``, truncated report, back to idle
   * - search
     - cut (no beat)
     - no-sync report, back to idle
   * - payload
     - cut (no beat)
     - the closing beat with ``m_tkeep_o`` zero and ``m_tlast_o``, truncated report, back to idle

A sync on the last lane leaves no payload lane in its beat. That beat is not delivered, and the start marker goes with lane 0 of the next valid beat. A beat without a payload lane is never delivered, except the closing beat of a truncated burst, which carries neither data nor start marker. Lanes outside ``m_tkeep_o`` are zero in ``m_tdata_o`` and ``m_tuser_o``. A gate close at or after the last payload symbol leaves the burst complete. Sync and no-sync events outside the search state are ignored, because the preamble unit gives at most one per burst.

``PAYLOAD_LEN`` is taken from ``sb_i.settings`` of the sync beat, which holds the value latched on the burst-start beat. The state holds the payload symbols still to come (20 bits), the burst symbol index of lane 0 of the next beat and the lock index. The symbol index grows by ``LANES`` per valid beat and stops at 2^16, so the lock ``b`` of payload symbol 0, which is that index plus ``sync_lane + 1``, saturates at 65535 with one 17 bit adder.

Report
------

``report_valid_o`` is set for one clock, together with the registered output of the end-of-burst beat, whether that beat is delivered or not. The register block stores the report at the edge that samples ``report_valid_o``.

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - ``offset``
     - ``sb_i.burst.w`` of the end-of-burst beat
   * - ``lock``
     - burst symbol index of payload symbol 0, saturating at 65535, and 0 without sync
   * - ``sat``
     - ``sb_i.burst.sat_count`` of the end-of-burst beat
   * - ``nosync``
     - the burst ended without sync, by the timeout or by the gate
   * - ``truncated``
     - the gate closed before the last payload symbol
   * - ``out_of_range``
     - ``sb_i.burst.out_of_range`` of the end-of-burst beat

A disable ends the run after its last accepted beat. The ingress marks the slot of a beat accepted at the edge after that beat on ``cut_i``, and the unit delays the mark by ``LATENCY_BURST - LAT_INGRESS - LAT_EGRESS`` clocks, so it arrives in the first clock after the last beat of the run has passed and never together with a beat. The cut ends a burst in the search or payload state as the table shows and leaves every other state alone. Its report takes ``offset``, ``sat`` and ``out_of_range`` from the last valid beat, which the unit keeps for that purpose, and its lock index from the state. The symbol index and the payload counter do not move on the cut, and the next run starts in the idle state.

Timing
------

The longest path runs from the state through the lane mask to the data gating ahead of the output register. In the sync beat the mask needs ``sync_lane + 1`` (7 bits), the room left in the beat and the comparison of ``PAYLOAD_LEN`` with it. The payload counter (20 bit subtract), the symbol index (17 bit add) and the lock (17 bit add with saturation) each use one adder beside that path. Synthesized alone at 48 lanes for the slow corner, the unit meets the 1667 ps clock with about 350 ps to spare by the layout estimate of synthesis.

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
   * - ``ZeroOutsideKeep``
     - data and reliabilities are zero on every lane outside ``m_tkeep_o``
   * - ``KeepAllLanes``
     - every keep bit is set on a valid beat of the continuous build
   * - ``NoLast``
     - ``m_tlast_o`` stays low in the continuous build
   * - ``SyncLaneInRange``, ``CloseLaneInRange``
     - event lanes lie below ``LANES``
   * - ``ModeLegal``, ``PayloadLeft``, ``IndexHeld``
     - the state is one of the three, the payload state has symbols left, the symbol index stops at 2^16
   * - ``EmptyBeatIsLast``, ``EmptyBeatTruncates``
     - a delivered beat without keep bits is the closing beat of a truncated burst
   * - ``LastEndsBurst``
     - ``m_tlast_o`` comes with a report that is not a no-sync report
   * - ``NoSyncNoLock``, ``OneEnding``
     - a no-sync report has lock 0 and is not truncated
   * - ``ReportValidKnown``, ``StateKnown``
     - report valid and the state are never unknown after reset
   * - ``CutBetweenBeats``, ``CutLast``
     - a cut never meets a beat, keeps the symbol index and leaves the unit idle

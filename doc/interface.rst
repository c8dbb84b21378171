Interface
=========

Pictor-CR has one clock, one active-low asynchronous reset, an input and an output AXI4-Stream without ``tready``, an APB4 slave and an interrupt. Both builds have the same ports. ``LANES`` is 48 in the shipped builds and 4 for formal proofs, and ``BURST`` selects the build (0 continuous, 1 burst).

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - function
   * - ``clk_i``
     - in
     - 1
     - clock, 600 MHz
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low, released synchronously by the integrator
   * - ``s_tvalid_i``
     - in
     - 1
     - input beat valid
   * - ``s_tdata_i``
     - in
     - LANES*40
     - input symbols
   * - ``m_tvalid_o``
     - out
     - 1
     - output beat valid
   * - ``m_tdata_o``
     - out
     - LANES*8
     - decided symbols
   * - ``m_tkeep_o``
     - out
     - LANES
     - lanes carrying payload
   * - ``m_tuser_o``
     - out
     - LANES*6+1
     - reliabilities and start marker
   * - ``m_tlast_o``
     - out
     - 1
     - last beat of a burst
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1 each
     - APB4 control
   * - ``paddr_i``
     - in
     - 12
     - byte address
   * - ``pwdata_i``
     - in
     - 32
     - write data
   * - ``pstrb_i``
     - in
     - 4
     - write byte strobes
   * - ``pprot_i``
     - in
     - 3
     - ignored
   * - ``pready_o``
     - out
     - 1
     - access complete
   * - ``prdata_o``
     - out
     - 32
     - read data
   * - ``pslverr_o``
     - out
     - 1
     - access error
   * - ``irq_o``
     - out
     - 1
     - interrupt, active high, level

Input stream
------------

The input stream has no back-pressure. A beat is transferred on every rising edge at which ``s_tvalid_i`` is high, and bubbles may fall anywhere. Symbol ``j`` (lane, 0 = earliest) of polarization ``p`` occupies ``s_tdata_i[(p*LANES + j)*20 +: 20]`` with I in the low 10 bits and Q in the high 10 bits, both two's complement.

Output stream
-------------

Lane ``j`` occupies byte ``m_tdata_o[8*j +: 8]``, whose low nibble is polarization 0 and high nibble polarization 1. Each nibble is ``{b3, b2, b1, b0}`` as defined in the algorithm chapter, with zeros in the upper two bits for QPSK. The 3 bit reliability of lane ``j`` and polarization ``p`` is ``m_tuser_o[3*(2*j + p) +: 3]``, and ``m_tuser_o[6*LANES]`` is the start marker.

The burst build delivers only the payload of each burst, as the burst chapter describes. In the continuous build every accepted input beat produces exactly one output beat, a fixed number of clocks later, with every bit of ``m_tkeep_o`` set and ``m_tlast_o`` low. The start marker is set on the first output beat of each run. A bubble on the input gives a bubble on the output at the same distance. While ``m_tvalid_o`` is low, ``m_tdata_o``, ``m_tkeep_o``, ``m_tuser_o`` and ``m_tlast_o`` are zero.

.. list-table:: Latency from input beat to output beat
   :header-rows: 1

   * - build
     - clocks
   * - continuous
     - ``LATENCY_CONT`` = 61
   * - burst
     - ``LATENCY_BURST`` = 71, for beats that are delivered

Runs and settings
-----------------

A run starts when the block becomes active and ends when it becomes idle. An input beat is accepted when it arrives at a rising edge at which the block is active, and dropped otherwise. Beat 0 of a run is the first accepted beat, and every per-run state (envelope, converter predecessor, tracker, ramp, MSDD history and anchor, slicer predecessor) starts from its cleared value at that beat.

The data-path settings (``CTRL`` modulation, L and bypass, ``ALIGN``, ``GAIN``, ``APPLY_GAIN``, ``INIT_OFFSET``) are copied into an active copy when the block becomes active. The active copy travels with the beats, so writes to these registers during a run change nothing until the next run. Reads return the written values, not the active copy.

Activation
  A write that sets ``CTRL.ENABLE`` completes at edge *E*. When the block is idle and not draining, it is active from edge *E* + 1 on, so the first beat that can be accepted arrives at edge *E* + 1. The active copy holds the register values after every write that completes before the first edge of the run, so an activation that waits for a drain uses the values written during the drain.

Deactivation
  A write that clears ``CTRL.ENABLE`` completing at edge *E* makes the beat at edge *E* the last one that can be accepted. The block then drains for ``LATENCY_CONT`` + 2 clocks (edges *E* + 1 .. *E* + ``LATENCY_CONT`` + 2), during which every accepted beat leaves the output. The burst build drains for ``LATENCY_BURST`` + 2 clocks, and its later edges shift by the same amount. ``CTRL.ENABLE`` set again during the drain takes effect at the first edge after the drain at which it is still set, so the next run's first beat can arrive at edge *E* + ``LATENCY_CONT`` + 3 at the earliest. In the burst build a burst that has not ended with the beat at edge *E* is cut: a burst in its payload ends with a closing beat (``m_tkeep_o`` all zero, ``m_tlast_o`` set) that leaves the output as if it had been accepted at edge *E* + 1, and a burst still in its preamble or sync search ends with a no-sync report. The burst chapter gives the table.

``STATUS.ACTIVE`` and ``STATUS.DRAINING`` show the state.

Reset
-----

While ``rst_ni`` is low, input beats are dropped, ``m_tvalid_o`` and ``irq_o`` are low, and ``pready_o`` is low, so no APB access completes. Every register returns to its reset value and every beat in flight is lost. After ``rst_ni`` rises the block is idle, and an APB access whose setup phase is in the first clock after reset completes normally.

APB4 access
-----------

Every access takes exactly one wait state: ``pready_o`` is low in the first clock of the access phase and high in the second. ``prdata_o`` and ``pslverr_o`` are valid while ``pready_o`` is high and zero otherwise. Writes honour ``pstrb_i`` byte by byte. ``pslverr_o`` is set for an address that is not word aligned, outside the map, or a burst-build register in the continuous build; such a write changes nothing and such a read returns zero. Writes to read-only registers are ignored without error. ``pprot_i`` is ignored.

A write to ``GAIN`` or ``APPLY_GAIN`` is refused when the value merged from ``pwdata_i`` and the byte strobes has ``ACQ_KR`` not above ``ACQ_KW`` or ``TRK_KR`` not above ``TRK_KW`` (``TRK_KR`` has five bits in ``APPLY_GAIN``). Such a write answers with ``pslverr_o`` and the register keeps its value. The capture chapter shows that these are the settings under which some gear of the tracker does not decay.

Register map
------------

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - build
   * - 0x000
     - ``ID``
     - RO
     - 0x5043_5201
     - both
   * - 0x004
     - ``BUILD``
     - RO
     - see below
     - both
   * - 0x008
     - ``CTRL``
     - RW
     - 0x0000_000C
     - both
   * - 0x00C
     - ``ALIGN``
     - RW
     - 0
     - both
   * - 0x010
     - ``GAIN``
     - RW
     - 0x0040_F762
     - both
   * - 0x014
     - ``INIT_OFFSET``
     - RW
     - 0
     - both
   * - 0x018
     - ``STATUS``
     - RO
     - 0
     - both
   * - 0x01C
     - ``W_EST``
     - RO
     - 0
     - both
   * - 0x020
     - ``BEAT_COUNT``
     - RO, write clears
     - 0
     - both
   * - 0x024
     - ``SAT_COUNT``
     - RO, write clears
     - 0
     - both
   * - 0x028
     - ``ZERO_COUNT``
     - RO, write clears
     - 0
     - both
   * - 0x02C
     - ``APPLY_GAIN``
     - RW
     - 0x0101_3931 (continuous), 0x0401_1873 (burst)
     - both
   * - 0x040
     - ``GATE_OPEN``
     - RW
     - 0
     - burst
   * - 0x044
     - ``GATE_CLOSE``
     - RW
     - 0
     - burst
   * - 0x048
     - ``GATE_HOLD``
     - RW
     - 0
     - burst
   * - 0x04C
     - ``PAYLOAD_LEN``
     - RW
     - 0
     - burst
   * - 0x050
     - ``PREAMBLE_TH``
     - RW
     - 0
     - burst
   * - 0x054
     - ``SYNC_TH``
     - RW
     - 0
     - burst
   * - 0x058
     - ``SYNC_TIMEOUT``
     - RW
     - 0
     - burst
   * - 0x060
     - ``BURST_COUNT``
     - RO, write clears
     - 0
     - burst
   * - 0x064
     - ``LOST_COUNT``
     - RO, write clears
     - 0
     - burst
   * - 0x068
     - ``NOSYNC_COUNT``
     - RO, write clears
     - 0
     - burst
   * - 0x070
     - ``IRQ_EN``
     - RW
     - 0
     - burst
   * - 0x074
     - ``IRQ_STATUS``
     - RO
     - 0
     - burst
   * - 0x080
     - ``REPORT_OFFSET``
     - RO
     - 0
     - burst
   * - 0x084
     - ``REPORT_LOCK``
     - RO
     - 0
     - burst
   * - 0x088
     - ``REPORT_SAT``
     - RO
     - 0
     - burst
   * - 0x08C
     - ``REPORT_FLAGS``
     - RO
     - 0
     - burst
   * - 0x090
     - ``REPORT_POP``
     - WO
     - 0
     - burst

Fields
------

.. list-table::
   :header-rows: 1

   * - register
     - bits
     - field
     - meaning
   * - ``BUILD``
     - 0
     - ``BURST``
     - 1 in the burst build
   * - ``BUILD``
     - 15:8
     - ``LANES``
     - lane count
   * - ``CTRL``
     - 0
     - ``ENABLE``
     - run request
   * - ``CTRL``
     - 1
     - ``MOD``
     - 0 16-QAM, 1 QPSK
   * - ``CTRL``
     - 3:2
     - ``LSEL``
     - MSDD length L = 1, 2, 4, 8 for 0 .. 3
   * - ``CTRL``
     - 4
     - ``BYPASS``
     - tracker bypass, w and r held at zero
   * - ``CTRL``
     - 5
     - ``RATE_SEED``
     - rate seed enable (burst build), stored without effect in the continuous build
   * - ``ALIGN``
     - 5:0
     - ``DELAY0``
     - delay of polarization 0 in symbols, values above min(47, LANES - 1) act as that limit
   * - ``ALIGN``
     - 13:8
     - ``DELAY1``
     - delay of polarization 1
   * - ``GAIN``
     - 3:0
     - ``ACQ_KW``
     - acquisition frequency gain shift
   * - ``GAIN``
     - 7:4
     - ``ACQ_KR``
     - acquisition rate gain shift
   * - ``GAIN``
     - 11:8
     - ``TRK_KW``
     - tracking frequency gain shift
   * - ``GAIN``
     - 15:12
     - ``TRK_KR``
     - tracking rate gain shift
   * - ``GAIN``
     - 31:16
     - ``GEAR_LEN``
     - beats run with the acquisition gains, after which the gains narrow by one step at every doubling of the beat index
   * - ``APPLY_GAIN``
     - 3:0
     - ``ACQ_KW``
     - acquisition frequency gain shift of the applied loop
   * - ``APPLY_GAIN``
     - 7:4
     - ``ACQ_KR``
     - acquisition rate gain shift of the applied loop
   * - ``APPLY_GAIN``
     - 11:8
     - ``TRK_KW``
     - tracking frequency gain shift of the applied loop
   * - ``APPLY_GAIN``
     - 16:12
     - ``TRK_KR``
     - tracking rate gain shift of the applied loop
   * - ``APPLY_GAIN``
     - 31:20
     - ``GEAR_LEN``
     - beats run with the acquisition gains of the applied loop, as in ``GAIN``
   * - ``INIT_OFFSET``
     - 23:0
     - ``W0``
     - initial frequency in units of Rs/2^24, two's complement
   * - ``STATUS``
     - 0
     - ``ACTIVE``
     - block active
   * - ``STATUS``
     - 1
     - ``DRAINING``
     - drain in progress
   * - ``STATUS``
     - 2
     - ``GATE``
     - burst gate open (burst build)
   * - ``W_EST``
     - 23:0
     - ``W``
     - applied frequency ``w`` of the most recent beat derotated, sign extended to 32 bits

``GAIN`` resets to the same value in both builds, so the reference loop runs its gears from every clear and every seed. The two builds reset ``APPLY_GAIN`` to different values, because every burst starts from the preamble's seed and needs no wide acquisition gear, while a continuous run starts from ``INIT_OFFSET`` alone. ``CTRL.RATE_SEED`` resets clear in the burst build too, because the noise of the rate seed raises the payload BER of a static burst at SNR_ref above the acquisition target (capture chapter, Applied frequency on a sweep). A burst that sweeps, such as the 80 GHz/µs sweep of the chirp target, needs the bit set. Legal gain settings are given in the capture analysis, and a write of either register with a ``kr`` not above its ``kw`` is refused.

Unlisted bits read as zero and ignore writes. The burst-build fields, the report FIFO and the interrupt of the burst build are defined in the burst chapter.

Counters
  ``BEAT_COUNT`` counts accepted input beats, ``SAT_COUNT`` saturated symbols and ``ZERO_COUNT`` zero-magnitude symbols of accepted beats, over both polarizations and before lane alignment, so the zeros that alignment inserts are not counted. Each counter saturates at 2^32 - 1. A beat accepted at edge *t* is added to the counters at edge *t* + 3, and a read that completes at edge *E* returns the counts of every beat accepted up to edge *E* - 5 and of none after it. A write of any value clears the counter whatever the byte strobes, and an increment in the clock of the write is discarded.

Live status
  A read of ``STATUS`` that completes at edge *E* shows the run state that decides whether a beat at edge *E* - 1 is accepted. A read of ``W_EST`` that completes at edge *E* returns ``w`` of the last beat accepted at or before edge *E* - 31, and keeps its value between runs. The burst chapter gives the delay of the burst build and the value before its first burst.

Interrupt
  ``irq_o`` is low in the continuous build.

Burst build
  In the burst build the block is active while ``CTRL.ENABLE`` is set, as in the continuous build, and every accepted beat enters the pipeline. Runs are replaced by bursts, which the burst gate opens and closes. The burst-build registers answer without error.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - write to a data-path setting during a run
     - stored, takes effect at the next activation
   * - write to ``GAIN`` or ``APPLY_GAIN`` with a rate shift not above its frequency shift
     - refused with ``pslverr_o``, the register unchanged, at any time
   * - ``CTRL.ENABLE`` cleared and set again during the drain
     - activation waits for the end of the drain
   * - ``CTRL.ENABLE`` cleared in mid-burst (burst build)
     - the burst is cut after the last accepted beat, with a truncated closing beat in the payload and a no-sync report before it
   * - counter read while counting
     - value before the increment of that clock
   * - counter clear while counting
     - clear wins, the increment of that clock is discarded
   * - ``W_EST`` read during a run
     - ``w`` of the last beat accepted at or before edge *E* - 31

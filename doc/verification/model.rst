Reference model
===============

The reference model is a C99 program of both builds that reproduces every output bit and every register read of the block from the beats and APB accesses seen at its ports. It is written from the algorithm, interface and burst chapters alone. The testbenches call it over DPI, and it also builds without a simulator for its own self-test.

Structure
---------

The model has a transaction level for the whole block and a unit level for the frequency tracker, the MSDD detector and the preamble unit. The whole-block model calls the unit-level functions for every accepted beat, so a unit testbench and the top-level testbench check against the same code.

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``dv/model/pcr_model.h``
     - interface for the testbenches
   * - ``dv/model/pcr_model.c``
     - run state, registers, counters, clears at run and burst start, slicer, egress packing, burst egress and reports
   * - ``dv/model/pcr_model_ingress.c``
     - lane alignment, flags, envelope, converter, tentative class, phase step, slicer arithmetic
   * - ``dv/model/pcr_model_burst.c``
     - burst gate and report FIFO
   * - ``dv/model/pcr_model_pream.c``
     - preamble unit: part A detection, seeds, sync search and timeout
   * - ``dv/model/pcr_model_cfo.c``
     - tracker, seed binding, ramp and derotation
   * - ``dv/model/pcr_model_msdd.c``
     - both MSDD passes of one polarization
   * - ``dv/model/pcr_model_int.h``
     - declarations shared by the model files and the self-test
   * - ``dv/model/pcr_model_selftest.c``
     - self-test program

``svdpi.h`` is included when the compiler finds it. With ``PCR_MODEL_NO_SVDPI`` defined, or without the header, ``svBitVecVal`` is declared as ``uint32_t``.

Whole-block interface
---------------------

The testbench counts rising edges from time 0 and passes that count with every event. The events of one edge are passed in a fixed order: first ``pcr_model_beat_in`` when ``s_tvalid_i`` is high outside reset, then the APB access that completes at that edge. Events must arrive with edge numbers that never decrease. ``pcr_model_reset`` is called while ``rst_ni`` is low. It returns every register to its reset value, makes the block idle and discards every expected beat not yet popped.

The model decides on its own whether a beat is accepted, from the state of the run at that edge. In the continuous build an accepted beat at edge *t* queues one expected output beat for edge *t* + ``LATENCY_CONT``. In the burst build (``pcr_model_new(lanes, 1)``) only delivered beats are queued, each for edge *t* + ``LATENCY_BURST``. ``pcr_model_beat_out`` returns them in order with that edge number and with ``tlast``. When the queue is empty the function returns 0 and still writes zeros to its outputs, because the simulator copies output arguments back after every call. ``pcr_model_latency`` returns 61 or 71, the values of the interface chapter.

``pcr_model_irq(h, edge)`` returns the expected level of ``irq_o`` after that edge, and 0 in the continuous build. It must be called after the APB access of the same edge, because a pop and a push in one clock are ordered pop first.

Bit vectors are passed as 32 bit words, least significant word first. DPI imports must use sized arrays for the unit-level ``int`` arrays (``input int phase[2*LANES]``), since an open array is not passed as a plain pointer. ``edge`` is a keyword in SystemVerilog, so the argument needs another name in the import.

Register reads
--------------

A read that completes at edge *E* returns the register contents that the block holds after edge *E* - 2, which is the counter rule of the interface chapter. ``STATUS`` is read one edge later, and the report FIFO and the registers that follow it as well. The edges below are those of the interface and burst chapters.

.. list-table::
   :header-rows: 1

   * - register
     - read completing at edge *E* returns
   * - ``BEAT_COUNT``, ``SAT_COUNT``, ``ZERO_COUNT``
     - beats accepted up to edge *E* - 5 and after the last clear
   * - ``STATUS``
     - the run state that decides acceptance of a beat at edge *E* - 1
   * - ``W_EST``
     - ``w`` of the last beat accepted up to edge *E* - 31, or *E* - 41 in the burst build
   * - ``BURST_COUNT``
     - gate openings in beats accepted up to edge *E* - 12 and after the last clear
   * - ``STATUS.GATE``
     - the gate after the last beat accepted up to edge *E* - 11
   * - ``REPORT_*``, ``IRQ_STATUS``, ``LOST_COUNT``, ``NOSYNC_COUNT``
     - the FIFO after edge *E* - 1
   * - every other register
     - the value after the last write

The ``W_EST`` delay is ``LAT_INGRESS`` + ``LAT_CORDIC`` + 11 clocks to the tracker stage that registers ``w`` of the beat, plus the two clocks of the counter rule. In the burst build the delay line adds ``LAT_DELAY`` clocks. The delays are constants at the top of ``pcr_model.c``.

A report is pushed by its end-of-burst beat. When that beat's output edge is *t* (input edge + ``LATENCY_BURST``, whether or not the beat is delivered), the report enters the FIFO at edge *t* + 1. It is visible to reads that complete at edge *t* + 2 or later, and ``irq_o`` is high from edge *t* + 1 when ``IRQ_EN`` is set. A write to ``IRQ_EN`` that completes at edge *E* acts on ``irq_o`` from edge *E*. A write to ``REPORT_POP`` that completes at edge *E* removes the oldest report at edge *E*, ahead of a push at the same edge. ``LOST_COUNT`` and ``NOSYNC_COUNT`` count at the push, and a clear at the edge of a push discards that increment. A burst-start beat accepted at edge *t* is counted in ``BURST_COUNT`` at edge *t* + 10, and the gate state that a beat accepted at edge *t* decides is shown from edge *t* + 9.

Interpretations
---------------

The model makes the following choices where the specification leaves room.

.. list-table::
   :header-rows: 1

   * - subject
     - choice in the model
   * - active copy on activation after a drain
     - register values after every write completing before the first edge of the run
   * - ``SAT_COUNT`` and ``ZERO_COUNT``
     - count the symbols of the input beat before lane alignment, so padding zeros are not counted
   * - counter clear
     - a write clears the counter whatever the byte strobes
   * - ``CTRL.RATE_SEED``
     - readable and writable in the continuous build, without effect
   * - ``ALIGN`` with fewer than 48 lanes
     - the delay acts on the symbol stream as written, and may reach back more than one beat
   * - envelope with fewer than 48 lanes
     - ``(57*S*(48/LANES)) >> 6``, so ``LANES`` must divide 48
   * - counter clear in the clock of an increment
     - discards the increment of the cleared counter only

Phases are exchanged as their 10 bit patterns (0 to 1023). Phase and phase-step inputs are reduced modulo 1024, so signed values are accepted too. ``w`` is returned sign extended. The preamble unit returns one set of events per beat as scalars: ``w_seed`` sign extended from 24 bits, ``r_seed`` from 28 bits and ``sync_lane`` as the lane of the last sync symbol. ``pcr_pream_model_beat_close`` also takes the lane of the gate-closing symbol in the beat (-1 without a close), and ``pcr_pream_model_beat`` is the same call without a close. ``pcr_pream_model_cut`` ends the search as a disable does, after the last beat of the run. ``pcr_cfo_model_seed(h, w_seed, r_seed)`` applies a seed after the beat just modelled, for a tracker testbench that drives seeds.

Burst build
-----------

The burst build runs every accepted beat through the data path. The gate works on the aligned symbols of every beat, and a beat that holds a gate-opening symbol clears the envelope, converter predecessor, tracker, ramp, preamble unit, detector, slicer predecessor, egress and saturation count before its own symbols are processed. The tracker takes the seed after the beat that carries it (``pcr_cfo_model_seed``). It fills the 13 history slots of the reference loop so that ``REF`` follows ``W0 + (n - m - 1) r_seed`` of the burst chapter, sets ``V`` and ``V2`` to 0 and ``R`` and ``R2`` to ``r_seed``, and restarts the gear count. The egress delivers the payload lanes and builds the report of the end-of-burst beat. Ahead of the tracker the model runs the tracker's own payload window on the same sync, no-sync and gate-close events and passes ``pcr_cfo_model_beat`` the first lane from which the beat carries no measurement (``LANES`` except at the end of a payload). The preamble unit takes the lane of a gate close with each beat and ends its search there unless it found the sync in an earlier beat. A disable ends the search of the burst in flight, so the preamble unit gives nothing more for it in the next run. A new run restarts the lane alignment, the gate and the egress, and keeps the converter's predecessor and the payload window, which only a burst start clears.

The burst chapter leaves the following open, and the model makes the choices below.

.. list-table::
   :header-rows: 1

   * - subject
     - choice in the model
   * - settings of a burst
     - register values after every write completing before the edge that accepts the burst-start beat
   * - gate thresholds and hold
     - register values at the edge that accepts each beat
   * - gate counts
     - the close count starts after the opening symbol, the wait count starts at every run start, and the energy window holds zeros at a run start
   * - ``GATE_HOLD`` below LANES - 1
     - a close in the beat of the opening ends the new burst in that beat, and the second event is not deferred
   * - run start in the burst build
     - alignment, gate and envelope restart, and a burst cut by the disable ends in the slot after the last beat with the report of the burst chapter's table
   * - sync search
     - symbols before ``kd`` + 65 never match, and with no sync the search stops at ``kd`` + 64 + ``SYNC_TIMEOUT``
   * - events after the end of the search
     - none, so a close or disable before the timeout also takes away its no-sync event, and a sync found on or before the end symbol is still returned
   * - seed on the last beat of a cut run
     - produced when ``e`` lies in that beat, and it acts on the first beat of the next run, because a run start does not clear the tracker
   * - zero-magnitude, saturated and early symbols in the preamble unit
     - a pair with a zero-magnitude symbol or a symbol ahead of the opening enters no step, ``agree`` or match, a pair with a saturated symbol only when neither polarization has a clean pair, and a lone polarization counts twice
   * - seed with ``CTRL.BYPASS``
     - ignored, the tracker stays at zero
   * - out-of-range reference
     - ``INIT_OFFSET`` from the burst start, the seed from the beat that carries it, and the difference is not wrapped
   * - gate closing first
     - the gate-closing symbol lies before the last payload symbol, so a close on or after that symbol leaves the burst complete
   * - truncated closing beat
     - start marker, data and reliabilities are zero
   * - lanes outside ``m_tkeep_o``
     - data and reliabilities are zero
   * - burst ended by the gate before sync
     - no-sync flag only, not truncated
   * - ``PAYLOAD_LEN`` of 0
     - the burst ends on the beat that holds the last sync symbol and delivers nothing
   * - ``REPORT_SAT``
     - saturated symbols of every input beat from the burst-start beat to the end-of-burst beat, before alignment

Envelope at a late burst start
------------------------------

When a burst starts late in a beat, the burst-start beat holds mostly guard. The model loads the envelope on the burst-start beat and again on the beat after it, as the burst chapter specifies, and a burst-start beat that opens above lane 0 takes no sample. The check ``envelope`` (run as ``selftest envelope``) sends noise-free 16-QAM bursts at L = 4 that start on lanes 36, 42, 44 and 47 and expects every payload symbol right. With a single load on the burst-start beat it failed from lane 42 on. ``make test`` does not run this check, and the back-to-back bursts of the self-test still start 16-QAM bursts below lane 42.

Self-test
---------

The self-test checks the model against facts that it does not compute itself. It prints one line per failure and a closing line with the counts, and it exits with a non-zero status when a check fails. It is built with ``gcc -std=c99 -DPCR_MODEL_NO_SVDPI -Idv/model`` from all model files and ``-lm``, and ``make test`` runs it. With the argument ``envelope`` it runs only the envelope check above.

.. list-table::
   :header-rows: 1

   * - check
     - limit
   * - converter phase against ``atan2`` on a grid that contains -512 and every small value
     - ``1 + 489/|v|`` LSB
   * - converter magnitude against 0.669 ``hypot``
     - 1.5 LSB + 0.2 %
   * - magnitude estimate against ``hypot``
     - 1.4 % + 1 LSB
   * - zero input
     - phase 0, magnitude 0
   * - ``recip`` table against its formula for 1 to 127
     - exact
   * - envelope of a constant-magnitude input after 300 beats
     - 2 % + 0.5 LSB of 0.669 times the radius
   * - reset values, error responses, read-only writes, masks and byte strobes
     - exact
   * - activation, drain, re-activation after the drain, start marker and latency
     - exact edges
   * - counter visibility and clear
     - exact edges
   * - noise-free 16-QAM and QPSK links, every L, offsets 0, +0.05 Rs and -0.1 Rs from ``INIT_OFFSET`` values of 0, 0.3 Rs and -0.45 Rs
     - no bit error and no zero reliability
   * - ``W_EST`` after those links
     - 2^14 LSB (one phase LSB per symbol)
   * - lane alignment of 5 and 60 symbols, bypass at zero offset, random bubbles
     - no bit error
   * - four lanes with alignment of 2 and 9 symbols, 600 beats, first 128 skipped
     - no bit error, ``W_EST`` within 2^14 LSB
   * - sync word against the shift register ``x^6 + x^5 + 1``
     - exact
   * - preamble unit on ideal steps of 37 and -300 LSB, on a staircase and an exact frequency ramp, with the opening on lane 40, with late detection, with polarization 0 saturated on every third symbol, and without sync word
     - detection at symbol 51, seeds in beat 2 (beat 3 for the opening on lane 40 and for detection at symbol 81), sync in beat 5 lane 15, exact ``w_seed`` and ``r_seed`` on the exact ramp, the same seeds with saturated symbols and with late detection, no-sync in beat 10
   * - preamble unit with a gate close before, on and after ``e``, before the sync, after a sync of an earlier beat and after a sync earlier in the closing beat, and with a disable before and after ``e``
     - seeds and syncs at the symbols the rules give, no seed after the end of the search
   * - gate on loud and quiet stretches
     - openings and closings at the symbols the rules give, a signal present from reset ignored, and a signal that starts in the closing beat after the close opening the gate on lane 0 of the next beat
   * - burst register resets, masks, byte strobes, error responses, latency and ``BUILD``
     - exact
   * - six bursts per run at the minimum guard, offsets of alternating sign up to 0.25 Rs, both modulations, every L, zero or noise guard, bubbles
     - no payload error from payload symbol 0, start marker, keep, ``tlast``, edges, report lock, offset within 2^14 LSB, ``BURST_COUNT``
   * - 16-QAM at L = 8 with ``GATE_HOLD`` 100, bursts at +0.2 and -0.2 Rs with 192 symbols of guard noise (3 LSB rms) between them, at 48 and 4 lanes
     - both payloads without error, both reports, ``BURST_COUNT`` 2
   * - burst at +0.25 Rs with ``GATE_CLOSE`` 65535, ``GATE_HOLD`` 95 to 127 at 48 lanes and 100 to 126 at 4 lanes, so the gate closes before ``e`` or on it (127)
     - ``REPORT_FLAGS`` 0x03 (0x0b with the close on ``e``), nothing delivered, ``W_EST`` below Rs/8 through the preamble
   * - disable between detection and ``e`` at 4 lanes, the rest of the burst in the next run, then a burst at -0.2 Rs
     - no-sync report of the cut burst, ``W_EST`` below Rs/8 until the next burst start, which is received normally
   * - gate closing in the payload, then a normal burst
     - payload up to lane 0 of the closing beat, empty closing beat with ``tlast``, truncated report
   * - sync timeout, gate closing in the preamble, loud noise only
     - nothing delivered, no-sync reports with lock 0, ``NOSYNC_COUNT``
   * - saturated symbols in the burst-start beat, the payload and the guard after it
     - ``REPORT_SAT`` of 9
   * - reset in the preamble, ``PAYLOAD_LEN`` written in mid-burst, disable in mid-payload
     - no report from the interrupted burst, the length applies to the next burst, the drain delivers what was accepted
   * - 18 and 2 more bursts without pops, pop meeting a push into a full FIFO and one edge late
     - 16 stored in order, ``LOST_COUNT``, lost flag on the next stored report only, report and irq edges
   * - bursts at +0.2 Rs with ``INIT_OFFSET`` 0
     - ``w`` within 2^14 LSB of 0.2 Rs from the beat after the seed, no quadrant error

The bursts come from a transmitter written in the self-test from the burst format of the burst chapter, with its own sync word from the shift register. The gate thresholds (open 600, close 400, hold 47) make the gate open on preamble symbol 0, so the expected lock index is 256 plus the lane of that symbol. Every expected value of the burst checks comes from the transmitter or from the rules worked by hand, as the comments in the self-test show.

The links compare the decoded nibbles with a transmitter written in the self-test from the transmitter convention of the algorithm chapter. Bits are compared from symbol 1 on. With an offset away from ``INIT_OFFSET`` the first 64 beats (the acquisition gear of the reset ``GAIN``) are skipped, and with the reset gains the last error falls in beat 42. For 16-QAM, comparison also starts only after the first diagonal symbol plus L symbols. Before that symbol pass 1 has no reference, so a middle-ring symbol can take the wrong sub-point offset and spoil the symbols that use it in pass 2. With lane alignment in 16-QAM the first 64 beats are also skipped, because the zero symbols ahead of the data hold the envelope low for about 20 beats.

The converter limit follows from the arithmetic. Each of the 12 steps floors ``Y`` by up to one LSB of the four times scaled input, which is about ``1/(4|v|)`` rad, and rounding adds less than one LSB. At ``|v|`` = 1 the error reaches 28 LSB, and above ``|v|`` = 256 it stays below 1.12 LSB.

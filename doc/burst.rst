Burst build
===========

The burst build (``BURST`` = 1) receives bursts separated by guard intervals. Each burst opens the burst gate, starts with a preamble from which the preamble unit seeds the tracker and finds the payload start, and ends with a report. Every rule of the algorithm chapter holds for the burst build, with a run replaced by a burst as stated below.

Burst format
------------

Every burst starts with a preamble of 256 symbols on both polarizations, all on the diagonals, followed by the payload.

.. list-table::
   :header-rows: 1

   * - field
     - symbols
     - quadrant steps
     - rings (16-QAM)
   * - part A
     - 192
     - 2 (a step of π) on every symbol
     - outer where ``i mod 16`` is 0, 2, 4, 6, 8, 9, 11, 13 or 15, inner otherwise
   * - part B
     - 64
     - ``SYNC[i]`` = 1 when bit ``i`` of 0x7D59_BB49_C5E5_1841 is 0, and 3 when it is 1
     - as part A
   * - payload
     - ``PAYLOAD_LEN``
     - differentially precoded, ``Q(-1)`` = quadrant of the last sync symbol
     - data

``i`` counts the preamble symbols from 0. The first symbol of part A steps from quadrant 0, so its quadrant is 2. The ring pattern makes the mean magnitude of part A 3.005 d against 2.995 d for the payload. QPSK uses the same quadrant steps. Bits 0 to 62 of the sync constant are the output of the shift register ``x^6 + x^5 + 1`` started at 1, and bit 63 is 0. The guard between bursts is at least 192 symbols.

Burst gate
----------

The gate is part of the ingress and works on the aligned symbols. With ``a`` the magnitude estimate of the algorithm chapter, the energy of symbol ``k`` is the sum of ``a`` over both polarizations and the 32 symbols ``k-31 .. k``. An armed gate opens at the first symbol whose energy is at least ``GATE_OPEN``. An open gate closes at the symbol where the energy has been below ``GATE_CLOSE`` for ``GATE_HOLD`` + 1 consecutive symbols, and is armed again from the beat after the closing beat, so an opening symbol that follows the close in the closing beat opens the gate at the first symbol of a later beat whose energy is at least ``GATE_OPEN``. A burst whose own energy stays below ``GATE_CLOSE`` for ``GATE_HOLD`` + 1 symbols is closed there, and its remainder can open the gate again as a new burst without a preamble, which ends without sync. After reset and after enable the gate is not armed until the energy has been below ``GATE_CLOSE`` for ``GATE_HOLD`` + 1 consecutive symbols, so a burst whose start was not seen is ignored and produces no report. It is then armed from the symbol after that wait, and opens there or later in the same beat.

A burst starts at the beat that contains the gate-opening symbol, called the burst-start beat, and its symbol index ``b`` counts from lane 0 of that beat. Every per-burst state is cleared on the burst-start beat as it passes each unit, exactly as the algorithm chapter clears it on beat 0 of a run: envelope, converter predecessor, tracker and ramp, preamble search, MSDD history and anchor, slicer predecessor, egress and the per-burst counters.

The symbols of the burst-start beat that precede the gate-opening symbol count in the symbol index ``b`` but carry guard. They enter no estimate of the tracker, the MSDD, the envelope or the preamble unit, exactly as if they had zero magnitude: they form no tracker pair, no MSDD tap, no anchor and no preamble pair, and a burst-start beat that opens above lane 0 takes no envelope sample. The sideband of the burst-start beat carries the lane of the gate-opening symbol to every unit that estimates, and the symbols themselves pass unchanged. ``BEAT_COUNT``, ``SAT_COUNT`` and ``ZERO_COUNT`` count the input as it arrived.

Because the burst-start beat can hold mostly guard, the envelope is loaded on the burst-start beat and loaded again on the beat after it (``E = b << 4`` on both, with the beat sample ``b`` of the algorithm chapter), runs with the fast gain (shift 2) on beats 2 and 3 and with the slow gain (shift 5) from beat 4 on, with the samples that the algorithm chapter gives for the slow beats. Beats 1 to 3 hold the burst symbols 48 to 191, which lie inside the preamble whenever the gate opens within the first 64 preamble symbols. Without noise the gate opens within the first 32 preamble symbols or hardly ever, because from then on the energy window holds part A alone, whose ring pattern repeats every 16 symbols. The preamble therefore sets the amplitude with the plain mean ``u``, which the ring pattern of part A makes right, and no load or fast sample of a burst contains payload or guard. A beat with a saturated symbol on a polarization takes the refined sample instead, so the inner symbols of part A set the amplitude when its outer points clip. Zero-magnitude guard symbols in the burst-start beat are replaced by usable symbols of the same beat, as every zero-magnitude symbol is.

``GATE_HOLD`` must lie between LANES - 1 and 160, so software must write it before the first enable, since it resets to 0. A smaller hold can put an opening and a close into one beat, and the gate then defers the second event to the next beat. The energy of the 32 symbols after a burst still holds burst symbols, so the close falls at most 32 + ``GATE_HOLD`` symbols after the last burst symbol, and a hold above 160 can leave the gate open into a burst that follows after the minimum guard of 192 symbols, which is then lost.

A new run (enable after a drain) restarts the lane alignment, the gate and the envelope, and every other state runs on. Until the next burst-start beat the envelope runs the beats of a continuous run, counted from the first beat of the run: a load on that beat, the fast gain to beat 5, the refined sample as the beat sample of 16-QAM, and decided samples from beat ``ENV_LAG`` on.

Burst settings
--------------

Every setting that a burst depends on is copied into the active copy on the burst-start beat and travels with the beats of that burst: modulation, L, bypass, gains and gear length, ``INIT_OFFSET``, ``PAYLOAD_LEN``, ``PREAMBLE_TH``, ``SYNC_TH``, ``SYNC_TIMEOUT`` and ``CTRL.RATE_SEED``. A write to any of them that completes at edge *E* applies to the bursts whose burst-start beat is accepted at edge *E* + 1 or later, so a burst in flight keeps the settings and the length it started with. ``ALIGN`` is the exception that cannot wait for a burst, because the gate works on aligned symbols, so it is copied on enable as in the continuous build. A write of ``GATE_OPEN``, ``GATE_CLOSE`` or ``GATE_HOLD`` acts on the gate itself, and when it completes at edge *E* it applies to the beats accepted at edge *E* + 1 or later.

Preamble unit
-------------

The preamble unit takes the converter output of both polarizations. For symbol ``k`` of polarization ``p`` the step deviation is ``z(k) = wrap10(dphi(k) - 512)``, and ``g`` is the burst symbol index of the gate-opening symbol.

Pairs
  A symbol is kept when it does not have zero magnitude and is not ahead of the gate-opening symbol, and it is clean when it is kept and not saturated. The pair of polarization ``p`` ending at ``k`` is clean when both of its symbols are clean and kept when both are kept. At every symbol the unit uses the polarizations whose pair is clean, or, when neither is, those whose pair is kept. A quantity ``x_p`` of each polarization is combined over the polarizations in use as ``x_0 + x_1`` when both are, as ``2*x_p`` when only ``p`` is, and as 0 when neither is. Both polarizations share one laser, so a polarization that cannot be measured takes the value of the other at the same symbol. A saturated symbol is left out because clipping moves the phase of a rotated point, and a clipped polarization at an offset between two diagonals steps by a quarter turn at random. It is still used when both polarizations are clipped, because clipping keeps the phase of a point that lies on a diagonal.

Part A detection
  ``a_p(k)`` is 1 when ``|wrap10(z(k) - z(k-1))| < 128`` on polarization ``p``. It is combined over the polarizations whose pairs ending at ``k`` and at ``k-1`` are both clean, or, when there is none, both kept, to ``agree(k)`` in 0 .. 2. ``C(k)`` is the sum of ``agree`` over the 64 symbols ``k-63 .. k``, so it ranges from 0 to 128, and symbols before the burst-start beat count as 0. Part A is detected at the first symbol ``kd`` of the burst with ``C(kd) >= PREAMBLE_TH``. With ``PREAMBLE_TH`` 0 that is burst symbol 0, which lies ahead of the gate-opening symbol when the gate opens above lane 0. On random data and on noise ``a_p`` is 1 with a probability of about 1/4, and on part A it is 1 with a probability close to 1.

Steps
  The step ``t`` of a symbol about a reference ``zr`` combines ``d_p = wrap10(z_p - zr)``. The reference is ``z`` of the first polarization in use at the reference symbol (polarization 0 before polarization 1), and 0 when neither is in use. Two windows are formed:

  .. list-table::
     :header-rows: 1

     * - window
       - reference symbol
       - symbols
       - used for
     * - mean
       - ``kd`` (reference ``zd``)
       - ``kd+i``, ``i`` = 1 .. 64
       - sync search, and the seed without ``CTRL.RATE_SEED``
     * - fit
       - ``g + 32`` (reference ``zf``)
       - ``g+32+i``, ``i`` = 1 .. 96
       - the seed with ``CTRL.RATE_SEED``

  The fit window is fixed to the gate opening, not to the detection, so it lies inside part A whenever the gate opens between 32 symbols before and 63 symbols after the first preamble symbol. The envelope assumes the same opening. A window that follows the detection would reach part B when part A is detected late, and a single part-B step moves the rate seed by 7.9e-4 Rs per beat. The fit is formed on every burst, whether or not part A has been detected.

Seeds
  The mean window gives::

    w_sync = (zd << 14) + ((sum of t(i) for i = 1 .. 64) << 7)       (24 bit, wrapping)

  ``w_sync`` is in ``w`` units and unambiguous over ±Rs/2, because ``z`` is a full-circle phase. The fit window gives a least-squares fit of a quadratic to the accumulated phase ``Phi(j) = t(1) + .. + t(j)``, evaluated at the end of the window. In terms of the steps it is::

    Nw = sum for i = 1 .. 96 of (i - 1) * (97 - i) * (475*i - 18669) * t(i)
    Nr = sum for i = 1 .. 96 of (i - 1) * (i - 49) * (97 - i) * t(i)

  With ``CTRL.RATE_SEED`` set the seeds are::

    w_seed = (zf << 14) + ((Nw * 1619) >>> 27)                       (24 bit, wrapping)
    r_seed = (Nr * 759) >>> 13                                       (28 bit, wrapping)

  and with it clear ``w_seed = w_sync`` and ``r_seed = 0``. The sums are integers below 2^41 in magnitude, so they can be formed in any order and width that gives their value modulo 2^42, read as a signed number. ``Nw / 679108640`` is the fitted frequency at the end of the window and ``Nr / 67910864`` its rate per symbol, both in deviation units of the two polarizations together. The constants 1619 / 2^27 and 759 / 2^13 scale them to ``w`` units and to ``R`` units per beat within 1e-4. A seed without a rate takes ``w_sync``, because a static offset is best estimated by the mean.

Seed binding
  The seeds are produced on symbol ``e = max(kd + 64, g + 128)``, which lies in beat ``m``, once both windows are complete. They are not produced when the search has ended without sync (see End of the search) on a symbol before ``e``. An end without sync on ``e`` itself comes with the seeds, and a sync found before ``e``, which only a low ``SYNC_TH`` allows, does not cancel them, even when the payload ends before ``e``. The seed acts on beat ``m + 1`` and after, counted in valid beats of the burst, whatever the bubbles. From that beat both tracker loops behave as after a clear with ``n0 = m + 1``, ``W0 = (w_seed << 4) + r_seed`` and ``R0 = r_seed``: ``REF(n) = W0 + (n - m - 1)*r_seed`` for ``m + 1 <= n <= m + 13``, no measurement of a beat before ``m + 1`` reaches the state after it, ``V`` and ``V2`` are 0, ``R`` and ``R2`` are ``r_seed``, and the gears restart at beat ``m + 1``, except that the applied loop runs its tracking pair from there when ``CTRL.RATE_SEED`` is clear. With a rate seed, ``W0`` takes the fitted frequency one beat of rate beyond the end of the fit window. That is the centre of beat ``m + 1`` when the window ends on lane 23 and ``e = g + 128``, and it is off by at most 0.48 beats of rate otherwise. When part A is detected after ``g + 64``, the seeds wait for the mean window and ``W0`` lags by a further ``kd - g - 64`` symbols of rate, which the applied loop's acquisition gear removes. The fold stage never compares a beat on or after the seed with a reference formed before it, so the stale folds that would pull the tracker to an alias Rs/4 away cannot occur, and the loops' history before the seed holds only the preamble's data-aided estimate. The ramp accumulator is not cleared by a seed. Lane 0 of beat ``m + 1`` is still paired with the last symbol of beat ``m``. With ``CTRL.BYPASS`` set the seed is ignored and the tracker stays at zero.

Sync search
  From symbol ``kd + 65`` on, each symbol is compared with the known step: ``o_p(k) = uwrap10(dphi_p(k) - (w_sync >> 14) + 128) >> 8``, and ``match(k, i)`` combines ``o_p(k) = SYNC[i]`` over the polarizations in use at ``k``. The sync statistic of symbol ``k`` is the sum of ``match(k - 63 + i, i)`` over ``i = 0 .. 63``, from 0 to 128. Symbols before ``kd + 65`` count as no match. The sync word is found at the first symbol ``ks`` whose statistic is at least ``SYNC_TH``. Part A steps never match, because ``SYNC`` holds only the steps 1 and 3. Payload symbol 0 is ``ks + 1`` and may fall on any lane.

Timeout
  The search covers the symbols ``kd + 65 .. kd + 64 + SYNC_TIMEOUT``. If no sync is found there, the no-sync event falls on the last of them (on symbol ``kd + 64`` when ``SYNC_TIMEOUT`` is 0). A burst whose search ends without sync (see End of the search) ends with the no-sync flag at the symbol where the search stopped, and no payload is delivered.

End of the search
  The search of a burst ends without sync at the first of these symbols: the no-sync event of the timeout, the gate-closing symbol when no sync was found in a beat before the closing beat, and the last symbol of the last beat of a run that a disable cuts before its sync. A disable also ends the search of a burst whose sync was found, at the same symbol. From the symbol after the end, the preamble unit detects no part A, finds no sync word and produces no seed for that burst, and a seed whose ``e`` lies after the end is cancelled, so no detection, sync or seed of the burst falls into a later run. A seed whose ``e`` lies in the last beat of a cut run is produced, and the tracker state that it sets runs on into the next run, as every tracker state does until the next burst-start beat. The unit starts again on that beat.

The delay line between the converters and the tracker holds ``LAT_DELAY`` = 10 clocks, so the seeds, formed within 10 clocks of beat ``m`` entering the preamble unit, ride beat ``m`` into the tracker and act on the next valid beat. The latency of the burst build is ``LATENCY_BURST`` = ``LATENCY_CONT`` + 10 clocks from an input beat to its output beat, with the value given in the interface chapter.

Payload and end of burst
------------------------

The payload is the symbols ``ks + 1`` to ``ks + PAYLOAD_LEN``. The beat that holds the gate-closing symbol is the closing beat. A sync counts only when it was found in a beat before the closing beat, so a burst whose sync and gate close fall in one beat ends without sync. When the gate closes before the last payload symbol of a burst with sync, the burst is truncated: the payload ends before lane 0 of the closing beat. The end-of-burst beat is the beat that holds the last payload symbol, the closing beat of a truncated burst, or the beat that holds the symbol where the sync search stopped. With ``PAYLOAD_LEN`` 0 nothing is delivered, the beat that carries the sync is the end-of-burst beat, and the report has ``REPORT_LOCK`` = ``ks + 1`` and no flag.

The lanes that follow the last payload symbol in the end-of-burst beat carry guard, and no estimate that acts on a payload symbol or on the report may use them. The envelope of a 16-QAM burst takes a sample of its own beat only on beats 0 to 3, which hold no payload, and the envelope of a QPSK burst acts on no output. The tracker derotates a beat with a frequency that includes the measurement of that same beat, so it counts those lanes as not measurable for its pairs (algorithm chapter), and every lane of the closing beat of a truncated burst as well, whose payload ended in the beat before.

The tracker finds these lanes with a payload window of its own, which follows the rules of the egress on the same beats: it opens on the beat that carries the sync of a burst with sync, ends after payload symbol ``PAYLOAD_LEN`` - 1 (after the last sync symbol when ``PAYLOAD_LEN`` is 0), and ends with the closing beat when the gate closes before the last payload symbol. Only a burst start restarts the window, so the window of a burst cut by a disable runs on through the beats of the next run, where it takes the lanes after the would-be last payload symbol out of that beat's measurement. The window's end lane travels with its beat in the sideband to the detector, which handles the lanes at or after it as zero magnitude, because passes 2 and 3 take up to 8 taps ahead of a symbol in the same beat.

In the burst build the output carries only payload lanes. A beat without a payload lane is not delivered (``m_tvalid_o`` stays low), except the closing beat of a truncated burst. ``m_tkeep_o`` marks the payload lanes, the start marker is set on the beat that holds payload symbol 0, and ``m_tlast_o`` is set on the beat that holds the last payload symbol when the payload reaches ``PAYLOAD_LEN``. The closing beat of a truncated burst is delivered with ``m_tkeep_o`` all zero, ``m_tlast_o`` set and a zero start marker. Lanes outside ``m_tkeep_o`` carry zero data and reliability. A burst without sync delivers nothing.

Disable in mid-burst
--------------------

A write that clears ``CTRL.ENABLE`` and completes at edge *E* makes the beat accepted at edge *E* the last beat of the run, as the interface chapter describes. A burst that has not ended with that beat is cut. Its end falls on the first slot after the last beat, handled as if a beat had been accepted at edge *E* + 1, and that slot is the end-of-burst beat of the cut burst. What the cut does depends on how far the burst has come.

.. list-table::
   :header-rows: 1

   * - burst at the last beat
     - output
     - report
   * - preamble or sync search (no sync found yet)
     - nothing
     - no sync
   * - payload (sync found, last payload symbol not reached)
     - a closing beat with ``m_tkeep_o`` all zero, ``m_tlast_o`` set and a zero start marker, ``LATENCY_BURST`` clocks after edge *E* + 1
     - truncated
   * - ended, or gate closed
     - nothing
     - none

The report of a cut burst carries ``REPORT_OFFSET``, ``REPORT_SAT`` and the out-of-range flag of the last beat accepted before the disable, and its lock index as usual. It is stored one clock after the slot leaves the output, like every report, which is before the drain of ``LATENCY_BURST`` + 2 clocks ends. Bubbles between the last beat and edge *E* change nothing, because the slot always follows the last accepted beat.

Reports
-------

At the end of each burst a report is pushed into the report FIFO, carried to the register block by the end-of-burst beat.

.. list-table::
   :header-rows: 1

   * - register
     - bits
     - field
   * - ``REPORT_OFFSET``
     - 23:0
     - ``w`` applied to the end-of-burst beat, sign extended
   * - ``REPORT_LOCK``
     - 15:0
     - burst symbol index ``b`` of payload symbol 0 (0 without sync), saturating at 65535
   * - ``REPORT_SAT``
     - 15:0
     - saturated symbols of the input beats from the burst-start beat to the end-of-burst beat on both polarizations, counted as they arrived before lane alignment and with the guard lanes of those beats, saturating
   * - ``REPORT_FLAGS``
     - 0
     - valid (a report is at the head of the FIFO)
   * - ``REPORT_FLAGS``
     - 1
     - no sync
   * - ``REPORT_FLAGS``
     - 2
     - truncated
   * - ``REPORT_FLAGS``
     - 3
     - tracker out of range: ``|w - w_seed|`` of the end-of-burst beat at least Rs/8 (2^21), taken without wrap, where ``w_seed`` is the seed from the beat that carries it on and ``INIT_OFFSET`` before it. With ``CTRL.BYPASS`` set the flag compares ``w`` = 0 with this ``w_seed``, which from the seed beat on is the seed that the preamble unit produced although the tracker ignores it
   * - ``REPORT_FLAGS``
     - 4
     - reports were lost between the previous stored report and this one

The report of an end-of-burst beat whose output edge is *t* is stored at edge *t* + 1, so ``irq_o`` rises after edge *t* + 1 and a read that completes at edge *t* + 2 or later sees it. A write to ``REPORT_POP`` that completes at edge *E* is seen by reads completing at edge *E* + 2 or later. ``NOSYNC_COUNT`` and ``LOST_COUNT`` change with the FIFO push that counts them. A burst-start beat accepted at edge *t* is added to ``BURST_COUNT`` at edge *t* + 10, so a read that completes at edge *E* counts the burst starts accepted up to edge *E* - 12, and ``STATUS.GATE`` shows the gate state decided by the beats accepted up to edge *E* - 11. While the block is idle or draining, ``STATUS.GATE`` keeps the last gate state, and the restart of the gate by a new run shows in reads that complete at edge *F* + 10 or later, where *F* is the first edge of the run. A read of ``W_EST`` in the burst build returns ``w`` of the last beat accepted at or before edge *E* - 41. The tracker has no defined state before the first burst-start beat after reset, so ``W_EST`` keeps its reset value of 0 until that beat has passed the tracker. From then on every accepted beat updates it, guard beats included, with ``w`` of the tracker that the latest burst start cleared and the latest seed set.

Without noise, with a static offset within ±0.25 Rs and the reset gains, ``w`` of every beat from the beat after the seed to the end-of-burst beat lies within 2^14 of the offset (one phase LSB per symbol), and so do ``REPORT_OFFSET`` of a burst that delivers its whole payload and ``W_EST`` read while it is in the payload. Guard beats after the end-of-burst beat are measured like any other beat, so ``W_EST`` then drifts with the guard and has no bound.

The FIFO holds 16 reports. ``REPORT_*`` read the oldest report, and read as zero when the FIFO is empty. A write of any value to ``REPORT_POP`` removes the oldest report, and does nothing when the FIFO is empty. A report that arrives while the FIFO is full is dropped, ``LOST_COUNT`` counts it, and the next stored report carries the lost flag. A write to ``REPORT_POP`` that completes at edge *E* pops at edge *E*, so a report stored at edge *E* into a full FIFO is kept.

Registers
---------

.. list-table::
   :header-rows: 1

   * - register
     - bits
     - meaning
   * - ``GATE_OPEN``, ``GATE_CLOSE``
     - 15:0
     - energy thresholds, sums of ``a`` over 64 magnitude estimates
   * - ``GATE_HOLD``
     - 15:0
     - symbols below ``GATE_CLOSE`` before the gate closes, minus one
   * - ``PAYLOAD_LEN``
     - 19:0
     - payload symbols per burst
   * - ``PREAMBLE_TH``
     - 7:0
     - part A detection threshold, 0 .. 128
   * - ``SYNC_TH``
     - 7:0
     - sync threshold, 0 .. 128
   * - ``SYNC_TIMEOUT``
     - 15:0
     - symbols searched for sync after the mean window
   * - ``BURST_COUNT``
     - 31:0
     - gate openings
   * - ``LOST_COUNT``
     - 31:0
     - reports dropped on a full FIFO
   * - ``NOSYNC_COUNT``
     - 31:0
     - bursts ended without sync
   * - ``IRQ_EN``
     - 0
     - enable of the report interrupt
   * - ``IRQ_STATUS``
     - 0
     - a report is waiting (FIFO not empty)

``irq_o`` is ``IRQ_STATUS[0] & IRQ_EN[0]``.

Reset in mid-burst
------------------

A reset loses every beat and report in flight and empties the FIFO. After it the gate waits for quiet as described above, so the burst in progress produces neither output nor report, and the next burst is received normally.

Test plan
---------

The burst testbench contains, each as a named test: a burst starting on lane 47; back-to-back bursts with the minimum guard and offsets of opposite sign, where no state of one burst reaches the next and each report belongs to its burst; preamble look-alikes in noise-only input; reset in mid-burst followed by an APB access in the first clock after reset; the gate closing during the preamble and during the payload; the sync timeout; the report FIFO full while a push and a pop meet; register writes in mid-burst, including ``PAYLOAD_LEN`` written for the next burst while the current one is delivering its payload; bubbles inside the preamble and the payload; and a burst at +0.2 Rs with the tracker starting at 0, seeded on part A, which holds 0.2 Rs from the seed beat on and decodes the payload without a quadrant error.

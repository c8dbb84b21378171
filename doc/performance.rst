Performance
===========

The figures in this chapter are measured on the bit-exact reference model of the continuous build, and those of the burst section on the model of the burst build. The top-level testbenches compare both models with the RTL bit for bit. A C driver (``dv/perf/pcr_perf.c``) feeds the model with beats from the C channel model, one beat per clock, and compares every decoded nibble with the nibble that was sent. The floating-point models of the serial algorithm and of the known-carrier chain, and the BER theory of differentially decoded Cartesian decisions, are in ``dv/perf/pcr_float.py``. ``dv/perf/pcr_targets.py`` runs the points of each figure, prints the figure and exits with a non-zero status when a target is missed or a run cannot complete.

Every figure below was printed by the make target named beside it, in one run of each target on the current model. The runs use fixed seeds, so each target prints the same figures on every run.

Measurement
-----------

The channel adds white Gaussian noise at the stated Es/N0 per symbol, a static offset, a linear sweep and Wiener phase noise. Both polarizations share the offset and the laser phase. The amplitude is 100 input LSB per constellation unit for 16-QAM and 250 for QPSK, so the outer 16-QAM points lie at 424 LSB. The driver leaves ``GAIN`` and ``APPLY_GAIN`` at their reset values, writes ``INIT_OFFSET`` and ``CTRL``, and then sends one beat on every clock. L is 8 unless a table says otherwise.

A bit error is a differing bit of a compared nibble. Symbol 0 of the run is never compared, because it has no predecessor. The BER is counted from beat 128 on, which skips 6144 symbols per polarization (the first two gears of the reference loop and the first four of the applied loop). A run of symbol errors is counted on one polarization in symbol order, from beat 1 on, and a symbol is in error when any of its bits is.

The Es/N0 at BER 1e-3 is found by steps of 1 dB from a starting point until BER 1e-3 is bracketed, then two halvings of the bracket, and log-linear interpolation between the nearest points on either side. Every point of the bit-exact model counts about 3.1 million bits (8192 beats of 16-QAM or 16384 beats of QPSK). Every point of the serial model counts about one million bits (2^18 symbols of 16-QAM or 2^19 of QPSK).

``SNR_ref`` is the Es/N0 at which the known-carrier chain gives BER 1e-3. The theory gives 16.97 dB for 16-QAM and 10.345 dB for QPSK. ``make theory`` checks the theory against a Monte Carlo run of the floating-point chain and against the known-carrier decisions of the C channel model, which include the 10 bit quantization.

``make perf`` runs all ten targets: ``theory``, ``penalty``, ``capture``, ``chirp``, ``lookahead``, ``genie``, ``review``, ``acquisition``, ``burst_capture`` and ``burst_chirp``. ``make test`` runs the eight that have a stated limit, which are all but ``lookahead`` and ``genie``. The burst targets measure the block as it resets, with ``CTRL.RATE_SEED`` clear. In the runs behind this chapter ``chirp`` took about seven minutes on two job slots (about 640 s of processor time), ``lookahead`` about five minutes and ``penalty`` and ``capture`` about four on three slots, ``burst_chirp`` about one and a half minutes on two slots, and every other target less than one minute.

Results
-------

The limits are those of the specification. ``review`` applies the limit of the burst payload to the continuous build at zero offset.

.. list-table::
   :header-rows: 1

   * - target
     - limit
     - figure
     - make target
     - bits counted
     - result
   * - reference Es/N0, 16-QAM
     - 16.97 dB
     - 16.972 dB, C channel 1.009e-3 and Monte Carlo chain 9.88e-4 at that Es/N0
     - ``theory``
     - 3.1 M (C channel)
     - met
   * - reference Es/N0, QPSK
     - 10.35 dB
     - 10.345 dB, C channel 9.87e-4 and Monte Carlo chain 1.026e-3 at that Es/N0
     - ``theory``
     - 3.1 M (C channel)
     - met
   * - tracker penalty at BER 1e-3, 16-QAM
     - 0.5 dB
     - worst 0.02 dB (L = 8)
     - ``penalty``
     - 3.1 M per point
     - met
   * - tracker penalty at BER 1e-3, QPSK
     - 0.5 dB
     - worst 0.01 dB (L = 4 and 8)
     - ``penalty``
     - 3.1 M per point
     - met
   * - static offset within ±0.12 Rs of ``INIT_OFFSET``, 16-QAM
     - 2 times the zero-offset BER
     - worst 1.11 times
     - ``capture``
     - 3.1 M per offset
     - met
   * - static offset within ±0.12 Rs of ``INIT_OFFSET``, QPSK
     - 2 times the zero-offset BER
     - worst 1.08 times
     - ``capture``
     - 3.1 M per offset
     - met
   * - 80 GHz/µs sweep, 16-QAM
     - no run above 16 symbols
     - 26 of 128 sweeps above 16, longest run 28 symbols
     - ``chirp``
     - 8.4 M per sweep
     - missed
   * - 80 GHz/µs sweep, QPSK
     - no run above 16 symbols
     - no sweep above 16 in 128, longest run 4 symbols
     - ``chirp``
     - 4.2 M per sweep
     - met
   * - 16-QAM, L = 8, tracking, zero offset, at ``SNR_ref``
     - 2e-3
     - 1.785e-3, 1.040 times the bypassed block
     - ``review``
     - 3.1 M
     - met
   * - burst payload at ``SNR_ref``, steps of ±0.2 Rs, 16-QAM
     - 2e-3
     - 1.752e-3 and 1.768e-3 (seeds 7 and 8)
     - ``acquisition``
     - 4.2 M per seed
     - met
   * - burst payload at ``SNR_ref``, steps of ±0.2 Rs, QPSK
     - 2e-3
     - 1.530e-3 and 1.487e-3 (seeds 7 and 8)
     - ``acquisition``
     - 2.1 M per seed
     - met
   * - burst static offsets across ±0.25 Rs, 16-QAM
     - 2 times the zero-offset BER
     - worst 1.13 times
     - ``burst_capture``
     - 1.0 M per offset
     - met
   * - burst static offsets across ±0.25 Rs, QPSK
     - 2 times the zero-offset BER
     - worst 1.11 times
     - ``burst_capture``
     - 0.5 M per offset
     - met
   * - 80 GHz/µs sweep over burst payloads, 16-QAM
     - no run above 16 symbols
     - carrier lost, 768 of 768 bursts above 16 (longest run 958), and every payload of 2^20 - 1 symbols (longest run 26,567)
     - ``burst_chirp``
     - 25.2 M, and 8.4 M per long payload
     - missed
   * - 80 GHz/µs sweep over burst payloads, QPSK
     - no run above 16 symbols
     - carrier lost, 768 of 768 bursts above 16 (longest run 1,580), and every payload of 2^20 - 1 symbols (longest run 34,712)
     - ``burst_chirp``
     - 12.6 M, and 4.2 M per long payload
     - missed
   * - 20 and 40 GHz/µs sweeps over burst payloads, 16-QAM
     - no run above 16 symbols
     - 347 and 768 of 768 bursts above 16 (longest runs 40 and 46)
     - ``burst_chirp``
     - 25.2 M per sweep rate
     - missed
   * - 20 and 40 GHz/µs sweeps over burst payloads, QPSK
     - no run above 16 symbols
     - 0 and 230 of 768 bursts above 16 (longest runs 7 and 33)
     - ``burst_chirp``
     - 12.6 M per sweep rate
     - missed
   * - block look-ahead against the serial detector, L = 8
     - none stated
     - 0.10 dB for 16-QAM, -0.06 dB for QPSK
     - ``lookahead``
     - 3.1 M and 1.0 M per point
     - measured
   * - genie-aided serial detector, L = 8
     - none stated
     - 17.18 dB for 16-QAM, 10.10 dB for QPSK
     - ``genie``
     - 1.0 M per point
     - measured

Two targets are missed. ``chirp`` makes 16-QAM runs above 16 symbols in 26 of 128 sweeps, most of them in the first 43 beats after the clear. ``burst_chirp`` loses the carrier in swept bursts, because the burst build resets with ``CTRL.RATE_SEED`` clear and then seeds no rate (see Rate seed). Every other target with a limit is met. The continuous capture target covers ±0.12 Rs about ``INIT_OFFSET`` only, because no blind detector can resolve more than ±Rs/8 (see the capture analysis), and the ±0.25 Rs of the specification is met by the burst build alone.

Threshold Es/N0 at zero offset
------------------------------

The table gives the Es/N0 at BER 1e-3 of three detectors at zero offset and carrier phase 0, on seed 7. The serial detector is the floating-point model described below (``lookahead``). The block detector is the bit-exact model with ``CTRL.BYPASS`` set, which ``penalty`` and ``lookahead`` both measure with the same seed and points. The tracking column is the same model with the tracker running (``penalty``). The tracker penalty is tracking minus bypassed, and the look-ahead difference is bypassed minus serial.

.. list-table::
   :header-rows: 1

   * - modulation
     - L
     - serial
     - block, bypassed
     - block, tracking
     - tracker penalty
     - block minus serial
   * - 16-QAM
     - 1
     - 24.22 dB
     - 22.70 dB
     - 22.70 dB
     - 0.00 dB
     - -1.52 dB
   * - 16-QAM
     - 2
     - 21.52 dB
     - 19.18 dB
     - 19.18 dB
     - 0.00 dB
     - -2.35 dB
   * - 16-QAM
     - 4
     - 18.52 dB
     - 17.83 dB
     - 17.84 dB
     - 0.01 dB
     - -0.69 dB
   * - 16-QAM
     - 8
     - 17.39 dB
     - 17.49 dB
     - 17.51 dB
     - 0.02 dB
     - 0.10 dB
   * - QPSK
     - 1
     - 12.23 dB
     - 12.19 dB
     - 12.19 dB
     - 0.00 dB
     - -0.04 dB
   * - QPSK
     - 2
     - 11.55 dB
     - 11.24 dB
     - 11.25 dB
     - 0.00 dB
     - -0.31 dB
   * - QPSK
     - 4
     - 11.01 dB
     - 10.81 dB
     - 10.82 dB
     - 0.01 dB
     - -0.20 dB
   * - QPSK
     - 8
     - 10.69 dB
     - 10.63 dB
     - 10.64 dB
     - 0.01 dB
     - -0.06 dB

The differences are taken before rounding, so a difference can disagree with the rounded columns by 0.01 dB.

The tracker penalty is the frequency noise of the applied ``w``, which turns the MSDD reference. The applied loop's gears reach (8, 17) at beat 1024 and the tracking pair (9, 19) at beat 2048, and the BER counted from beat 128 includes the gears from (5, 11) on. QPSK has no sub-point decision and pays almost nothing.

Look-ahead penalty
~~~~~~~~~~~~~~~~~~

The serial detector is the floating-point form of the algorithm in which final decisions chain from symbol to symbol, behind the same bypassed tracker. It uses the ideal Cartesian ring rule and the weights 1, 5 and 9, moves the estimate of each symbol from that of the previous symbol by the weighted mean of the folded decided phases of the L previous symbols, and takes the quadrant from the previous symbol. It has no window wider than L and none of the tap rules of the block. Long serial runs use a scalar form of the serial detector, which ``make lookahead`` first checks to give the same decisions as the vectorized form on 4800 symbols for every L and modulation.

The final reference of both detectors holds L decisions before ``k``, but passes 1 to 3 of the block detector average over 16 symbols whatever L, and passes 2 and 3 also use symbols after ``k`` within the beat. Its tentative decisions are therefore better than those of the serial detector at every L. Only the row L = 8 compares like with like in the final reference, and at L of 1, 2 and 4 the block detector comes out better by a wide margin. The specification states no limit for this difference.

At L = 8 the block detector costs 0.10 dB for 16-QAM and gains 0.06 dB for QPSK. On an earlier model the three-pass detector cost 0.26 dB and 0.01 dB (see the detector variants below).

Loss budget
-----------

The budget follows the chain at L = 8 and zero offset from the known-carrier bound to the built block. Each line adds one cause to the line above it. ``make genie`` prints the BER at ``SNR_ref`` of the genie, serial, bypassed and tracking lines in one table, and the Es/N0 at 1e-3 of each line comes from the target named in the last column.

.. list-table::
   :header-rows: 1

   * - line
     - cause
     - 16-QAM, Es/N0 at 1e-3
     - 16-QAM, BER at 16.97 dB
     - QPSK, Es/N0 at 1e-3
     - QPSK, BER at 10.345 dB
     - make target
   * - known-carrier chain
     - Cartesian decisions with the carrier known, differentially decoded
     - 16.97 dB
     - 1.009e-3
     - 10.345 dB
     - 9.87e-4
     - ``theory``
   * - genie-aided serial
     - reference from the true symbols k-1 .. k-8, each weighted by its power, and the quadrant step taken against the true predecessor
     - 17.18 dB
     - 1.274e-3
     - 10.10 dB
     - 7.46e-4
     - ``genie``
   * - decision-directed serial
     - decided sub-points in the reference and the quadrant step taken against the decided predecessor
     - 17.39 dB
     - 1.589e-3
     - 10.69 dB
     - 1.574e-3
     - ``lookahead``, ``genie``
   * - block look-ahead, tracker bypassed
     - four passes in place of chained decisions, the tap rules of the specification, 10 bit phase, the binned ring rule and an envelope estimated from the data
     - 17.49 dB
     - 1.715e-3
     - 10.63 dB
     - 1.480e-3
     - ``penalty``, ``genie``
   * - tracking at zero offset
     - frequency noise of the applied loop, gears from (5, 11) on
     - 17.51 dB
     - 1.785e-3
     - 10.64 dB
     - 1.479e-3
     - ``penalty``, ``review``, ``genie``
   * - burst payload after the preamble
     - seed error of each burst and frequency noise of the tracking pair, which applies from the seed
     - not measured
     - 1.752e-3, 1.768e-3
     - not measured
     - 1.530e-3, 1.487e-3
     - ``acquisition``

The genie takes the quadrant step of symbol ``k`` against the true quadrant of symbol ``k-1``, while every decision-directed detector takes it against a decision, which doubles the quadrant errors as in the known-carrier chain. This is why the QPSK genie lies below the known-carrier chain, and it is the whole gap between the genie and the serial detector for QPSK, which has no sub-point to decide.

The tracker's share is the tracking line over the bypassed line on the same symbols. For 16-QAM it is 1.040 at ``SNR_ref`` (``review``), and ``review`` meets the limit of 2e-3 with 1.785e-3, 10.8 % below it. For QPSK it is 0.999 (``genie``), within the scatter of one count. ``review`` counts one seed only, and no target repeats its point on other seeds. Taking errors in events of three bits, as ``theory`` does, one count of 3.1 M bits at 1.8e-3 has a relative standard deviation of about 2.3 %, so the margin of ``review`` is about 4.7 times the scatter expected of one count.

The burst line is measured with other bursts, offsets and ``APPLY_GAIN`` than the lines above it (see the burst section), so it gives the BER at ``SNR_ref`` alone. Its 16-QAM BER lies between the bypassed and the tracking lines, because its tracking pair applies from the seed while the continuous count from beat 128 includes wider gears.

Detector variants
~~~~~~~~~~~~~~~~~

The variants below are a study made with the perf driver on modified copies of an earlier bit-exact model, which are not kept in the repository, while the four-pass detector was being chosen. That model had the earlier tracker, whose applied frequency lagged by eight beats. No make target reproduces the table, and the figures of the specified detector with the present tracker are those of ``genie`` and ``chirp`` above and below. The BER is the mean over seeds 7, 8 and 9 (9.3 M bits) for 16-QAM, L = 8, tracker bypassed, at ``SNR_ref``. The tolerance column is the BER of the same detector, bypassed, with a static offset of 0.003 Rs left in the signal, at ``SNR_ref`` + 1 dB on seed 7 (0.78 M bits after the first 16 beats). The runs are those of the ``chirp`` conditions on seeds 7 to 14 (24 runs of 2^20 symbols with the sweep off, up and down), with the earlier tracker. They give the longest run of symbol errors from beat 1 and from beat 128, and the number of the 16 swept runs with a run above 16 symbols.

.. list-table::
   :header-rows: 1

   * - variant
     - BER
     - BER at 0.003 Rs
     - longest run from beat 1
     - from beat 128
     - sweeps above 16
   * - three passes with windows of 16, 8 and L symbols before ``k`` and a tap limit of 64 LSB (previous specification)
     - 2.17e-3
     - 5.84e-3
     - 23
     - 15
     - 4
   * - four passes, windows of 16 symbols before ``k`` in passes 2 and 3, tap limit of 64 LSB
     - 1.87e-3
     - 1.17e-2
     - 34
     - 18
     - 14
   * - as above, no tap limit
     - 1.72e-3
     - not measured
     - 38
     - 28
     - 16
   * - as above, no class rule
     - 1.67e-3
     - not measured
     - 66
     - 66
     - 16
   * - four passes, windows of 8 symbols before and 8 after ``k`` within the beat, tap limit of 64 LSB
     - 1.98e-3
     - 3.39e-3
     - 21
     - 17
     - 6
   * - as above, no tap limit
     - 1.77e-3
     - 3.20e-3
     - 25
     - 15
     - 5
   * - four passes, windows of 16 symbols with up to 8 after ``k``, no tap limit
     - 1.76e-3
     - 3.48e-3
     - 25
     - 18
     - 7
   * - as above, no class rule in pass 4
     - 1.71e-3
     - 3.59e-3
     - 25
     - 22
     - 11
   * - as above, pass 4 leaving out only inner and outer symbols decided middle (specified)
     - 1.71e-3
     - 3.56e-3
     - 26
     - 22
     - 8
   * - as above, no class rule in any pass
     - 1.72e-3
     - 3.87e-3
     - not measured
     - not measured
     - not measured
   * - five passes, windows of 16 symbols with up to 8 after ``k``, no tap limit
     - 1.74e-3
     - not measured
     - not measured
     - not measured
     - not measured

A window of past symbols lags the carrier phase by its mean age times the residual frequency. The four-pass detector with past windows of 16 symbols halves the BER gap to the serial detector at zero offset, but it loses more than the three-pass detector at a residual of 0.003 Rs and makes much longer runs in the sweep. Taps after ``k`` centre the window on the symbol, so at a residual of 0.003 Rs the same passes make 39 % fewer bit errors than the three-pass detector. The tap limit of 64 LSB no longer pays once the window is centred, because it leaves out right taps at zero offset and the centred window already bounds the lag. Windows of up to 8 symbols after ``k`` were the widest tried that keep 16 taps per lane, the count that the architecture allows in an intermediate pass. A fifth pass gains nothing that the seeds resolve.

The fourth pass adds six register stages (``LAT_MSDD`` from 19 to 25), and the 16-symbol windows fit the six stages of a pass once the total weight is summed beside the tap tree rather than in the window stage. The area is an estimate from a synthesis of one refinement pass alone at the slow corner (19,196 um2 with 16 taps against 12,756 um2 with 8), not from ``make synth``: the four-pass detector takes about 31,000 um2 more per polarization than the three-pass one, about 1.55 times its area, or about 62,000 um2 for both instances.

Under the earlier tracker the specified detector made runs above 16 symbols in the sweep, both in the acquisition (the first 40 beats) and later, and without the sweep it made runs of 17 to 21 symbols on seeds 8, 9 and 13. The three-pass detector made fewer of them under the same tracker. The runs came from the residual frequency of the tracker, so the ``chirp`` target rests on the tracker bringing its residual within the tolerance of the detector.

Capture
-------

The continuous build captures blindly within ±Rs/8 of ``INIT_OFFSET`` (see the capture analysis), so ``capture`` covers -0.12 to +0.12 Rs in steps of 0.02 Rs about ``INIT_OFFSET`` = 0 and about ``INIT_OFFSET`` = 0.3 Rs, at ``SNR_ref`` + 1 dB (17.97 dB and 11.34 dB). An offset passes when its BER is at most twice the BER at zero offset with ``INIT_OFFSET`` = 0 (5.235e-4 for 16-QAM and 3.412e-4 for QPSK) and the final ``W_EST`` lies within 0.01 Rs of the offset. Every offset passes for both modulations. The worst 16-QAM ratio is 1.11 (-0.08 Rs about 0), and the worst QPSK ratio is 1.08 (-0.04 Rs about 0). The final ``W_EST`` lies within 0.0006 Rs of every offset. The applied loop's acquisition gear lasts 16 beats, because a shorter one narrows before the pull-in at the edge of the blind range has ended (capture analysis, Legal gain settings).

Chirp
-----

The sweep of 80 GHz/µs (9.65e-5 Rs per symbol) starts at symbol 0 with zero offset and ``INIT_OFFSET`` = 0, so the tracker learns the rate from the first beat. ``chirp`` runs it upwards and downwards on seeds 7 to 70, which gives 128 sweeps per modulation, each of 2^20 symbols per polarization counted from beat 1. The laser linewidth is 100 kHz and Es/N0 is ``SNR_ref`` + 1 dB.

.. list-table::
   :header-rows: 1

   * - modulation
     - sweeps
     - sweeps with a run above 16
     - longest run from beat 1
     - longest run from beat 128
     - BER from beat 128
   * - 16-QAM
     - 128
     - 26
     - 28
     - 19
     - 4.77e-4 to 5.47e-4
   * - QPSK
     - 128
     - 0
     - 4
     - 4
     - 3.26e-4 to 3.82e-4

No sweep loses the carrier. The final ``W_EST`` differs from the channel frequency at the last symbol by at most 0.0028 Rs, which is the sweep between that symbol and the centre of the last beat, where ``w`` applies.

The 16-QAM target is missed in 26 of the 128 sweeps. In 23 of them the longest run, of 17 to 28 symbols, ends within the first 43 beats after the clear. The other three end under the tracking pair: 19 symbols in beat 957 (seed 29 downwards), 17 in beat 10463 (seed 13 downwards) and 17 in beat 12369 (seed 24 downwards).

In 50 runs of the perf driver with the tracker bypassed, no offset and no sweep (seeds 7 to 56, 300 beats), no run from beat 1 exceeds 4 symbols, so the detector's start-up makes no long run. The runs of the first beats come from the applied frequency, which in traces of the model errs by 0.006 to 0.017 Rs on the beats that end them, while the loop learns the sweep's rate from measurements with a noise of about 0.005 Rs per beat (see the capture analysis, Gear change). A study with the perf driver, which no make target repeats, ran seeds 7 to 806 for 160 beats in both directions and found a run above 16 symbols in 254 of the 1,600 sweeps (15.9 %) with the present reset gains. A scratch copy of the model with a floating-point least-squares line fit over all measurements since the clear in place of the applied loop found one in 12.3 % of 800 sweeps (seeds 7 to 406). The fit is the best estimate of a line of unknown frequency and rate from these measurements, so no choice of gains meets the limit from the first symbol. That needs a less noisy measurement in the first beats or a detector that tolerates a larger residual. Slower sweeps do not avoid these runs. In perf driver runs that no make target repeats (16-QAM, seeds 7 to 22 in both directions), 7 of 32 sweeps at 20 GHz/µs and 5 of 32 at 40 GHz/µs made a run above 16 symbols, with longest runs of 23 and 32.

The run of 17 symbols on seed 13 downwards lies on lanes 30 to 46 of polarization 1, where 15 of the 17 symbols are on the middle ring, and the applied frequency is 4.5e-4 Rs from the channel's there. The same seed without the sweep, with the same noise and about the same residual, decodes that beat without error. The run comes from the detector's sub-point decisions on a long stretch of middle-ring symbols, which the carrier phase at that point tips one way or the other, and not from the tracker.

Burst build
-----------

The burst figures are measured on the model of the burst build, fed by the burst channel model (``dv/model/pcr_channel_burst.c``) with one beat on every clock. Each burst is the 256-symbol preamble and a payload, with its own carrier phase, and the laser phase restarts with every burst. Bursts are separated by guards of 192 symbols, the minimum, which carry noise of 3 LSB rms per component, and the run starts with 480 symbols of guard. The driver writes ``GATE_OPEN`` = 600, ``GATE_CLOSE`` = 400, ``GATE_HOLD`` = 47, ``PREAMBLE_TH`` = 100, ``SYNC_TH`` = 110, ``SYNC_TIMEOUT`` = 400, and ``PAYLOAD_LEN``, and leaves ``GAIN`` and ``APPLY_GAIN`` at the burst build's reset values. The reference loop then runs its gears from (2, 6) from the seed on. ``CTRL.RATE_SEED`` stays at its reset value, clear, so the seed carries no rate and the applied loop runs its tracking pair (8, 17) from the seed. ``make TARGET PERF_OPTIONS=--rate-seed`` runs a burst target with the bit set, and the figures with the bit set below were printed that way. The applied loop then runs its gears from (3, 7), which absorb the noise of the rate seed. L is 8.

Every payload symbol of both polarizations is compared from payload symbol 0 on, whatever its lane. A burst is found by the lane of its start marker. A burst that does not deliver its whole payload, or a payload symbol that belongs to no burst, fails the target whatever the BER. Runs of symbol errors are counted per polarization within each payload. Every burst of every burst target delivered its whole payload, and no payload symbol fell outside a burst.

``acquisition`` sends 128 bursts with payloads of 4096 symbols on each of seeds 7 and 8 at ``SNR_ref`` (16.97 dB and 10.345 dB), with the offsets 0, +0.2, 0 and -0.2 Rs in turn, so consecutive bursts differ by ±0.2 Rs.

.. list-table::
   :header-rows: 1

   * - modulation
     - seed
     - BER
     - BER of payload symbols 0 to 1023
     - bits
   * - 16-QAM
     - 7
     - 1.752e-3
     - 1.772e-3
     - 4,194,304
   * - 16-QAM
     - 8
     - 1.768e-3
     - 1.814e-3
     - 4,194,304
   * - QPSK
     - 7
     - 1.530e-3
     - 1.564e-3
     - 2,097,152
   * - QPSK
     - 8
     - 1.487e-3
     - 1.530e-3
     - 2,097,152

The frequency seed of these bursts is the 64-symbol mean, and the applied loop holds the tracking pair from the seed, so the payload sees almost no acquisition loss. Both modulations meet the limit. The 16-QAM BER of the worse seed lies 11.6 % below it, and the two seeds differ by 0.9 %. Taking errors in events of three bits, one count of 4.2 M bits at 1.77e-3 has a relative standard deviation of about 2.0 %, so the margin is about six times the scatter expected of one count. With ``CTRL.RATE_SEED`` set the same bursts miss the limit, with 6.729e-3 and 6.884e-3 for 16-QAM and 2.356e-3 and 2.348e-3 for QPSK.

``burst_capture`` sends 32 bursts of 4096 payload symbols at each static offset from -0.25 to +0.25 Rs in steps of 0.05 Rs, on seed 7 at ``SNR_ref`` + 1 dB. An offset passes when its BER is at most twice the BER at zero offset (5.331e-4 for 16-QAM and 3.643e-4 for QPSK) and every burst delivers its payload. Every offset passes. The worst ratios are 1.13 for 16-QAM (-0.20 Rs) and 1.11 for QPSK (+0.05 Rs).

``burst_chirp`` sends bursts swept from the first preamble symbol, with 100 kHz linewidth at ``SNR_ref`` + 1 dB. At each of 20, 40 and 80 GHz/µs it sends 64 bursts of 4096 payload symbols per seed (7 to 12) and direction, 768 bursts per modulation and rate. At 80 GHz/µs it also sends one burst of 1,048,575 payload symbols, the largest ``PAYLOAD_LEN``, per seed (7 to 10) and direction. A burst counts against the limit when either polarization makes a run above 16 symbols in its payload. The table gives the 4096-symbol bursts with the bit clear, as the target runs, and with it set.

.. list-table::
   :header-rows: 1

   * - modulation
     - sweep
     - bursts above 16, bit clear
     - longest run, bit clear
     - BER, bit clear
     - bursts above 16, bit set
     - longest run, bit set
     - BER, bit set
   * - 16-QAM
     - 20 GHz/µs
     - 347 of 768
     - 40
     - 2.45e-1
     - 5 of 768
     - 25
     - 1.88e-3
   * - 16-QAM
     - 40 GHz/µs
     - 768 of 768
     - 46
     - 2.82e-1
     - 10 of 768
     - 23
     - 2.03e-3
   * - 16-QAM
     - 80 GHz/µs
     - 768 of 768
     - 958
     - 3.61e-1
     - 3 of 768
     - 27
     - 2.09e-3
   * - QPSK
     - 20 GHz/µs
     - 0 of 768
     - 7
     - 6.12e-2
     - 0 of 768
     - 5
     - 4.86e-4
   * - QPSK
     - 40 GHz/µs
     - 230 of 768
     - 33
     - 1.78e-1
     - 0 of 768
     - 4
     - 4.95e-4
   * - QPSK
     - 80 GHz/µs
     - 768 of 768
     - 1,580
     - 3.71e-1
     - 0 of 768
     - 4
     - 5.25e-4

With the bit clear the carrier is lost in every long payload as well. The longest runs are 20,251 to 26,567 symbols for 16-QAM and 30,155 to 34,712 for QPSK, ending between payload symbols 144,127 and 153,977, and the BER of the whole payload is 8.85e-2 to 8.90e-2 and 9.55e-2 to 9.62e-2. With the bit set no long payload loses the carrier. Its longest runs are 15 symbols for 16-QAM (seed 9 downwards, at payload symbol 3,011) and 4 for QPSK, and the payload BER lies between 5.1e-4 and 5.7e-4 for 16-QAM and between 3.5e-4 and 3.7e-4 for QPSK.

The rate seed is the quadratic fit over the 96 part-A symbols after the gate opening, and the reference loop runs its gears from the seed (capture analysis). Both are needed: on the same model with the reference loop in its tracking pair (7, 15) from the seed, a run that no make target repeats lost the carrier in 2 of 8 QPSK bursts whose rate seeds erred by 2 to 3 standard deviations.

Rate seed
~~~~~~~~~

Neither value of ``CTRL.RATE_SEED`` meets both burst targets. The bit resets clear, with which the block meets ``acquisition`` and loses the carrier on swept bursts. Without a rate the applied loop's tracking pair cannot follow a sweep of even a few GHz/µs. In perf driver runs with the bit clear (256 bursts of 4096 payload symbols per point, seeds 200 and 201, 16-QAM), 2 of the bursts swept at 1 GHz/µs and 230 of those swept at 2 GHz/µs made a run above 16 symbols, with a BER of 3.7e-3 and 6.7e-2.

With the bit set, the cost to a static burst comes from the applied loop's gears, not from the values of the seed. ``APPLY_GAIN`` of the burst build holds the acquisition pair (3, 7) for 64 beats, most of a 4096-symbol payload of 85 beats. An instrumented copy of the model, which is not kept, gave the following 16-QAM BERs on the bursts of ``acquisition`` at 16.97 dB (seeds 7 and 8):

.. list-table::
   :header-rows: 1

   * - frequency seed
     - rate seed
     - applied loop from the seed
     - BER
   * - ``w_sync``
     - 0
     - tracking pair (bit clear)
     - 1.755e-3, 1.771e-3
   * - fit
     - fit
     - gears (bit set)
     - 6.797e-3, 6.973e-3
   * - ``w_sync``
     - 0
     - gears
     - 5.980e-3, 6.411e-3
   * - fit
     - 0
     - tracking pair
     - 1.717e-3, 1.749e-3
   * - fit
     - fit
     - tracking pair
     - 1.117e-1, 1.215e-1

The same copy measured a rule that takes the fit's seeds only when ``|r_seed|`` reaches a fixed threshold T and otherwise seeds as with the bit clear. ``r_seed`` is in ``R`` units per beat, in which 80 GHz/µs is 1.243e6. On 2048 static bursts per modulation at ``SNR_ref`` with steps of ±0.2 Rs (seeds 100 to 115), ``r_seed`` had a standard deviation of 8.4e4 for 16-QAM and 2.8e5 for QPSK, with heavy tails up to 6.4e5 and 1.9e6. On 768 bursts per modulation swept at 80 GHz/µs at ``SNR_ref`` + 1 dB (seeds 200 to 205), ``|r_seed|`` had a standard deviation of 8.5e4 for 16-QAM and 1.8e5 for QPSK, with a smallest value of 4.0e5 and 3.8e5. The acquisition column gives the worst BER over seeds 7 to 16 at 16.97 dB and 10.345 dB, and a swept burst that falls below T loses the carrier.

.. list-table::
   :header-rows: 1

   * - T
     - static bursts at or above T, 16-QAM / QPSK
     - 80 GHz/µs bursts below T, 16-QAM / QPSK
     - worst acquisition BER, 16-QAM / QPSK
   * - 4e5
     - 0.49 % / 14.8 %
     - 1 / 1 of 768
     - 2.283e-3 / 2.206e-3
   * - 6e5
     - 0.10 % / 4.35 %
     - 1 / 3 of 768
     - 2.283e-3 / 1.982e-3
   * - 7e5
     - 0 / 2.54 %
     - 1 / 9 of 768
     - 1.861e-3 / 1.930e-3

A static burst at or above T gets the rate seed's whole error, and a single 16-QAM one moves the BER of 128 bursts by about 0.4e-3. No threshold meets ``acquisition`` without losing 80 GHz/µs bursts that the set bit keeps, and every threshold leaves the sweeps below it without a rate. With T = 6e5 and 256 bursts per point, the 16-QAM BER was 0.22, 0.25, 0.26 and 0.11 at 10, 20, 30 and 40 GHz/µs, and the QPSK BER 0.10, 0.083 and 0.030 at 30, 40 and 50 GHz/µs. One setting that meets both burst targets needs a rate estimate with less noise than the 96-symbol fit, or an applied loop whose acquisition gears do not cost a static burst what they cost now.

Design review case
------------------

For 16-QAM at L = 8 the continuous data path is held to the burst payload limit of 2e-3 at ``SNR_ref``, before any burst acquisition loss. ``review`` measures this case with the tracker running at zero offset and gives 1.785e-3, which meets the limit by 10.8 %. The loss budget gives its parts. The four-pass look-ahead costs 8 % in BER against the decision-directed serial detector, and the tracker adds 4.0 %. The burst build has more margin (``acquisition``), because its tracking pair applies from the seed.

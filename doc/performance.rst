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

``make perf`` runs all eleven targets: ``theory``, ``penalty``, ``capture``, ``chirp``, ``lookahead``, ``genie``, ``review``, ``acquisition``, ``acquisition_rate_seed``, ``burst_capture`` and ``burst_chirp``. ``make test`` runs the eight that have a stated limit, which are all but ``lookahead``, ``genie`` and ``acquisition_rate_seed``. In the runs behind this chapter, with up to three targets side by side on three job slots of the loaded build machine, ``chirp`` took about seven minutes, ``lookahead`` about five, ``penalty`` and ``capture`` about four, ``burst_chirp`` about three, and every other target less than one minute.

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
     - longest run 17 symbols, 2 of 16 sweeps above 16
     - ``chirp``
     - 8.4 M per run
     - missed by 1 symbol
   * - 80 GHz/µs sweep, QPSK
     - no run above 16 symbols
     - longest run 4 symbols
     - ``chirp``
     - 4.2 M per run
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
   * - burst payload as above with ``CTRL.RATE_SEED`` set, 16-QAM and QPSK
     - none stated
     - 6.73e-3 and 6.88e-3 for 16-QAM, 2.36e-3 and 2.35e-3 for QPSK (seeds 7 and 8)
     - ``acquisition_rate_seed``
     - 4.2 M and 2.1 M per seed
     - measured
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
   * - 80 GHz/µs sweep over a burst payload, 16-QAM
     - no run above 16 symbols
     - longest run 15 symbols
     - ``burst_chirp``
     - 8.4 M per burst
     - met
   * - 80 GHz/µs sweep over a burst payload, QPSK
     - no run above 16 symbols
     - longest run 4 symbols
     - ``burst_chirp``
     - 4.2 M per burst
     - met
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

One target is missed. ``chirp`` makes 16-QAM runs of 17 symbols against the limit of 16 in 2 of 16 sweeps, one in beat 4 after the clear and one in beat 10463. Every other target with a limit is met. The continuous capture target covers ±0.12 Rs about ``INIT_OFFSET`` only, because no blind detector can resolve more than ±Rs/8 (see the capture analysis), and the ±0.25 Rs of the specification is met by the burst build alone.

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

The sweep of 80 GHz/µs (9.65e-5 Rs per symbol) starts at symbol 0 with zero offset and ``INIT_OFFSET`` = 0, so the tracker learns the rate from the first beat. It runs upwards and downwards on seeds 7 to 14. The laser linewidth is 100 kHz and Es/N0 is ``SNR_ref`` + 1 dB. Every seed runs 2^20 symbols per polarization from beat 1 in each direction, and once more without the sweep to show the error runs that the acquisition and the noise cause alone. The table gives the 16-QAM figures of ``chirp``, with the longest run of symbol errors from beat 1 and, in parentheses, the longest run from beat 128.

.. list-table::
   :header-rows: 1

   * - modulation
     - seed
     - longest run, no sweep
     - longest run, up
     - longest run, down
     - BER from beat 128, up
     - BER from beat 128, down
   * - 16-QAM
     - 7
     - 4 (4)
     - 14 (9)
     - 15 (15)
     - 5.264e-04
     - 5.282e-04
   * - 16-QAM
     - 8
     - 16 (7)
     - 17 (6)
     - 16 (6)
     - 5.212e-04
     - 5.320e-04
   * - 16-QAM
     - 9
     - 17 (5)
     - 14 (3)
     - 13 (11)
     - 5.207e-04
     - 5.119e-04
   * - 16-QAM
     - 10
     - 8 (8)
     - 11 (7)
     - 12 (9)
     - 4.772e-04
     - 5.167e-04
   * - 16-QAM
     - 11
     - 11 (8)
     - 11 (11)
     - 9 (4)
     - 5.271e-04
     - 5.158e-04
   * - 16-QAM
     - 12
     - 12 (9)
     - 12 (10)
     - 12 (11)
     - 5.213e-04
     - 5.016e-04
   * - 16-QAM
     - 13
     - 11 (11)
     - 13 (6)
     - 17 (17)
     - 5.234e-04
     - 5.458e-04
   * - 16-QAM
     - 14
     - 12 (9)
     - 12 (4)
     - 12 (11)
     - 5.161e-04
     - 4.986e-04

Every QPSK run stays at or below 4 symbols, and no run of either modulation loses the carrier. The final ``W_EST`` differs from the channel frequency at the last symbol by 0.0017 to 0.0027 Rs, which is the sweep between that symbol and the centre of the last beat, where ``w`` applies. The 16-QAM BER from beat 128 lies between 4.8e-4 and 5.5e-4 with the sweep and between 5.0e-4 and 5.3e-4 without it.

The 16-QAM target is missed in 2 of the 16 swept runs, each by one symbol: 17 symbols on seed 8 upwards, ending in beat 4 after the clear, and 17 on seed 13 downwards, ending in beat 10463. With the earlier reset value of ``APPLY_GAIN`` (0x0201_3941, (1, 4) with ``GEAR_LEN`` 32), ``chirp`` made runs of 21 (seed 8 up, beat 8), 24 (seed 9 up, beat 34) and 17 (seed 13 down, beat 10463), and the run of seed 11 without the sweep made 32 symbols by beat 32.

In 50 runs of the perf driver with the tracker bypassed, no offset and no sweep (seeds 7 to 56, 300 beats), no run from beat 1 exceeds 4 symbols, so the detector's start-up makes no long run. The runs of the first beats come from the applied frequency, which in traces of the model errs by 0.006 to 0.017 Rs on the beats that end them, while the loop learns the sweep's rate from measurements with a noise of about 0.005 Rs per beat (see the capture analysis, Gear change). Whether a sweep exceeds 16 symbols there depends on its noise, and the eight seeds of ``chirp`` are a small sample of it. A study with the perf driver, which no make target repeats, ran seeds 7 to 806 for 160 beats in both directions. A run above 16 symbols came up in 24.1 % of the 1,600 sweeps with the earlier reset value and in 16.3 % with the present one. A scratch copy of the model with a floating-point least-squares line fit over all measurements since the clear in place of the applied loop came up with one in 12.3 % of 800 sweeps (seeds 7 to 406). The fit is the best estimate of a line of unknown frequency and rate from these measurements, so no choice of gains meets the limit from the first symbol. That needs a less noisy measurement in the first beats or a detector that tolerates a larger residual.

The run of 17 symbols on seed 13 downwards lies on lanes 30 to 46 of polarization 1, where 15 of the 17 symbols are on the middle ring, and the applied frequency is 4.5e-4 Rs from the channel's there. The run without the sweep on the same seed, with the same noise and about the same residual, decodes that beat without error, and the sweep upwards makes 3 errors there. The run comes from the detector's sub-point decisions on a long stretch of middle-ring symbols, which the carrier phase at that point tips one way or the other, and not from the tracker.

Burst build
-----------

The burst figures are measured on the model of the burst build, fed by the burst channel model (``dv/model/pcr_channel_burst.c``) with one beat on every clock. Each burst is the 256-symbol preamble and a payload, with its own carrier phase, and the laser phase restarts with every burst. Bursts are separated by guards of 192 symbols, the minimum, which carry noise of 3 LSB rms per component, and the run starts with 480 symbols of guard. The driver writes ``GATE_OPEN`` = 600, ``GATE_CLOSE`` = 400, ``GATE_HOLD`` = 47, ``PREAMBLE_TH`` = 100, ``SYNC_TH`` = 110, ``SYNC_TIMEOUT`` = 400, and ``PAYLOAD_LEN``, and leaves ``GAIN`` and ``APPLY_GAIN`` at the burst build's reset values. The reference loop then runs its gears from (2, 6) from the seed on. ``CTRL.RATE_SEED`` is set for ``burst_chirp`` only. Without it the applied loop runs its tracking pair (8, 17) from the seed, and with it the gears from (3, 7), which absorb the noise of the rate seed. L is 8.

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

The frequency seed of these bursts is the 64-symbol mean, and the applied loop holds the tracking pair from the seed, so the payload sees almost no acquisition loss. Both modulations meet the limit. The 16-QAM BER of the worse seed lies 11.6 % below it, and the two seeds differ by 0.9 %. Taking errors in events of three bits, one count of 4.2 M bits at 1.77e-3 has a relative standard deviation of about 2.0 %, so the margin is about six times the scatter expected of one count. With ``CTRL.RATE_SEED`` set the same bursts miss the limit (``acquisition_rate_seed``), which is why the bit resets clear.

``burst_capture`` sends 32 bursts of 4096 payload symbols at each static offset from -0.25 to +0.25 Rs in steps of 0.05 Rs, on seed 7 at ``SNR_ref`` + 1 dB. An offset passes when its BER is at most twice the BER at zero offset (5.331e-4 for 16-QAM and 3.643e-4 for QPSK) and every burst delivers its payload. Every offset passes. The worst ratios are 1.13 for 16-QAM (-0.20 Rs) and 1.11 for QPSK (+0.05 Rs).

``burst_chirp`` sends one burst of 1,048,575 payload symbols, the largest ``PAYLOAD_LEN``, per seed (7 to 10) and direction, with the sweep of 80 GHz/µs from the first preamble symbol, 100 kHz linewidth and ``SNR_ref`` + 1 dB. The table gives the longest run of symbol errors, the payload symbol that ``burst_chirp`` prints for it, and the BER of the whole payload and of its first 1024 symbols.

.. list-table::
   :header-rows: 1

   * - modulation
     - seed
     - sweep
     - longest run
     - at payload symbol
     - BER
     - BER of payload symbols 0 to 1023
   * - 16-QAM
     - 7
     - up
     - 10
     - 252,719
     - 5.13e-04
     - 4.15e-03
   * - 16-QAM
     - 7
     - down
     - 10
     - 67,620
     - 5.49e-04
     - 4.88e-04
   * - 16-QAM
     - 8
     - up
     - 10
     - 870,321
     - 5.12e-04
     - 1.71e-03
   * - 16-QAM
     - 8
     - down
     - 8
     - 285,101
     - 5.39e-04
     - 1.22e-03
   * - 16-QAM
     - 9
     - up
     - 10
     - 3,012
     - 5.66e-04
     - 4.88e-04
   * - 16-QAM
     - 9
     - down
     - 15
     - 3,011
     - 5.49e-04
     - 2.44e-04
   * - 16-QAM
     - 10
     - up
     - 5
     - 231,024
     - 5.26e-04
     - 1.22e-03
   * - 16-QAM
     - 10
     - down
     - 10
     - 719,742
     - 5.11e-04
     - 7.32e-04
   * - QPSK
     - 7
     - up
     - 2
     - 86
     - 3.49e-04
     - 1.95e-03
   * - QPSK
     - 7
     - down
     - 2
     - 2,197
     - 3.66e-04
     - 0
   * - QPSK
     - 8
     - up
     - 4
     - 617,934
     - 3.47e-04
     - 0
   * - QPSK
     - 8
     - down
     - 2
     - 447
     - 3.50e-04
     - 1.95e-03
   * - QPSK
     - 9
     - up
     - 2
     - 1,229
     - 3.63e-04
     - 0
   * - QPSK
     - 9
     - down
     - 3
     - 286,334
     - 3.63e-04
     - 2.44e-04
   * - QPSK
     - 10
     - up
     - 3
     - 842,118
     - 3.51e-04
     - 4.88e-04
   * - QPSK
     - 10
     - down
     - 3
     - 345,990
     - 3.69e-04
     - 3.42e-03

No burst loses the carrier. The longest runs are 15 symbols for 16-QAM (seed 9 downwards, at payload symbol 3,011) and 4 for QPSK, and the payload BER lies between 5.1e-4 and 5.7e-4 for 16-QAM and between 3.5e-4 and 3.7e-4 for QPSK. The rate seed is the quadratic fit over the 96 part-A symbols after the gate opening, and the reference loop runs its gears from the seed (capture analysis). Both are needed: on the same model with the reference loop in its tracking pair (7, 15) from the seed, a run that no make target repeats lost the carrier in 2 of 8 QPSK bursts whose rate seeds erred by 2 to 3 standard deviations. With the two half-window means that the fit replaces and the same ungeared reference loop, the previous run of this target lost it in 3 of 8 16-QAM and 7 of 8 QPSK bursts.

Design review case
------------------

For 16-QAM at L = 8 the continuous data path is held to the burst payload limit of 2e-3 at ``SNR_ref``, before any burst acquisition loss. ``review`` measures this case with the tracker running at zero offset and gives 1.785e-3, which meets the limit by 10.8 %. The loss budget gives its parts. The four-pass look-ahead costs 8 % in BER against the decision-directed serial detector, and the tracker adds 4.0 %. The burst build has more margin (``acquisition``), because its tracking pair applies from the seed.

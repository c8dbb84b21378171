Performance
===========

The figures in this chapter are measured on the bit-exact reference model of the continuous build, which the top-level testbench compares with the RTL bit for bit. A C driver (``dv/perf/pcr_perf.c``) feeds the model with beats from the C channel model, one beat per clock, and compares every decoded nibble with the nibble that was sent. The floating-point models of the serial algorithm and of the known-carrier chain, and the BER theory of differentially decoded Cartesian decisions, are in ``dv/perf/pcr_float.py``. ``dv/perf/pcr_targets.py`` runs the points of each figure, prints the figure and exits with a non-zero status when a target is missed or a run cannot complete.

Measurement
-----------

The channel adds white Gaussian noise at the stated Es/N0 per symbol, a static offset, a linear sweep and Wiener phase noise. Both polarizations share the offset and the laser phase. The amplitude is 100 input LSB per constellation unit for 16-QAM and 250 for QPSK, so the outer 16-QAM points lie at 424 LSB. The driver writes ``GAIN`` with its reset value, ``INIT_OFFSET`` and ``CTRL``, and then sends one beat on every clock. L is 8 unless a table says otherwise.

A bit error is a differing bit of a compared nibble. Symbol 0 of the run is never compared, because it has no predecessor. The BER is counted from beat 128 on, which skips 6144 symbols per polarization (twice the acquisition gear of 64 beats). A run of symbol errors is counted on one polarization in symbol order, from beat 1 on, and a symbol is in error when any of its bits is.

The Es/N0 at BER 1e-3 is found by steps of 1 dB from a starting point until BER 1e-3 is bracketed, then two halvings of the bracket, and log-linear interpolation between the nearest points on either side. Every point of the bit-exact model counts about 3.1 million bits (8192 beats of 16-QAM or 16384 beats of QPSK). Every point of the serial model counts about one million bits (2^18 symbols of 16-QAM or 2^19 of QPSK). All runs use fixed seeds, so a target prints the same figures on every run.

``SNR_ref`` is the Es/N0 at which the known-carrier chain gives BER 1e-3. The theory gives 16.97 dB for 16-QAM and 10.345 dB for QPSK, and ``make theory`` checks the theory against a Monte Carlo run of the floating-point chain and against the known-carrier decisions of the C channel model, which include the 10 bit quantization.

Results
-------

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
     - 16.97 dB, C channel 1.009e-3 at that Es/N0
     - ``theory``
     - 3.1 M
     - met
   * - reference Es/N0, QPSK
     - 10.35 dB
     - 10.345 dB, C channel 0.987e-3 at that Es/N0
     - ``theory``
     - 3.1 M
     - met
   * - tracker penalty at BER 1e-3, 16-QAM
     - 0.5 dB
     - worst 0.05 dB (L = 8)
     - ``penalty``
     - 3.1 M per point
     - met
   * - tracker penalty at BER 1e-3, QPSK
     - 0.5 dB
     - worst 0.00 dB
     - ``penalty``
     - 3.1 M per point
     - met
   * - static offset capture within ±0.12 Rs of ``INIT_OFFSET``, 16-QAM
     - 2 times the zero-offset BER
     - worst 1.41 times (-0.12 Rs)
     - ``capture``
     - 3.1 M per offset
     - met
   * - static offset capture within ±0.12 Rs of ``INIT_OFFSET``, QPSK
     - 2 times the zero-offset BER
     - worst 1.04 times (+0.18 Rs about 0.3 Rs)
     - ``capture``
     - 3.1 M per offset
     - met
   * - 80 GHz/µs sweep, 16-QAM
     - no run above 16 symbols
     - longest run 19 symbols, BER up to 7.6e-3
     - ``chirp``
     - 8.4 M per run
     - missed by 3
   * - 80 GHz/µs sweep, QPSK
     - no run above 16 symbols
     - longest run 5 symbols, BER up to 6.0e-4
     - ``chirp``
     - 4.2 M per run
     - met
   * - 16-QAM, L = 8, tracking, zero offset, at ``SNR_ref``
     - 2e-3 (burst payload target)
     - 1.24e-2
     - ``review``
     - 3.1 M
     - missed by 6.2 times

``make perf`` runs all six. On the shared build machine ``theory`` takes 4 s, ``penalty`` 34 s, ``capture`` 33 s, ``chirp`` 30 s, ``lookahead`` 71 s and ``review`` 1 s.

Tracker penalty
---------------

The penalty compares the block with the tracker running against the same block with ``CTRL.BYPASS`` set, both at zero offset and carrier phase 0, for every L.

.. list-table::
   :header-rows: 1

   * - modulation
     - L
     - Es/N0 at 1e-3, bypassed
     - Es/N0 at 1e-3, tracking
     - penalty
   * - 16-QAM
     - 1
     - 23.86 dB
     - 23.88 dB
     - 0.02 dB
   * - 16-QAM
     - 2
     - 23.05 dB
     - 23.05 dB
     - 0.00 dB
   * - 16-QAM
     - 4
     - 21.77 dB
     - 21.81 dB
     - 0.04 dB
   * - 16-QAM
     - 8
     - 19.97 dB
     - 20.02 dB
     - 0.05 dB
   * - QPSK
     - 1
     - 12.19 dB
     - 12.19 dB
     - 0.00 dB
   * - QPSK
     - 2
     - 11.93 dB
     - 11.93 dB
     - 0.00 dB
   * - QPSK
     - 4
     - 11.25 dB
     - 11.25 dB
     - 0.00 dB
   * - QPSK
     - 8
     - 10.89 dB
     - 10.89 dB
     - 0.00 dB

The make target uses seed 7. Runs of the same points with seeds 8, 9 and 10 give a 16-QAM penalty at L = 8 of 0.09, 0.09 and 0.10 dB and a QPSK penalty within 0.01 dB of zero, and move the thresholds by up to 0.07 dB, which is the accuracy of these figures.

Capture
-------

The continuous build captures blindly within ±Rs/8 of ``INIT_OFFSET`` (see the capture analysis), so the sweep covers -0.12 to +0.12 Rs in steps of 0.02 Rs about ``INIT_OFFSET`` = 0 and about ``INIT_OFFSET`` = 0.3 Rs, at ``SNR_ref`` + 1 dB (17.97 dB and 11.34 dB). An offset passes when its BER is at most twice the BER at zero offset with ``INIT_OFFSET`` = 0 (5.82e-3 for 16-QAM and 5.17e-4 for QPSK) and the final ``W_EST`` lies within 0.01 Rs of the offset. Every one of the 26 offsets passes in both modulations. Outside the blind range the tracker locks to the alias 0.25 Rs away, as the capture analysis predicts: with QPSK at 11.34 dB, offsets of +0.14 and +0.2 Rs about ``INIT_OFFSET`` = 0 end with ``W_EST`` at -0.110 and -0.050 Rs and a BER of 0.5. The ±0.25 Rs capture of the requirements needs the preamble seed of the burst build and is not measured here.

Chirp
-----

The sweep of 80 GHz/µs (9.65e-5 Rs per symbol) starts at symbol 0 with zero offset and ``INIT_OFFSET`` = 0, so the tracker learns the rate from the first beat. It runs upwards and downwards. The laser linewidth is 100 kHz and Es/N0 is ``SNR_ref`` + 1 dB. Every seed runs 2^20 symbols per polarization from beat 1 in each direction, and once more without the sweep to show the error runs that noise alone causes. The table gives the longest run of symbol errors and the BER from beat 1 on.

.. list-table::
   :header-rows: 1

   * - modulation
     - seed
     - longest run, no sweep
     - longest run, up
     - longest run, down
     - BER, no sweep
     - BER, up
     - BER, down
   * - 16-QAM
     - 7
     - 15
     - 16
     - 17
     - 6.23e-3
     - 7.55e-3
     - 7.29e-3
   * - 16-QAM
     - 8
     - 15
     - 17
     - 13
     - 6.57e-3
     - 7.49e-3
     - 7.57e-3
   * - 16-QAM
     - 9
     - 13
     - 16
     - 17
     - 6.21e-3
     - 7.39e-3
     - 7.46e-3
   * - 16-QAM
     - 10
     - 13
     - 14
     - 19
     - 6.16e-3
     - 7.35e-3
     - 7.58e-3
   * - QPSK
     - 7
     - 3
     - 4
     - 5
     - 5.55e-4
     - 5.68e-4
     - 5.62e-4
   * - QPSK
     - 8
     - 3
     - 4
     - 4
     - 5.03e-4
     - 5.98e-4
     - 5.95e-4
   * - QPSK
     - 9
     - 2
     - 2
     - 2
     - 5.41e-4
     - 6.04e-4
     - 5.59e-4
   * - QPSK
     - 10
     - 3
     - 4
     - 4
     - 5.23e-4
     - 5.83e-4
     - 5.93e-4

The tracker stays locked in every run, and the final ``W_EST`` is within 0.0035 Rs of the swept frequency. The 16-QAM target is missed in four of the eight swept runs, by up to three symbols. Runs of 13 to 15 symbols occur without the sweep, so the long runs come mainly from error propagation in the detector at this Es/N0, where its BER is more than twenty times that of known-carrier decisions (see the look-ahead penalty below). The sweep adds up to four symbols to the longest run and about 20 % to the BER. The ramp holds ``w`` over the 48 lanes of a beat while the sweep moves the frequency by 0.0046 Rs within the beat, which bows the residual phase by about 10 degrees between the ends and the middle of a beat.

Look-ahead penalty
------------------

The block look-ahead detector is the bit-exact model with the tracker bypassed at zero offset. The serial detector is the floating-point serial MSDD, with the ideal Cartesian ring rule and final decisions in every reference, behind the same bypassed tracker. Long serial runs use a scalar form of the serial detector, which ``make lookahead`` first checks to give the same decisions as the vectorized form on 4800 symbols for every L and modulation. The specification states no limit for this penalty.

.. list-table::
   :header-rows: 1

   * - modulation
     - L
     - serial, Es/N0 at 1e-3
     - block, Es/N0 at 1e-3
     - penalty
   * - 16-QAM
     - 1
     - 24.22 dB
     - 23.86 dB
     - -0.36 dB
   * - 16-QAM
     - 2
     - 21.51 dB
     - 23.05 dB
     - 1.54 dB
   * - 16-QAM
     - 4
     - 18.62 dB
     - 21.77 dB
     - 3.15 dB
   * - 16-QAM
     - 8
     - 17.59 dB
     - 19.97 dB
     - 2.38 dB
   * - QPSK
     - 1
     - 12.23 dB
     - 12.19 dB
     - -0.04 dB
   * - QPSK
     - 2
     - 11.92 dB
     - 11.93 dB
     - 0.01 dB
   * - QPSK
     - 4
     - 11.28 dB
     - 11.25 dB
     - -0.03 dB
   * - QPSK
     - 8
     - 10.90 dB
     - 10.89 dB
     - -0.01 dB

For QPSK the two detectors agree within the accuracy of the measurement, because QPSK has no sub-point decision. For 16-QAM the block detector loses 1.5 to 3.2 dB from L = 2 on. At 20 dB and L = 8 the serial detector has a BER below 1e-5 and the block detector 9.7e-4, and 57 % of the block detector's bit errors are quadrant bits. These point to pass 1, which decides the middle-ring sub-point of each symbol against a reference formed from raw phases. A wrong sub-point offset moves the pass-2 reference of the next L symbols by up to 152 LSB times the symbol's share of the weights, which turns into quadrant errors. At L = 1 the block detector is 0.36 dB better than the serial one, and the cause has not been analysed.

Design review case
------------------

With 16-QAM, L = 8, tracking and zero offset, the continuous build has a BER of 1.24e-2 at ``SNR_ref`` (16.97 dB), where the known-carrier decisions of the same channel give 1.01e-3. The burst payload target of 2e-3 at ``SNR_ref`` is therefore missed by the continuous data path by a factor of 6.2, before any burst acquisition loss. The tracker contributes 0.05 dB of this, and the block look-ahead 2.4 dB (previous section), so the weighted reference of the two-pass detector is what limits the figure.

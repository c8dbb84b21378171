Performance
===========

The figures in this chapter are measured on the bit-exact reference model of the continuous build, which the top-level testbench compares with the RTL bit for bit. A C driver (``dv/perf/pcr_perf.c``) feeds the model with beats from the C channel model, one beat per clock, and compares every decoded nibble with the nibble that was sent. The floating-point models of the serial algorithm and of the known-carrier chain, and the BER theory of differentially decoded Cartesian decisions, are in ``dv/perf/pcr_float.py``. ``dv/perf/pcr_targets.py`` runs the points of each figure, prints the figure and exits with a non-zero status when a target is missed or a run cannot complete.

Measurement
-----------

The channel adds white Gaussian noise at the stated Es/N0 per symbol, a static offset, a linear sweep and Wiener phase noise. Both polarizations share the offset and the laser phase. The amplitude is 100 input LSB per constellation unit for 16-QAM and 250 for QPSK, so the outer 16-QAM points lie at 424 LSB. The driver writes ``GAIN`` with its reset value (0x0040_B562), ``INIT_OFFSET`` and ``CTRL``, and then sends one beat on every clock. L is 8 unless a table says otherwise.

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
     - worst 0.38 dB (L = 8)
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
     - worst 1.71 times
     - ``capture``
     - 3.1 M per offset
     - met
   * - static offset capture within ±0.12 Rs of ``INIT_OFFSET``, QPSK
     - 2 times the zero-offset BER
     - worst 1.04 times
     - ``capture``
     - 3.1 M per offset
     - met
   * - 80 GHz/µs sweep, 16-QAM
     - no run above 16 symbols
     - longest run 19 symbols, four of eight sweeps above 16
     - ``chirp``
     - 8.4 M per run
     - missed by 3
   * - 80 GHz/µs sweep, QPSK
     - no run above 16 symbols
     - longest run 5 symbols
     - ``chirp``
     - 4.2 M per run
     - met
   * - 16-QAM, L = 8, tracking, zero offset, at ``SNR_ref``
     - 2e-3 (burst payload target)
     - 7.40e-3
     - ``review``
     - 3.1 M
     - missed by 3.7 times

``make perf`` runs all six targets, and ``make test`` runs the five with a stated limit. On the shared build machine ``theory`` takes 3 s, ``penalty`` 39 s, ``capture`` 32 s, ``chirp`` 27 s, ``lookahead`` 69 s and ``review`` 1 s.

Tracker penalty
---------------

The penalty compares the block with the tracker running against the same block with ``CTRL.BYPASS`` set, both at zero offset and carrier phase 0, for every L, on seed 7.

.. list-table::
   :header-rows: 1

   * - modulation
     - L
     - Es/N0 at 1e-3, bypassed
     - Es/N0 at 1e-3, tracking
     - penalty
   * - 16-QAM
     - 1
     - 22.71 dB
     - 22.71 dB
     - 0.00 dB
   * - 16-QAM
     - 2
     - 19.31 dB
     - 19.44 dB
     - 0.12 dB
   * - 16-QAM
     - 4
     - 18.33 dB
     - 18.58 dB
     - 0.25 dB
   * - 16-QAM
     - 8
     - 18.00 dB
     - 18.37 dB
     - 0.38 dB
   * - QPSK
     - 1
     - 12.19 dB
     - 12.19 dB
     - 0.00 dB
   * - QPSK
     - 2
     - 11.93 dB
     - 11.94 dB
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

Most of the 16-QAM penalty is frequency jitter of the tracking gain set, in which the rate term ``7 R`` of the extrapolated reference carries the noise of ``R`` seven times over.

Capture
-------

The continuous build captures blindly within ±Rs/8 of ``INIT_OFFSET`` (see the capture analysis), so the sweep covers -0.12 to +0.12 Rs in steps of 0.02 Rs about ``INIT_OFFSET`` = 0 and about ``INIT_OFFSET`` = 0.3 Rs, at ``SNR_ref`` + 1 dB (17.97 dB and 11.34 dB). An offset passes when its BER is at most twice the BER at zero offset with ``INIT_OFFSET`` = 0 (1.80e-3 for 16-QAM and 5.17e-4 for QPSK) and the final ``W_EST`` lies within 0.01 Rs of the offset. Every offset passes for both modulations. The worst 16-QAM ratio is 1.71 (-0.08 Rs), and the worst QPSK ratio is 1.04. With the earlier acquisition gains of 2^-1 and 2^-5 the tracker slipped at -0.12 Rs to an alias 0.5 Rs away, which is why the reset value of ``GAIN`` now uses 2^-2 and 2^-6. The ±0.25 Rs capture of the requirements needs the preamble seed of the burst build and is not measured here.

Chirp
-----

The sweep of 80 GHz/µs (9.65e-5 Rs per symbol) starts at symbol 0 with zero offset and ``INIT_OFFSET`` = 0, so the tracker learns the rate from the first beat. It runs upwards and downwards. The laser linewidth is 100 kHz and Es/N0 is ``SNR_ref`` + 1 dB. Every seed runs 2^20 symbols per polarization from beat 1 in each direction, and once more without the sweep to show the error runs that noise alone causes. The table gives the longest run of symbol errors from beat 1, with the longest run from beat 128 in parentheses.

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
     - 17 (17)
     - 17 (13)
     - 13 (13)
     - 3.65e-3
     - 2.98e-3
   * - 16-QAM
     - 8
     - 14 (12)
     - 17 (14)
     - 16 (12)
     - 3.58e-3
     - 3.34e-3
   * - 16-QAM
     - 9
     - 12 (12)
     - 14 (13)
     - 13 (13)
     - 3.29e-3
     - 3.52e-3
   * - 16-QAM
     - 10
     - 16 (16)
     - 19 (19)
     - 17 (15)
     - 3.61e-3
     - 3.19e-3

Every QPSK run stays at or below 5 symbols. The tracker stays locked in every run, and the final ``W_EST`` lies within 0.004 Rs of the swept frequency. The 16-QAM target is missed in four of the eight swept runs, by up to three symbols, and runs of 16 and 17 symbols occur without the sweep too, so they come from noise bursts of the detector at this Es/N0 rather than from the sweep. The sweep raises the 16-QAM BER from beat 128 from about 1.9e-3 to between 3.0e-3 and 3.7e-3. The ramp holds ``w`` over the 48 lanes of a beat while the sweep moves the frequency by 0.0046 Rs within the beat, which bows the residual phase between the ends and the middle of a beat, and this bow is the likely cause of that increase.

Look-ahead penalty
------------------

The block look-ahead detector is the bit-exact model with the tracker bypassed at zero offset. The serial detector is the floating-point serial MSDD, with the ideal Cartesian ring rule and final decisions in every reference, behind the same bypassed tracker. Its reference uses the L previous symbols. Long serial runs use a scalar form of the serial detector, which ``make lookahead`` first checks to give the same decisions as the vectorized form on 4800 symbols for every L and modulation. The specification states no limit for this penalty.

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
     - 22.71 dB
     - -1.51 dB
   * - 16-QAM
     - 2
     - 21.51 dB
     - 19.31 dB
     - -2.19 dB
   * - 16-QAM
     - 4
     - 18.62 dB
     - 18.33 dB
     - -0.29 dB
   * - 16-QAM
     - 8
     - 17.59 dB
     - 18.00 dB
     - 0.41 dB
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

For QPSK the two detectors agree within the accuracy of the measurement, because QPSK has no sub-point decision. For 16-QAM at L = 8 the block detector loses 0.41 dB. At L = 1, 2 and 4 it is better than the serial detector, because its pass 1 averages over a window of 16 symbols whatever L, while the serial reference has only L taps.

Design review case
------------------

With 16-QAM, L = 8, tracking and zero offset, the continuous build has a BER of 7.40e-3 at ``SNR_ref`` (16.97 dB), where the known-carrier decisions of the same channel give 1.01e-3. The burst payload target of 2e-3 at ``SNR_ref`` is therefore missed by the continuous data path by a factor of 3.7, before any burst acquisition loss. The serial algorithm itself reaches 1e-3 only at 17.59 dB and has a BER of 2.5e-3 at 17.0 dB, so differential detection with eight taps already misses 2e-3 at ``SNR_ref``. The block look-ahead adds 0.41 dB and the tracker 0.38 dB to that.

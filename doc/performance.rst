Performance
===========

The figures in this chapter are measured on the bit-exact reference model of the continuous build, and those of the burst section on the model of the burst build, which the top-level testbenches compare with the RTL bit for bit. A C driver (``dv/perf/pcr_perf.c``) feeds the model with beats from the C channel model, one beat per clock, and compares every decoded nibble with the nibble that was sent. The floating-point models of the serial algorithm and of the known-carrier chain, and the BER theory of differentially decoded Cartesian decisions, are in ``dv/perf/pcr_float.py``. ``dv/perf/pcr_targets.py`` runs the points of each figure, prints the figure and exits with a non-zero status when a target is missed or a run cannot complete.

Measurement
-----------

The channel adds white Gaussian noise at the stated Es/N0 per symbol, a static offset, a linear sweep and Wiener phase noise. Both polarizations share the offset and the laser phase. The amplitude is 100 input LSB per constellation unit for 16-QAM and 250 for QPSK, so the outer 16-QAM points lie at 424 LSB. The driver writes ``GAIN`` with its reset value (0x0040_F762), ``INIT_OFFSET`` and ``CTRL``, and then sends one beat on every clock. L is 8 unless a table says otherwise.

A bit error is a differing bit of a compared nibble. Symbol 0 of the run is never compared, because it has no predecessor. The BER is counted from beat 128 on, which skips 6144 symbols per polarization (the acquisition gear of 64 beats and the first narrower gear). A run of symbol errors is counted on one polarization in symbol order, from beat 1 on, and a symbol is in error when any of its bits is.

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
     - worst 0.09 dB (L = 8)
     - ``penalty``
     - 3.1 M per point
     - met
   * - tracker penalty at BER 1e-3, QPSK
     - 0.5 dB
     - worst 0.01 dB (L = 8)
     - ``penalty``
     - 3.1 M per point
     - met
   * - static offset capture within ±0.12 Rs of ``INIT_OFFSET``, 16-QAM
     - 2 times the zero-offset BER
     - worst 1.16 times
     - ``capture``
     - 3.1 M per offset
     - met
   * - static offset capture within ±0.12 Rs of ``INIT_OFFSET``, QPSK
     - 2 times the zero-offset BER
     - worst 1.07 times
     - ``capture``
     - 3.1 M per offset
     - met
   * - 80 GHz/µs sweep, 16-QAM
     - no run above 16 symbols
     - longest run 38 symbols, 14 of 16 sweeps above 16
     - ``chirp``
     - 8.4 M per run
     - missed by 22
   * - 80 GHz/µs sweep, QPSK
     - no run above 16 symbols
     - longest run 5 symbols
     - ``chirp``
     - 4.2 M per run
     - met
   * - 16-QAM, L = 8, tracking, zero offset, at ``SNR_ref``
     - 2e-3 (burst payload target)
     - 2.51e-3
     - ``review``
     - 3.1 M
     - missed by 1.3 times

   * - burst payload from symbol 0 at ``SNR_ref``, steps of ±0.2 Rs, 16-QAM
     - 2e-3
     - 2.10e-3 and 2.19e-3 (seeds 7 and 8)
     - ``acquisition``
     - 4.2 M per seed
     - missed by 10 %
   * - burst payload from symbol 0 at ``SNR_ref``, steps of ±0.2 Rs, QPSK
     - 2e-3
     - 1.58e-3 (both seeds)
     - ``acquisition``
     - 2.1 M per seed
     - met
   * - burst static offsets across ±0.25 Rs, 16-QAM
     - 2 times the zero-offset BER
     - worst 1.11 times
     - ``burst_capture``
     - 1.0 M per offset
     - met
   * - burst static offsets across ±0.25 Rs, QPSK
     - 2 times the zero-offset BER
     - worst 1.16 times
     - ``burst_capture``
     - 0.5 M per offset
     - met
   * - 80 GHz/µs sweep over a burst payload, 16-QAM
     - no run above 16 symbols
     - longest run 26 symbols with lock, tracker slipped in 3 of 8 bursts
     - ``burst_chirp``
     - 8.4 M per burst
     - missed
   * - 80 GHz/µs sweep over a burst payload, QPSK
     - no run above 16 symbols
     - tracker slipped in 7 of 8 bursts
     - ``burst_chirp``
     - 4.2 M per burst
     - missed

``make perf`` runs every target, and ``make test`` runs those with a stated limit. On the shared build machine ``penalty`` takes 109 s, ``capture`` 82 s, ``chirp`` 130 s, ``acquisition`` 8 s, ``burst_capture`` 11 s and ``burst_chirp`` 42 s, while ``theory``, ``lookahead`` and ``review`` took 3 s, 69 s and 1 s when last timed.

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
     - 22.70 dB
     - 22.70 dB
     - 0.00 dB
   * - 16-QAM
     - 2
     - 19.46 dB
     - 19.46 dB
     - 0.01 dB
   * - 16-QAM
     - 4
     - 17.98 dB
     - 18.03 dB
     - 0.05 dB
   * - 16-QAM
     - 8
     - 17.60 dB
     - 17.69 dB
     - 0.09 dB
   * - QPSK
     - 1
     - 12.19 dB
     - 12.19 dB
     - 0.00 dB
   * - QPSK
     - 2
     - 11.29 dB
     - 11.29 dB
     - 0.00 dB
   * - QPSK
     - 4
     - 10.86 dB
     - 10.87 dB
     - 0.00 dB
   * - QPSK
     - 8
     - 10.69 dB
     - 10.69 dB
     - 0.01 dB

The penalty is the frequency noise of the applied ``w``, which turns the MSDD reference. The gears bring the loop to the tracking pair of 2^-7 and 2^-15 by beat 1024, and the BER counted from beat 128 includes the gears from (4, 10) on. QPSK has no sub-point decision and pays almost nothing.

Capture
-------

The continuous build captures blindly within ±Rs/8 of ``INIT_OFFSET`` (see the capture analysis), so the sweep covers -0.12 to +0.12 Rs in steps of 0.02 Rs about ``INIT_OFFSET`` = 0 and about ``INIT_OFFSET`` = 0.3 Rs, at ``SNR_ref`` + 1 dB (17.97 dB and 11.34 dB). An offset passes when its BER is at most twice the BER at zero offset with ``INIT_OFFSET`` = 0 (6.60e-4 for 16-QAM and 3.72e-4 for QPSK) and the final ``W_EST`` lies within 0.01 Rs of the offset. Every offset passes for both modulations. The worst 16-QAM ratio is 1.16 (+0.12 Rs about 0.3 Rs), and the worst QPSK ratio is 1.07 (-0.04 Rs). The acquisition pair of the reset value of ``GAIN`` is 2^-2 and 2^-6, because a pair of 2^-1 and 2^-5 slipped at -0.12 Rs to an alias 0.5 Rs away. The ±0.25 Rs capture of the requirements needs the preamble seed of the burst build and is measured in the burst section.

Chirp
-----

The sweep of 80 GHz/µs (9.65e-5 Rs per symbol) starts at symbol 0 with zero offset and ``INIT_OFFSET`` = 0, so the tracker learns the rate from the first beat. It runs upwards and downwards on seeds 7 to 14. The laser linewidth is 100 kHz and Es/N0 is ``SNR_ref`` + 1 dB. Every seed runs 2^20 symbols per polarization from beat 1 in each direction, and once more without the sweep to show the error runs that the acquisition and the noise cause alone. The table gives the longest run of symbol errors from beat 1, with the longest run from beat 128 in parentheses.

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
     - 13 (9)
     - 28 (10)
     - 27 (11)
     - 6.90e-4
     - 6.35e-4
   * - 16-QAM
     - 8
     - 12 (9)
     - 21 (8)
     - 15 (14)
     - 6.50e-4
     - 6.70e-4
   * - 16-QAM
     - 9
     - 14 (10)
     - 24 (9)
     - 15 (7)
     - 6.52e-4
     - 6.50e-4
   * - 16-QAM
     - 10
     - 13 (11)
     - 21 (7)
     - 30 (15)
     - 6.25e-4
     - 6.92e-4
   * - 16-QAM
     - 11
     - 21 (13)
     - 21 (11)
     - 17 (7)
     - 6.73e-4
     - 6.59e-4
   * - 16-QAM
     - 12
     - 17 (11)
     - 21 (9)
     - 29 (14)
     - 6.41e-4
     - 6.69e-4
   * - 16-QAM
     - 13
     - 22 (11)
     - 18 (18)
     - 17 (17)
     - 8.47e-4
     - 7.41e-4
   * - 16-QAM
     - 14
     - 25 (11)
     - 21 (13)
     - 38 (11)
     - 6.61e-4
     - 6.27e-4

Every QPSK run stays at or below 5 symbols. The tracker stays locked in every run. The final ``W_EST`` differs from the channel frequency at the first symbol of the last beat by 0.0016 to 0.0030 Rs, of which 0.0023 Rs is the sweep between that symbol and the centre of the beat, where ``w`` applies. With the rate term in the ramp the 16-QAM BER from beat 128 lies between 6.3e-4 and 8.5e-4 with the sweep and between 6.4e-4 and 7.1e-4 without it.

The 16-QAM target is missed in 14 of the 16 swept runs. The ``chirp`` target also prints the beat in which each longest run ends. Every swept run above 16 symbols ends between beats 31 and 139, while the gears are still wide, except one of 17 symbols on seed 13 (down) in beat 10463, and runs of up to 25 symbols occur in the same beats without the sweep. The frequency noise of the acquisition pair, and the sweep that builds up during the eight beats before the first result reaches the reference (0.037 Rs), turn the MSDD reference beyond the phase margin of the middle ring. After the gears have narrowed, the runs are the detector's own.

Burst build
-----------

The burst figures are measured on the model of the burst build, fed by the burst channel model (``dv/model/pcr_channel_burst.c``) with one beat on every clock. Each burst is the 256-symbol preamble and a payload, with its own carrier phase, and the laser phase restarts with every burst. Bursts are separated by guards of 192 symbols, the minimum, which carry noise of 3 LSB rms per component, and the run starts with 480 symbols of guard. The driver writes ``GATE_OPEN`` = 600, ``GATE_CLOSE`` = 400, ``GATE_HOLD`` = 47, ``PREAMBLE_TH`` = 100, ``SYNC_TH`` = 110, ``SYNC_TIMEOUT`` = 400, ``PAYLOAD_LEN`` and ``GAIN`` = 0x0000_F762. This ``GAIN`` sets ``GEAR_LEN`` to 0, so the tracking pair applies from the seed on. The seed is already close to the offset, and the noise of the wider gears would otherwise reach the payload, which follows the seed within four beats. ``CTRL.RATE_SEED`` is set for ``burst_chirp`` only. L is 8.

Every payload symbol of both polarizations is compared from payload symbol 0 on, whatever its lane. A burst is found by the lane of its start marker. A burst that does not deliver its whole payload, or a payload symbol that belongs to no burst, fails the target whatever the BER. Runs of symbol errors are counted per polarization within each payload.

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
     - 2.10e-3
     - 2.07e-3
     - 4,194,304
   * - 16-QAM
     - 8
     - 2.19e-3
     - 2.19e-3
     - 4,194,304
   * - QPSK
     - 7
     - 1.58e-3
     - 1.59e-3
     - 2,097,152
   * - QPSK
     - 8
     - 1.58e-3
     - 1.63e-3
     - 2,097,152

Every burst delivers its payload. The BER of the first 1024 payload symbols equals that of the whole payload, so the tracker adds no acquisition loss after the seed. The 16-QAM figure lies below the 2.41e-3 that the continuous build reaches at the same Es/N0 after its acquisition (``review``), so the miss is that of the data path, not of the burst acquisition.

``burst_capture`` sends 32 bursts of 4096 payload symbols at each static offset from -0.25 to +0.25 Rs in steps of 0.05 Rs, on seed 7 at ``SNR_ref`` + 1 dB. An offset passes when its BER is at most twice the BER at zero offset (6.38e-4 for 16-QAM and 3.74e-4 for QPSK) and every burst delivers its payload. Every offset passes. The worst ratios are 1.11 for 16-QAM (-0.20 Rs) and 1.16 for QPSK (+0.05 Rs).

``burst_chirp`` sends one burst of 1,048,575 payload symbols, the largest ``PAYLOAD_LEN``, per seed (7 to 10) and direction, with the sweep of 80 GHz/µs from the first preamble symbol, 100 kHz linewidth and ``SNR_ref`` + 1 dB. The tracker starts from ``w_seed`` and ``r_seed``.

.. list-table::
   :header-rows: 1

   * - modulation
     - seed
     - longest run, up
     - longest run, down
     - BER, up
     - BER, down
   * - 16-QAM
     - 7
     - 26
     - 31
     - 8.84e-3
     - 8.41e-3
   * - 16-QAM
     - 8
     - 29
     - 25
     - 8.04e-3
     - 1.14e-2
   * - 16-QAM
     - 9
     - slipped
     - slipped
     - 2.89e-1
     - 4.64e-1
   * - 16-QAM
     - 10
     - 26
     - slipped
     - 7.83e-3
     - 3.03e-1
   * - QPSK
     - 7
     - slipped
     - slipped
     - 2.23e-1
     - 8.99e-1
   * - QPSK
     - 8
     - slipped
     - slipped
     - 9.00e-1
     - 5.05e-1
   * - QPSK
     - 9
     - slipped
     - 4
     - 2.62e-1
     - 1.96e-3
   * - QPSK
     - 10
     - slipped
     - slipped
     - 5.01e-1
     - 9.29e-1

A slipped run loses the carrier for thousands of symbols at a time. The tracking pair cannot absorb the error of ``r_seed``, which is estimated from the difference of two 32-symbol means of the preamble and scatters by a large part of the sweep rate, before the extrapolated reference reaches the alias limit of Rs/8. The wider gears of the reset value of ``GAIN`` would learn the rate within the burst, but their noise would then fall on the payload of every burst. The burst build therefore misses the sweep target with this setting.

Loss budget
-----------

The budget follows 16-QAM at L = 8 and zero offset from the bound of the reference structure to the built block. Each line adds one cause to the line above it. ``make genie`` prints the BER at ``SNR_ref`` (16.97 dB) of every line from the genie to the tracking block.

.. list-table::
   :header-rows: 1

   * - line
     - cause
     - Es/N0 at 1e-3
     - BER at ``SNR_ref``
     - make target
   * - known-carrier chain
     - Cartesian decisions with the carrier known, differentially decoded
     - 16.97 dB
     - 1.0e-3
     - ``theory``
   * - genie-aided serial
     - reference from the true symbols k-1 .. k-8, each weighted by its power
     - 17.18 dB
     - 1.27e-3
     - ``genie``
   * - decision-directed serial
     - decided sub-points in the reference and the quadrant step taken against the decided predecessor
     - 17.39 dB
     - 1.59e-3
     - ``lookahead``, ``genie``
   * - block look-ahead, tracker bypassed
     - three passes in place of chained decisions, the tap rules of the specification, 10 bit phase, binned ring rule and an envelope estimated from the data
     - 17.65 dB
     - 2.15e-3
     - ``lookahead``, ``genie``
   * - RTL tracking at zero offset
     - frequency jitter of the tracker
     - 17.73 dB
     - 2.51e-3
     - ``penalty``, ``review``
   * - burst build after the preamble
     - acquisition of each burst
     - not measured
     - see the results table
     - ``acquisition``

The genie takes the quadrant step of symbol ``k`` against the true quadrant of symbol ``k-1``, while every decision-directed detector takes it against a decision, which doubles the quadrant errors as in the known-carrier chain. For QPSK, which has no sub-point to decide, this is the whole gap between the genie (7.5e-4 at ``SNR_ref``) and the serial detector (1.57e-3).

Look-ahead penalty
------------------

The block look-ahead detector is the bit-exact model with the tracker bypassed at zero offset. The serial detector is the floating-point form of the algorithm in which final decisions chain from symbol to symbol, behind the same bypassed tracker. It uses the ideal Cartesian ring rule and the weights 1, 5 and 9, moves the estimate of each symbol from that of the previous symbol by the weighted mean of the folded decided phases of the L previous symbols, and takes the quadrant from the previous symbol. It has no window wider than L and none of the tap rules of the block. Long serial runs use a scalar form of the serial detector, which ``make lookahead`` first checks to give the same decisions as the vectorized form on 4800 symbols for every L and modulation. The specification states no limit for this penalty.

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
     - 22.62 dB
     - -1.60 dB
   * - 16-QAM
     - 2
     - 21.52 dB
     - 19.29 dB
     - -2.23 dB
   * - 16-QAM
     - 4
     - 18.52 dB
     - 18.00 dB
     - -0.52 dB
   * - 16-QAM
     - 8
     - 17.39 dB
     - 17.65 dB
     - 0.26 dB
   * - QPSK
     - 1
     - 12.23 dB
     - 12.19 dB
     - -0.04 dB
   * - QPSK
     - 2
     - 11.55 dB
     - 11.29 dB
     - -0.27 dB
   * - QPSK
     - 4
     - 11.01 dB
     - 10.86 dB
     - -0.14 dB
   * - QPSK
     - 8
     - 10.69 dB
     - 10.69 dB
     - -0.01 dB

For 16-QAM at L = 8 the block detector loses 0.26 dB against the serial one, where the previous two-pass block lost 0.41 dB against a serial detector that was itself 0.20 dB worse. Part of the loss is the tap limit of 64 LSB, which raises the bypassed BER at ``SNR_ref`` from 2.00e-3 to 2.16e-3 in the table below and which the block keeps for its error runs. At L = 1, 2 and 4 the block detector is better than the serial one, because its passes 1 and 2 average over 16 and 8 symbols whatever L, while the serial reference has only L taps. For QPSK the two agree at L = 8.

Detector variants
~~~~~~~~~~~~~~~~~

The variants below were measured with the perf driver on modified copies of the bit-exact model, which are not kept in the repository. The row marked as specified is the model of the specification. The BER is the mean over seeds 7, 8 and 9 (9.3 M bits) for 16-QAM, L = 8, tracker bypassed, at ``SNR_ref``. The runs are the longest over seeds 7 to 10 with the sweep off, up and down (12 runs of 2^20 symbols at ``SNR_ref`` + 1 dB, 100 kHz linewidth, tracker on), counted from beat 1 and from beat 128.

.. list-table::
   :header-rows: 1

   * - variant
     - BER
     - longest run from beat 1
     - from beat 128
   * - previous two-pass block
     - 3.32e-3
     - 17
     - 14
   * - two passes, weights 1, 5 and 9, taps folded about the lane's own estimate
     - 2.58e-3
     - 29
     - 26
   * - three passes, quadrant from the final decision of the predecessor
     - 2.06e-3
     - 40
     - 24
   * - three passes, quadrant from the pass-2 decision
     - 2.14e-3
     - 32
     - 18
   * - as above, pass-2 window of 16 symbols
     - 1.84e-3
     - 36
     - 32
   * - four passes, windows of 16 symbols
     - 1.72e-3
     - 40
     - 28
   * - three passes, taps folded about the nearest tap
     - 2.60e-3
     - 24
     - 12
   * - three passes, outer base in pass 1
     - 2.02e-3
     - 39
     - 16
   * - as above, taps contradicting their class left out
     - 2.00e-3
     - 28
     - 15
   * - as above, middle taps within 16 LSB of the diagonal left out
     - 2.00e-3
     - 30
     - 15
   * - as above, taps re-decided against the lane's estimate
     - 2.85e-3
     - 17
     - 17
   * - as above, estimate clamped to 24 LSB of pass 1
     - 2.28e-3
     - 24
     - 16
   * - as above, residual slope from pass 2 with a dead zone of 2 LSB per symbol
     - 2.18e-3
     - 23
     - 15
   * - as above, taps beyond 48 LSB left out
     - 2.40e-3
     - 16
     - 16
   * - as above, taps beyond 64 LSB left out (specified)
     - 2.16e-3
     - 16
     - 15
   * - as above, taps beyond 80 LSB left out
     - 2.05e-3
     - 20
     - 16
   * - as above, taps beyond 64 LSB left out in pass 3 only
     - 2.05e-3
     - 30
     - 16
   * - specified, with four passes
     - 2.10e-3
     - 18
     - 15
   * - specified, with a pass-2 window of 16 symbols
     - 1.94e-3
     - 20
     - 14
   * - serial chaining in the bit-exact model, not buildable
     - 1.76e-3
     - 32
     - 32

The pass-2 window of 16 symbols would need total weights up to 144, beyond the ``recip`` table, which is why it was not kept.

The long error runs come from the residual frequency, not from a single wrong tap. They fall into the tracker's acquisition, mostly within the first 3000 symbols, where the residual reaches 0.005 to 0.01 Rs (5 to 10 phase LSB per symbol) and every reference over past symbols lags by several times that slope. A decision-directed pass then follows its own errors. An outer symbol seen 17° off is decided as a middle one, and its false sub-point pulls the estimate further the same way, so the estimate stays behind for tens of symbols. The previous block was less exposed because every tap of its output came from pass 1, which uses no decision. Leaving out the taps that contradict their magnitude class and the taps more than 64 LSB from the estimate of the pass before bounds that feedback, and the specified detector keeps these 12 runs at 16 symbols or below. Over the seeds 7 to 14 of ``chirp`` it still makes runs of 17 to 20 symbols in the acquisition of three sweeps (seeds 12 and 14), and none above 15 symbols from beat 128 on.

Design review case
------------------

With 16-QAM, L = 8, tracking and zero offset, the continuous build has a BER of 2.51e-3 at ``SNR_ref`` (16.97 dB), where the known-carrier decisions of the same channel give 1.01e-3 (``review``). The burst payload target of 2e-3 at ``SNR_ref`` is missed by the continuous data path by a factor of 1.3, before any burst acquisition loss. The loss budget above gives its parts. The serial decision-directed detector already has 1.59e-3 at ``SNR_ref``, the block look-ahead raises it to 2.15e-3 and the tracker to 2.51e-3. The previous two-pass block had 7.40e-3 at the same point with the tracker of that time.

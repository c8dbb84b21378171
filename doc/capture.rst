Capture analysis
================

This chapter derives the frequency range that the tracker pulls in without help, the poles of both loops in every gear, the legal gain settings, the lag of the fold reference and the bias that the fold draws from it, and the transient of the applied frequency on a sweep. It is an analysis of the equations in the algorithm chapter. The loop figures come from the recursions themselves, evaluated numerically with ``sweep_transient`` of the floating-point model (``dv/perf/pcr_float.py``). The fold bias comes from ``fold_bias`` of the same model, a Monte Carlo run of 3,000 beats per point at SNR_ref + 1 dB without phase noise. None of these figures comes from the bit-exact model. The measured capture, chirp and penalty figures are in the performance chapter.

Blind pull-in
-------------

The detector folds every phase step modulo π/2 before it is averaged. A received sequence with offset ``f`` and one with offset ``f + Rs/4`` differ by π/2 per symbol, which is a quadrant step of the data, and the differential code makes every quadrant sequence legal. For any four-fold symmetric constellation the two sequences cannot be told apart, and no blind detector can resolve an offset beyond ±Rs/8 of its reference. The fold reference ``REF(n)`` sets that centre, so the continuous build captures offsets within ±Rs/8 of ``INIT_OFFSET``. Noise narrows this range, because a phase step whose error crosses ±π/4 folds to the wrong side and pulls the mean towards the alias. The second fold about the beat's own mean returns most of these steps, but it cannot tell which side a step belongs to once the first mean has itself moved halfway to the alias, so the usable blind range stays somewhat smaller than ±Rs/8. Once locked, ``w`` follows the offset anywhere and wraps through ±Rs/2 with the 28 bit state.

The burst build seeds both loops from the preamble with an estimate that is unambiguous over ±Rs/2, which gives the ±0.25 Rs capture of the requirements.

Loops and poles
---------------

With a measurement ``y(n) = REF(n) + eps(n)`` of the absolute frequency, ``a = 2^-kw`` and ``b = 2^-kr``, each loop of the algorithm chapter is::

    W(n) = W(n-1) + R(n-1) + a (y(n) - W(n-1))
    R(n) = R(n-1) + b (y(n) - W(n-1))

``W(n-1)`` is the prediction of the frequency of beat ``n``. The applied frequency ``F(n) = W2(n-1) + a (y(n) - W2(n-1))`` is the applied loop's estimate after it has taken the measurement of beat ``n``, which equals ``W2(n) - R2(n-1)``. The characteristic polynomial of either loop is::

    z^2 - (2 - a) z + (1 - a + b)

The loop is of type 2, so a linear sweep leaves no steady-state error once ``R`` has learned the rate. Its damping is ``a / (2 sqrt(b))``. When ``b = a^2 / 4`` the two poles meet at ``1 - a/2`` and the loop is critically damped. The time constant is ``-1 / ln |z|`` of the slower pole, in beats.

.. list-table::
   :header-rows: 1

   * - kw
     - kr
     - poles
     - time constant
     - damping
     - used in (reset gains)
   * - 1
     - 3
     - 0.75 ± 0.25 j
     - 4.3 beats
     - 0.71
     - applied loop, continuous gear 0
   * - 1
     - 4
     - 0.75 (double)
     - 3.5 beats
     - 1.00
     -
   * - 2
     - 5
     - 0.875 ± 0.125 j
     - 8.1 beats
     - 0.71
     -
   * - 2
     - 6
     - 0.875 (double)
     - 7.5 beats
     - 1.00
     - reference loop, continuous gear 0
   * - 3
     - 7
     - 0.9375 ± 0.0625 j
     - 16.0 beats
     - 0.71
     - applied loop, burst gear 0 with a rate seed
   * - 3
     - 8
     - 0.9375 (double)
     - 15.5 beats
     - 1.00
     -
   * - 4
     - 9
     - 0.96875 ± 0.03125 j
     - 32.0 beats
     - 0.71
     -
   * - 4
     - 10
     - 0.96875 (double)
     - 31.5 beats
     - 1.00
     -
   * - 5
     - 11
     - 0.984375 ± 0.015625 j
     - 64.0 beats
     - 0.71
     -
   * - 5
     - 12
     - 0.984375 (double)
     - 63.5 beats
     - 1.00
     -
   * - 6
     - 13
     - 0.9921875 ± 0.0078125 j
     - 128 beats
     - 0.71
     -
   * - 6
     - 14
     - 0.9921875 (double)
     - 127.5 beats
     - 1.00
     -
   * - 7
     - 15
     - 0.99609 ± 0.00391 j
     - 256 beats
     - 0.71
     - reference loop, tracking
   * - 7
     - 16
     - 0.99609 (double)
     - 255.5 beats
     - 1.00
     -
   * - 8
     - 17
     - 0.99805 ± 0.00195 j
     - 512 beats
     - 0.71
     - applied loop, burst tracking
   * - 8
     - 18
     - 0.998047 (double)
     - 511.5 beats
     - 1.00
     -
   * - 9
     - 19
     - 0.99902 ± 0.00098 j
     - 1024 beats
     - 0.71
     - applied loop, continuous tracking

Every gear adds one to ``kw`` and two to ``kr``, so the gears between the acquisition and the tracking pair keep the damping of the acquisition pair. The gears of the applied loop, (1, 3) to (9, 19) in the continuous build and (3, 7) to (7, 15) in the burst build, keep a damping of 0.71.

The standard deviation of ``F`` per unit of white measurement noise is 0.61 for (1, 3), 0.42 for (2, 5), 0.30 for (3, 7), 0.077 for (7, 15), 0.054 for (8, 17) and 0.038 for (9, 19). The applied loop's tracking pairs thus carry 0.71 (burst) and 0.50 (continuous) times the frequency noise of (7, 15), and they need the fifth bit of ``APPLY_GAIN.TRK_KR``. The continuous gears reach (9, 19) at beat 2048. The burst build keeps (8, 17), because a seed's frequency error decays with the time constant of the tracking pair, 512 beats against 1024.

Legal gain settings
-------------------

The stability conditions are ``b > 0``, ``1 - a + b < 1`` and ``4 - 2a + b > 0``. With ``a`` at most 1 only the second one binds, and a loop is stable exactly when ``b < a``, which is ``kr > kw``. With ``kr = kw`` the poles lie on the unit circle and the loop rings without decay, and with ``kr < kw`` it diverges.

The gear rule takes ``kw`` from ``ACQ_KW`` towards ``TRK_KW`` and ``kr`` from ``ACQ_KR`` towards ``TRK_KR``, and ``kr`` never rises more slowly than ``kw``. Every gear of a loop therefore has ``kr > kw`` when both of these hold for its register (``GAIN`` or ``APPLY_GAIN``):

* ``ACQ_KR > ACQ_KW``
* ``TRK_KR > TRK_KW``

Any values of the fields that meet these conditions are legal, and ``GEAR_LEN`` may take any value. A setting that breaks either condition would make a loop marginal or unstable in at least one gear, so the register refuses it (interface chapter, APB4 access). A gear schedule must also hand a settled loop to the next gear. The reference loop's acquisition gear holds for 64 beats, about eight time constants of (2, 6). Near the edge of the blind range the applied loop takes measurements that alias while the reference still lies about 0.12 Rs away, for the first 13 beats, and that the fold biases while the reference pulls in. Its acquisition gear learns a false rate from them, and a gear that narrows before the pull-in has ended carries that rate for hundreds of beats. The applied acquisition gear therefore lasts until the pull-in is over. With (1, 3) and ``GEAR_LEN`` 10, ``capture`` failed for 16-QAM at -0.12 Rs about 0 and at +0.12 Rs about 0.3 (ratios 8.0 and 2.1), and 16 is the reset value.

The normalization ``recip`` approximates ``1/N`` within about 6 %, so the measurement is ``g f + (1 - g) REF`` with ``g`` between 0.94 and 1.07, and the stale reference leaks in with a weight of at most 0.07. The conditions above still hold with this leak. On a linear sweep the extrapolated reference equals the true frequency in the steady state, so the leak leaves no steady-state error.

Fold reference latency and bias
-------------------------------

The reference applied to beat ``n`` is ``REF(n) = W(n-13) + 12 R(n-13)`` of the reference loop. It is formed from a state that is 13 beats old and extrapolated over that lag by the rate, and it is exact on a linear sweep once ``R`` equals the sweep rate. The reference loop runs slow gains because a loop that reacts within the 13 beats of its own feedback latency rings through it. In runs of 400 beats of the floating-point ``tracker`` at SNR_ref + 1 dB with six noise seeds, a single loop with the gains (1, 4) from beat 0 in the fold path locked to a static offset 0.12 Rs from ``INIT_OFFSET`` in 1 or 2 of 6 runs of either modulation, where the reference loop with (2, 6) and ``GEAR_LEN`` 64 locked in 5 of 6 (16-QAM) and 6 of 6 (QPSK).

A sweep of 80 GHz/µs at 28.8 GBd moves the frequency by 0.00463 Rs per beat. For the 13 beats after a clear the reference holds ``W0``, and the reference loop then learns the rate. With an exact measurement, the continuous gains and a sweep that starts at symbol 0 from ``W0 = R0 = 0``, the lag ``|y(n) - REF(n)|`` peaks at 0.064 Rs in beat 15 and then decays to zero.

A fold about a lagging reference pulls every measurement towards it long before the Rs/8 alias, because noise carries a growing share of the steps across ±π/4. The second fold about the beat's first mean returns most of them. The mean error of a beat's measurement at SNR_ref + 1 dB is:

.. list-table::
   :header-rows: 1

   * - lag of REF
     - 16-QAM, one fold
     - 16-QAM, two folds
     - QPSK, one fold
     - QPSK, two folds
   * - 0.037 Rs
     - -0.0036 Rs
     - -0.0012 Rs
     - -0.0057 Rs
     - -0.0009 Rs
   * - 0.064 Rs
     - -0.0128 Rs
     - -0.0030 Rs
     - -0.0205 Rs
     - -0.0031 Rs
   * - 0.080 Rs
     - -0.0231 Rs
     - -0.0062 Rs
     - -0.0378 Rs
     - -0.0077 Rs
   * - 0.100 Rs
     - -0.0463 Rs
     - -0.0154 Rs
     - -0.0708 Rs
     - -0.0308 Rs

The sign is towards the reference. The bias slows the reference loop while it lags, which adds to the lag, and the tracking stays stable while the bias is a small fraction of the lag. At the sweep's peak lag of 0.064 Rs the two folds leave 0.003 Rs, about one twentieth of the lag, against 0.013 to 0.021 Rs with one fold. Between 0.08 and 0.10 Rs the bias grows to a third of the lag, so the capture margin on a sweep from the clear is about 0.02 to 0.035 Rs above the peak lag, not the 0.061 Rs that Rs/8 alone would suggest. The same bias limits the static pull-in to about ±0.12 Rs about ``INIT_OFFSET``.

Applied frequency on a sweep
----------------------------

The applied frequency takes the measurement of its own beat, so on a sweep it errs only by the transient of the applied loop and by noise, never by the reference latency. With an exact measurement, the continuous gains and a sweep from symbol 0 from ``W0 = R0 = 0``, ``|F(n) - y(n)|`` peaks at 0.0036 Rs in beat 3 and never exceeds 0.008 Rs. The previous tracker, which applied ``W(n-8) + 7 R(n-8)``, lagged by 0.042 Rs in beat 11 and stayed above 0.008 Rs until beat 33.

In the burst build the rate seed is a quadratic fit to the accumulated part-A phase over 96 symbols. Its error had a standard deviation of 7.0e-4 Rs per beat over 256 QPSK bursts at SNR_ref + 1 dB under an 80 GHz/µs sweep with 100 kHz linewidth, measured with an instrumented copy of the model that is not kept. The difference of two 32-symbol half-window means, which it replaces, had about 2.8e-3 Rs per beat at SNR_ref, more than half of the sweep rate of 4.6e-3 Rs per beat. The applied loop's gear (3, 7) removes a rate error within about 20 beats, where the tracking pair (8, 17) would let it build up to several hundredths of Rs over a 4,096 symbol payload. The reference loop runs the gears (2, 6) to (7, 15) from every clear and every seed, in both builds. With (7, 15) alone its time constant is 256 beats, and by the calculation with exact measurements in the design review a rate error of 1e-3 Rs per beat makes the reference lag by 0.091 Rs near beat 200, where the gears keep the lag at 0.014 Rs. A seed without a rate leaves the whole rate of a swept burst as its error, and the applied loop then runs its tracking pair from the seed on, which follows no sweep above about 1.5 GHz/µs (performance chapter, Rate seed).

The rate seed is not the reset choice of the burst build, because its noise costs a static burst more than it saves. With the bit set the bursts of ``acquisition`` give a 16-QAM BER of 6.7e-3 and 6.9e-3 and a QPSK BER of 2.4e-3 and 2.3e-3 (seeds 7 and 8) against the limit of 2e-3 (``make acquisition PERF_OPTIONS=--rate-seed``). A payload of 85 beats then runs almost entirely in the applied loop's acquisition gears, and narrower acquisition pairs, (4, 9) and (5, 11), left the rate error in place longer and did worse. A swept burst needs the bit set, so neither setting meets both burst targets (performance chapter, Rate seed).

Detector tolerance
------------------

The MSDD estimator is far less tolerant of a residual frequency than the tracker's detector. Its reference is a weighted mean of past symbols whose mean lag is about 4.5 symbols at L = 8, so a residual ``d`` (in Rs) turns it by about ``360° × 4.5 d``. The margin of the 16-QAM middle ring is about 13°, so the detector tolerates a residual of about 0.008 Rs at L = 8.

The noise of the measurement sets the other limit. At SNR_ref + 1 dB the weighted mean of a 16-QAM beat has a standard deviation of about 0.005 Rs, computed from the phase noise of each ring, and the applied loop's acquisition pair (1, 3) passes 0.61 of it, so the first beats of a run see a residual near the detector's tolerance whatever the structure. QPSK measures about as precisely, but its detector has no middle ring and tolerates several times more.

Gear change
-----------

The frequency noise of the applied ``w`` turns the MSDD reference in the same way as a residual, so it sets the tracker penalty. The noise bandwidth of a loop halves with every step of ``kw``, and it is the quantity to keep small. The acquisition pair pulls in and learns the sweep rate, but its frequency noise alone turns the reference by about as much as the middle-ring margin.

A single switch from the acquisition pair to a narrow tracking pair leaves the rate ``R`` with the noise of the acquisition pair. A rate error ``dR`` moves ``W`` by about ``dR / a`` before the narrow loop corrects it over hundreds of beats, so the switch itself makes a long burst of errors. The gears avoid this. Each gear lasts as long as all gears before it, which with the reset gains is four of its own time constants in the reference loop and two in the applied loop. Each state that a gear hands on then carries only that gear's noise before the next one halves the bandwidth again.

The applied loop's gears are modelled on the least-squares fit of a line to all measurements since the clear, which is the best estimate of a sweep of unknown frequency and rate from white measurement noise. The gains of that fit fall as about 4/n and 6/n² after n beats. The pair (1, 3) matches them near beat 8, and each later doubling of n halves ``a`` and quarters ``b`` as a gear does, so ``GEAR_LEN`` 8 would follow the fit. The reset value of 16 keeps every gear one doubling longer than the fit, for the capture edge described under Legal gain settings. No loop does much better than the fit in the first beats after a clear. With the measurement noise of about 0.005 Rs per beat of 16-QAM at SNR_ref + 1 dB (see Detector tolerance), the fit's frequency has a standard deviation of 0.0042 Rs at beat 3 and 0.0032 Rs at beat 7, about half the detector's tolerance. The chirp figures of the performance chapter show what this costs.

Ramp rate
---------

The ramp adds ``G[j] u(n)`` within a beat, where ``u(n) = R2(n) >>> 10`` is the rate of the applied loop after beat ``n``, the same state that gives ``w(n)``. Without it the ramp holds ``w`` across the 48 lanes while an 80 GHz/µs sweep moves the frequency by 0.0046 Rs, so the lanes at both ends of a beat see a residual of up to 0.0023 Rs and a reference turned by up to about 4°. With the rate term the residual within a beat is the error of ``R2``, which the tracking pair keeps far below that.

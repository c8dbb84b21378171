Capture analysis
================

This chapter derives the frequency range that the tracker pulls in without help, its poles in every gear, the legal gain settings, and the lag of the fold reference on a sweep. It is an analysis of the equations in the algorithm chapter. The figures below come from the recursion itself, evaluated numerically where stated, and not from the bit-exact model. The measured capture, chirp and penalty figures are in the performance chapter.

Blind pull-in
-------------

The detector folds every phase step modulo π/2 before it is averaged. A received sequence with offset ``f`` and one with offset ``f + Rs/4`` differ by π/2 per symbol, which is a quadrant step of the data, and the differential code makes every quadrant sequence legal. For any four-fold symmetric constellation the two sequences cannot be told apart, and no blind detector can resolve an offset beyond ±Rs/8 of its reference. The tracker's reference ``REF(n)`` sets that centre, so the continuous build captures offsets within ±Rs/8 of ``INIT_OFFSET``. Noise narrows this range, because a phase step whose error crosses ±π/4 folds to the wrong side and pulls the average towards the alias. Such pairs become more frequent as the residual approaches Rs/8, so the usable blind range is somewhat smaller than ±Rs/8. Once locked, ``w`` follows the offset anywhere and wraps through ±Rs/2 with the 28 bit state.

The burst build seeds ``w`` from the preamble with an estimate that is unambiguous over ±Rs/2, which gives the ±0.25 Rs capture of the requirements.

Loop and poles
--------------

With a measurement ``y(n) = REF(n) + eps(n)`` of the absolute frequency, ``a = 2^-kw`` and ``b = 2^-kr``, the update of the algorithm chapter is::

    W(n) = W(n-1) + R(n-1) + a (y(n) - W(n-1))
    R(n) = R(n-1) + b (y(n) - W(n-1))

The measurement is compared with ``W(n-1)``, not with the prediction ``W(n-1) + R(n-1)`` of the textbook alpha-beta tracker. ``W(n)`` is therefore the estimate of the frequency of beat ``n + 1``, and the characteristic polynomial of the loop is::

    z^2 - (2 - a) z + (1 - a + b)

The loop is of type 2, so a linear sweep leaves no steady-state error once ``R`` has learned the rate. Its damping is ``a / (2 sqrt(b))``. When ``b = a^2 / 4`` the two poles meet at ``1 - a/2`` and the loop is critically damped.

The stability conditions are ``b > 0``, ``1 - a + b < 1`` and ``4 - 2a + b > 0``. With ``a`` at most 1 only the second one binds, and the loop is stable exactly when ``b < a``, which is ``kr > kw``. With ``kr = kw`` the poles lie on the unit circle and the loop rings without decay, and with ``kr < kw`` it diverges.

The gain pairs of the reset value of ``GAIN`` give the following poles. The time constant is ``-1 / ln |z|`` of the slower pole, in beats.

.. list-table::
   :header-rows: 1

   * - gear
     - beats
     - kw
     - kr
     - poles
     - ``|z|``
     - time constant
     - damping
   * - 0 (acquisition)
     - 0 .. 63
     - 2
     - 6
     - 0.875 (double)
     - 0.875
     - 7.5 beats
     - 1.00
   * - 1
     - 64 .. 127
     - 3
     - 8
     - 0.9375 (double)
     - 0.9375
     - 15.5 beats
     - 1.00
   * - 2
     - 128 .. 255
     - 4
     - 10
     - 0.96875 (double)
     - 0.96875
     - 31.5 beats
     - 1.00
   * - 3
     - 256 .. 511
     - 5
     - 12
     - 0.984375 (double)
     - 0.984375
     - 63.5 beats
     - 1.00
   * - 4
     - 512 .. 1023
     - 6
     - 14
     - 0.9921875 (double)
     - 0.9921875
     - 127.5 beats
     - 1.00
   * - 5 and above (tracking)
     - from 1024
     - 7
     - 15
     - 0.99609 ± 0.00391 j
     - 0.99610
     - 256 beats
     - 0.71

Gears 0 to 4 are critically damped, because every step adds one to ``kw`` and two to ``kr``. The tracking pair is underdamped only because ``kr`` stops at 15.

Legal gain settings
-------------------

The gear rule takes ``kw`` from ``ACQ_KW`` towards ``TRK_KW`` and ``kr`` from ``ACQ_KR`` towards ``TRK_KR``, and ``kr`` never rises more slowly than ``kw``. Every gear therefore has ``kr > kw`` when both of these hold:

* ``ACQ_KR > ACQ_KW``
* ``TRK_KR > TRK_KW``

Any values of the 4 bit fields that meet these conditions are legal, and ``GEAR_LEN`` may take any value. A setting that breaks either condition would make the loop marginal or unstable in at least one gear, so the register refuses it (interface chapter, APB4 access).

The normalization ``recip`` approximates ``1/N`` within about 6 %, so the measurement is ``g f + (1 - g) REF`` with ``g`` between 0.94 and 1.07, and the stale reference leaks in with a weight of at most 0.07. The conditions above still hold with this leak. The spectral radius of the loop with the eight-beat reference included and a constant ``g`` of 0.94, 1 or 1.07 stays below 1 for every legal pair, and is 1 for every pair with ``kr = kw``. On a linear sweep the extrapolated reference equals the true frequency in the steady state, so the leak leaves no steady-state error.

Fold reference latency
----------------------

The reference applied to beat ``n`` is ``REF(n) = W(n-8) + 7 R(n-8)``. It is formed from a state that is eight beats old and extrapolated over that lag by the rate, and it is exact on a linear sweep once ``R`` equals the sweep rate. The tracker's detector aliases when ``|f(n) - REF(n)|`` reaches Rs/8.

A sweep of 80 GHz/µs at 28.8 GBd moves the frequency by 0.00463 Rs per beat. Before the rate is learned, the eight beats of latency alone give a residual of 8 times that step, 0.037 Rs. The loop then keeps lagging while ``R`` builds up, so the residual goes on rising after beat 8. Iterating the recursion above with an exact measurement (``y(n)`` equal to the frequency at the centre of beat ``n``), the pair (2, 6), and a sweep that starts at symbol 0 from ``W0 = R0 = 0`` gives a peak residual of 0.042 Rs in beat 11. This leaves 0.083 Rs of the Rs/8 margin for noise. The gears of the reset value of ``GAIN`` give the same peak, because the pair (2, 6) holds until beat 63.

Detector tolerance
------------------

The MSDD estimator is far less tolerant of a residual frequency than the tracker's detector. Its reference is a weighted mean of past symbols whose mean lag is about 4.5 symbols at L = 8, so a residual ``d`` (in Rs) turns it by about ``360° × 4.5 d``. The margin of the 16-QAM middle ring is about 13°, so the detector tolerates a residual of about 0.008 Rs at L = 8.

The sweep's acquisition transient exceeds this tolerance from beat 2 on whatever the gains, because the residual of the eight-beat lag grows by 0.00463 Rs per beat and passes 0.008 Rs in beat 2 before any result reaches the reference. With the pair (2, 6) the residual stays above 0.008 Rs until beat 33. Wider pairs shorten this window and narrower ones lengthen it (the pair (3, 8) holds it until beat 70), but none can remove it. This is why the runs of symbol errors above 16 symbols on a sweep from symbol 0 occur in the first beats.

Gear change
-----------

The frequency noise of the applied ``w`` turns the MSDD reference in the same way as a residual, so it sets the tracker penalty. The noise bandwidth of the loop halves with every step of ``kw``, and it is the quantity to keep small. The acquisition pair pulls in the blind range and learns the sweep rate, but its frequency noise alone turns the reference by about as much as the middle-ring margin.

A single switch from the acquisition pair to a narrow tracking pair leaves the rate ``R`` with the noise of the acquisition pair. A rate error ``dR`` moves ``W`` by about ``dR / a`` before the narrow loop corrects it over hundreds of beats, so the switch itself makes a long burst of errors. The gears avoid this. Each gear lasts as long as all gears before it, which is about four of its own time constants (8.5 for gear 0). Each state that a gear hands on then carries only that gear's noise before the next one halves the bandwidth again.

Ramp rate
---------

The ramp adds ``G[j] u(n)`` within a beat, where ``u(n) = R(n-8) >>> 10`` is the rate of the same state that forms ``REF(n)``. Without it the ramp holds ``w`` across the 48 lanes while an 80 GHz/µs sweep moves the frequency by 0.0046 Rs, so the lanes at both ends of a beat see a residual of up to 0.0023 Rs and a reference turned by up to about 4°. With the rate term the residual within a beat is the error of ``R``, which the tracking pair keeps far below that. The reference and the ramp take their rate from the same register value, so the two cannot disagree, and after a seed both use ``r_seed`` until the first live result reaches the reference.

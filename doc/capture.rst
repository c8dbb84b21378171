Capture analysis
================

This chapter derives the frequency range that the tracker pulls in without help, the effect of the fold reference latency, and the stability margins of both gain sets. It is an analysis of the equations in the algorithm chapter. The measured capture, chirp and penalty figures are produced by the make targets named in the README results table, and this chapter quotes none of them.

Blind pull-in
-------------

The detector folds every phase step modulo π/2 before it is averaged. A received sequence with offset ``f`` and one with offset ``f + Rs/4`` differ by π/2 per symbol, which is exactly a quadrant step of the data, and the differential code makes every quadrant sequence legal. For any four-fold symmetric constellation the two sequences are therefore indistinguishable, and no blind detector can resolve an offset beyond ±Rs/8 of its reference. The tracker's own reference ``REF(n)`` sets that centre, so the continuous build captures offsets within ±Rs/8 of ``INIT_OFFSET``. Noise narrows this range, because a phase-step error that crosses ±π/4 folds to the wrong side and pulls the average towards the alias. The fraction of such pairs grows as the residual approaches Rs/8, so the usable blind range is somewhat smaller than ±Rs/8. Once locked, ``w`` follows the offset anywhere and wraps through ±Rs/2 with the 28 bit state.

The burst build seeds ``w`` from the preamble with an estimate that is unambiguous over ±Rs/2, which gives the ±0.25 Rs capture of the requirements.

Fold reference latency
----------------------

The reference applied to beat ``n`` is ``REF(n) = W(n-8) + 7 R(n-8)``, so it is formed from measurements that are eight beats old and extrapolated over that lag by the rate. The detector aliases when ``|f(n) - REF(n)|`` reaches Rs/8. On a linear sweep of ``b`` per beat the extrapolation is exact once ``R = b``. Before the rate has been learned (``R = 0``), the lag costs ``8 b``. A sweep of 80 GHz/µs at 28.8 GBd is ``b`` = 0.00463 Rs per beat, so the worst lag error is 0.037 Rs and 0.088 Rs of the Rs/8 margin remains for noise and acquisition transients.

Because the measurement ``REF(n) + eps(n)`` is absolute, the reference delay enters the loop only through the normalization error. ``recip`` approximates ``1/N`` within about 6 %, so the measurement is ``g f + (1 - g) REF`` with ``g`` between 0.94 and 1.07 and the stale reference leaks in with a weight of at most 0.07. On a linear sweep the extrapolated reference equals the true frequency in the steady state, so the leak leaves no steady-state error.

Loop and margins
----------------

With ``g = 1`` the recursion is the alpha-beta tracker with ``alpha = 2^-kw`` and ``beta = 2^-kr``, whose characteristic polynomial is ``z^2 - (2 - alpha - beta) z + (1 - alpha)``. It is stable for ``alpha > 0``, ``beta > 0`` and ``2 alpha + beta < 4``, and of type 2, so a linear sweep leaves no steady-state error. Its damping is ``alpha / (2 sqrt(beta))``. The gear steps of the reset value of ``GAIN`` are:

.. list-table::
   :header-rows: 1

   * - gear
     - beats
     - kw
     - kr
     - poles
     - time constant
     - damping
     - margin to ``2 alpha + beta = 4``
   * - 0 (acquisition)
     - 0 .. 63
     - 2
     - 6
     - 0.912, 0.822
     - 11 beats
     - 1.00
     - 3.48
   * - 1
     - 64 .. 127
     - 3
     - 8
     - 0.951, 0.920
     - 20 beats
     - 1.00
     - 3.75
   * - 2
     - 128 .. 255
     - 4
     - 10
     - 0.974, 0.963
     - 38 beats
     - 1.00
     - 3.87
   * - 3
     - 256 .. 511
     - 5
     - 12
     - 0.986, 0.982
     - 72 beats
     - 1.00
     - 3.94
   * - 4
     - 512 .. 1023
     - 6
     - 14
     - 0.993, 0.991
     - 139 beats
     - 1.00
     - 3.97
   * - 5 and above (tracking)
     - from 1024
     - 7
     - 15
     - 0.996 ± 0.004 j
     - 255 beats
     - 0.71
     - 3.98

Every gear is stable with a wide margin, and the narrowest one decides the margin only through its damping, because ``kr`` stops at 15.

Gear change
-----------

The MSDD reference is a weighted mean of the last L symbols, so a residual frequency ``d`` (in Rs) turns it by about ``2 pi d 4.5`` rad at L = 8, against a phase margin of about 13° for the middle ring of 16-QAM. The frequency noise of the applied ``w`` therefore sets the penalty, and the noise bandwidth of the loop, which halves with every step of ``kw``, is the quantity to keep small. The acquisition set pulls in the blind range and learns the sweep rate, but its frequency noise alone turns the reference by about as much as that margin.

A single switch from the acquisition set to a narrow tracking set leaves the rate ``R`` with the noise of the acquisition set. A rate error ``dR`` moves ``W`` by about ``dR / alpha`` before the narrow loop corrects it over hundreds of beats, so the switch itself makes a long burst of errors. The gears avoid this. Each gear adds one to ``kw`` and two to ``kr``, which keeps the damping at 1 up to the cap of ``kr``, and it lasts as long as all gears before it. Gear ``g`` therefore runs for at least three of its own time constants before the next one halves the bandwidth again, and the state that each gear hands on carries only its own noise.

Ramp rate
---------

The ramp adds ``G[j] u(n)`` within a beat, where ``u(n) = R(n-8) >>> 10`` is the rate of the same state that forms ``REF(n)``. Without it the ramp holds ``w`` across the 48 lanes while an 80 GHz/µs sweep moves the frequency by 0.0046 Rs, so the lanes at both ends of a beat see a residual of up to 0.0023 Rs and a reference turned by up to about 4°. With the rate term the residual within a beat is the error of ``R``, which the tracking set keeps far below that. The rate of the reference and the ramp is the same register value, so the two cannot disagree, and after a seed both use ``r_seed`` until the first live result reaches the reference.

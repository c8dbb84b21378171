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

With ``g = 1`` the recursion is the alpha-beta tracker with ``alpha = 2^-kw`` and ``beta = 2^-kr``, whose characteristic polynomial is ``z^2 - (2 - alpha - beta) z + (1 - alpha)``. It is stable for ``alpha > 0``, ``beta > 0`` and ``2 alpha + beta < 4``, and of type 2, so a linear sweep leaves no steady-state error.

.. list-table::
   :header-rows: 1

   * - gain set
     - kw
     - kr
     - poles
     - time constant
     - margin to ``2 alpha + beta = 4``
   * - acquisition (default)
     - 2
     - 6
     - 0.912, 0.822
     - 11 beats
     - 3.48
   * - tracking (default)
     - 5
     - 11
     - 0.984 ± 0.015 j
     - 63 beats
     - 3.94

The acquisition set runs for ``GEAR_LEN`` = 64 beats after a clear, about six time constants of that set, before the tracking set narrows the noise bandwidth. During acquisition the extrapolation term ``7 R`` can overshoot the true frequency while the rate estimate is still moving. A larger ``ACQ_KR`` keeps that overshoot below the Rs/8 alias limit. The defaults were chosen on the bit-exact model with the capture, chirp and penalty targets of ``make perf``: an acquisition set of 2^-1 and 2^-5 lost lock at -0.12 Rs and left more frequency noise in the first beats, and smaller tracking gains than 2^-5 and 2^-11 lengthened the settling after the gear change without lowering the error rate.

Algorithm
=========

This chapter defines the arithmetic of the data path bit for bit. A model that follows it reproduces every output bit of the block. Integer operations are exact unless a rule below says otherwise. ``>>>`` is an arithmetic (floor) shift right, ``wrapN(v)`` reduces ``v`` modulo 2^N into the two's complement range, and ``uwrapN(v)`` reduces it into 0 .. 2^N - 1. Multiplications by constants that appear below are written in the RTL as shifts and adds.

Symbols are indexed per polarization by ``k``, counted in valid beats: symbol ``k`` of beat ``n`` on lane ``j`` has ``k = LANES*n + j``. Lane 0 holds the earliest symbol. Beats are counted from the clear that starts a run (``n = 0`` is the first beat after enable in the continuous build). Every quantity in this chapter is computed separately for each polarization unless it is said to be shared.

Number formats
--------------

.. list-table::
   :header-rows: 1

   * - quantity
     - format
     - scale
   * - input I, Q
     - 10 bit signed
     - full scale -512 .. 511
   * - phase
     - 10 bit two's complement
     - 1024 LSB = 2π, so 256 LSB = π/2
   * - magnitude ``rho``
     - 9 bit unsigned
     - 0.66900 per input LSB (converter gain included)
   * - envelope ``ENV``
     - 12 bit unsigned
     - magnitude LSB with 3 fraction bits
   * - tracker state ``W``, ``V``, ``W2``, ``V2``, ``REF``, ``F``
     - 28 bit two's complement
     - 2^28 LSB = one cycle per symbol (Rs)
   * - rates ``R``, ``R2``
     - 28 bit two's complement
     - same LSB per beat
   * - applied frequency ``w``
     - 24 bit two's complement
     - 2^24 LSB = Rs, ``w = F >>> 4``
   * - ramp accumulator ``B``
     - 24 bit, wrapping
     - 2^24 LSB = 2π

Ingress
-------

Lane alignment
  Polarization ``p`` is delayed by ``D_p`` symbols (0 .. min(47, LANES - 1), register ``ALIGN``, larger values act as the limit): the aligned stream is ``a_p(k) = x_p(k - D_p)``, and symbols with a negative index are I = Q = 0. The aligned beat is formed from the current input beat and the previous valid input beat of the same run.

Flags
  A symbol is saturated when I or Q equals -512 or 511. A symbol has zero magnitude when I = Q = 0. On the burst-start beat of the burst build, the symbols on lanes below the gate-opening symbol are *ahead of the start*. A symbol is *usable* when it is neither saturated nor zero magnitude. The flags of the aligned symbol travel with it to the slicer, and the lane of the gate-opening symbol travels with the burst-start beat to every unit that estimates.

  Only usable symbols enter an estimate of the tracker, the detector or the envelope. A saturated symbol, like a zero-magnitude one, is never diagonal (in QPSK neither), forms no tracker pair as predecessor or successor, is never the pass-1 base or anchor, is no tap of any pass and enters no envelope sample. Clipping shortens the magnitude and can turn the phase by up to 45°, which a short window would follow. A saturated symbol still gives the quadrant reference of its successor at the output of the detector, because the differential code ties the successor's step to it.

Magnitude estimate
  With ``mx = max(|I|, |Q|)`` and ``mn = min(|I|, |Q|)`` (11 bit, so ``|-512|`` = 512)::

    a = max(mx, (30*mx + 12*mn) >> 5, (25*mx + 20*mn) >> 5)

  This rotation-invariant estimate is within 1.4 % plus one LSB of the true magnitude at every angle and has almost no mean bias.

Substitution
  A symbol that is not usable must not move the envelope, so the envelope samples below replace it by a usable symbol of the same beat and polarization. Lane ``j`` takes the values of lane ``sub(j)``, which is ``j`` itself when lane ``j`` is usable, otherwise the lowest usable lane above ``j``, and when there is none, the lowest usable lane of the beat. A beat with no usable symbol on a polarization has no sample on that polarization. Every usable symbol of a beat has the same ring distribution as the others, so the substitution keeps the samples unbiased, and it uses no state from another beat.

Blind sample
  ``S(n)`` is the sum over lanes of ``a`` of lane ``sub(j)``, and the blind sample is ``u(n) = (57*S(n)) >> 6``, the mean magnitude in converter units with 6 fraction bits for LANES = 48. For other lane counts the sample is ``(57*S(n)*48/LANES) >> 6`` with the constant folded into the shift and add (LANES = 4 uses ``(57*S(n)*12) >> 6``).

Refined sample
  For 16-QAM the blind sample depends on how often each ring is sent, so a beat of inner and middle symbols alone gives a mean magnitude 24 % below that of equiprobable rings. The refined sample ``v(n)`` removes this dependence wherever the magnitudes of the beat determine it. Two steps classify the substituted estimates by ring and weight each ring by the inverse of its mean estimate. With ``A_in`` and ``A_out`` the sums of ``a`` of lane ``sub(j)`` over the lanes where it is below ``t1`` and where it is at least ``t2``, a step gives::

    step(t1, t2) = min(32767, ((107*S(n) + 136*A_in - 26*A_out) * 48/LANES) >> 7)

  which is ``(243*A_in + 107*A_mid + 81*A_out) >> 7`` with ``A_mid`` the rest of ``S(n)``. The factors are 114 times the ratio of the mean estimate of equiprobable 16-QAM (2.9995 d) to the mean estimate of each ring (1.4057 d, 3.1876 d, 4.2171 d), within 0.3 %, so a beat whose classes are right gives the blind sample of the same amplitude with equiprobable rings. The first step takes its thresholds from the threshold sum ``R(n)``, the sum over lanes of ``a`` of lane ``j`` when lane ``j`` is saturated and of lane ``sub(j)`` otherwise::

    Rs   = R(n) * 48/LANES
    v1   = step((65*Rs) >> 12, (119*Rs) >> 12)
    v2   = step((294*v1) >> 14, (473*v1) >> 14)
    v(n) = v2                                     when a of lane sub(j) >= (473*v1) >> 14 on some lane j
    v(n) = step((294*v1) >> 14, (426*v1) >> 14)   otherwise

  At the nominal amplitude with equiprobable rings the first thresholds lie at 2.29 d and 4.18 d. The upper one is placed high, so that a beat of inner and middle symbols still classifies its middle symbols as middle although its mean magnitude is 24 % low. The second step places its thresholds midway between the rings (2.30 d and 3.70 d) at the amplitude of ``v1``. A saturated symbol stays far above the inner ring after clipping, so its own estimate in ``R(n)`` keeps the first thresholds right when most outer points clip, while the sample itself is formed from usable symbols only.

  A beat of middle and outer symbols in equal numbers has a mean magnitude 24 % above that of equiprobable rings, and a beat of one inner symbol to two outer ones 9 % above. There both steps place the upper threshold above the outer ring, every outer symbol is taken for a middle one, and ``v2`` comes out 16 % and 21 % high. No lane then reaches the upper threshold of the second step, and the last line forms the sample again with the upper threshold at 3.33 d at the amplitude of ``v1``. That threshold lies about 3 % above the largest middle-ring estimate when ``v1`` is right, and at least 3 % below the smallest outer-ring estimate when ``v1`` is high for either mix. Without noise, a beat of inner and middle symbols, or of one ring, has no symbol above the lowered threshold either, so its sample is ``v2``.

  Two rings of different radii fix the amplitude, because each ratio of radii fits only one pair of rings, but a single ring does not. A beat of one ring is classified as middle, so it gives the amplitude at which that ring would be the middle ring.

Decision-directed sample
  For 16-QAM the slicer's final decision of beat ``m`` gives a second sample that does not depend on how often each ring is sent. With ``rho`` of the converter and the ring decided by the slicer (bits ``{b3, b2}``: 00 inner, 01 and 10 middle, 11 outer), taken from lane ``sub(j)`` for lane ``j``::

    P_in, P_mid, P_out = sum of rho over the lanes decided inner, middle and outer
    ud(m) = min(32767, ((181*P_in + 81*P_mid + 60*P_out) * 48/LANES) >> 6)

  The factors are 64 * 4/3 times the ratio of the mean magnitude of equiprobable 16-QAM (2.9954 d) to the ring radius (1.4142 d, 3.1623 d, 4.2426 d), within 0.5 %. For correct decisions ``ud`` is the mean magnitude that the same amplitude gives with equiprobable rings. The substitution uses the flags that travel with the symbol, so a saturated or zero-magnitude symbol never enters ``ud``.

Envelope
  The envelope is computed per polarization from a 19 bit state ``E`` with 10 fraction bits. The beat index ``n`` counts valid beats from the clear (beat 0 of a run, and in the burst build also every burst-start beat). Each beat has a gain mode and a sample ``U``:

  .. list-table::
     :header-rows: 1

     * - beats
       - mode
       - sample ``U``
     * - ``n = 0``
       - load
       - ``b(n) << 4``
     * - ``1 <= n <= 5``
       - fast, ``g = 2``
       - ``b(n) << 4``
     * - ``6 <= n < K``
       - slow, ``g = 5``
       - ``u(n) << 4`` for QPSK, none for 16-QAM
     * - ``n >= K``
       - slow, ``g = 5``
       - ``u(n) << 4`` for QPSK, ``ud(n - K) << 4`` for 16-QAM

  The beat sample ``b(n)`` is ``v(n)`` for 16-QAM and ``u(n)`` for QPSK. In the burst build ``b(n)`` of 16-QAM is ``u(n)`` on a polarization with no saturated symbol in the beat, because the known ring mix of part A makes the plain mean right there and the plain mean gains less from noise than the refined sample. When a symbol of the beat clipped, the refined sample lets the inner symbols of part A set the amplitude.

  The update is::

    load:        E(n) = U
    fast, slow:  E(n) = E(n-1) + ((U - E(n-1)) >>> g)
    no sample:   E(n) = E(n-1), and E(n) = 0 for a load

  Beat ``n`` carries ``ENV(n) = E(n) >> 7``, so the envelope applied to a beat includes that beat. The burst build loads on the burst-start beat and on the beat after it, so there the fast beats are ``n = 2`` and ``n = 3`` and the slow beats, with the samples of the table, start at ``n = 4``. The burst chapter shows that these beats lie inside the preamble.

  A burst-start beat whose gate-opening symbol is not on lane 0 has no sample of any kind on either polarization: no blind or refined sample for its own load, which therefore gives ``E = 0``, and no decision-directed sample for beat ``K``. The guard ahead of the opening symbol would otherwise enter them, and the ingress forms its samples before the gate has found the opening lane. The load on the beat after it sets the envelope.

  ``K`` is the package constant ``ENV_LAG`` = 72 in both builds. It is a fixed number rather than a sum of unit latencies, so a retiming of the units leaves the envelope unchanged. The decision of beat ``m`` must have returned to the ingress before beat ``m + K`` reaches the envelope update, whatever the bubbles, and elaboration stops when the units outgrow it. It binds each decision-directed sample to a beat index, so bubbles never change which sample a beat uses. A sample of a beat before a clear never acts after it. In 16-QAM the refined sample therefore sets the amplitude for the first six beats, the envelope is held until beat ``K``, and from then on it follows the decisions.

  The decision-directed sample is right while the decisions are right, and the phase-dependent ring rule of the slicer keeps them right for an envelope error of about ±20 %. A signal of inner symbols alone is the same signal as one of outer symbols alone at a third of the amplitude, so no receiver can tell the two apart from the start of a continuous run. The refined sample is right at the start of a run whenever the first beats hold two or three rings, and the envelope then stays right whatever the ring mix becomes. In the burst build the preamble fixes the amplitude, because part A holds a known mix of inner and outer symbols.

Converter
---------

Each symbol is converted by a shift-add vectoring converter with a pre-rotation on 11 bits::

    if I < 0:  X = (-I) << 2,  Y = (-Q) << 2,  Z = 8192
    else:      X =   I  << 2,  Y =   Q  << 2,  Z = 0
    for i in 0 .. 11:
        if Y >= 0:  X, Y, Z = X + (Y >>> i), Y - (X >>> i), Z + A[i]
        else:       X, Y, Z = X - (Y >>> i), Y + (X >>> i), Z - A[i]
    phase = uwrap10((Z + 8) >> 4)        with Z taken modulo 16384
    rho   = min(511, (13*X + 64) >> 7)

``A = 2048, 1209, 639, 324, 163, 81, 41, 20, 10, 5, 3, 1`` is atan(2^-i) in units of 2π/16384. X and Y need 15 bit signed registers. A symbol with zero magnitude gives phase 0, ``rho`` 0 and the zero flag, whatever the iterations produce. Each iteration floors ``Y`` by up to one LSB of the scaled input, so the phase error is within ``1 + 489/|v|`` LSB for an input of magnitude ``|v|`` (below 1.12 LSB above ``|v|`` = 256).

Tentative ring class
  For 16-QAM, with ``T1 = (ENV*49) >> 9`` and ``T2 = (ENV*83) >> 9``, the class is inner when ``rho < T1``, outer when ``rho >= T2`` and middle otherwise, so it takes only these three values. ``T1`` lies midway between the inner and middle rings. ``T2`` lies at 3.88 d, closer to the outer ring than midway, because a middle-ring symbol taken for a diagonal one enters the tracker's pairs and the pass-1 reference 26.6° off, while an outer symbol taken for a middle one is only left out. It keeps a margin of 8 % below the outer ring for the error of the envelope, which is estimated from the data. A saturated symbol has class middle whatever its magnitude, because clipping shortens the magnitude and moves the phase towards the diagonal, so a clipped symbol never enters the tracker's pairs or the pass-1 reference. A symbol is *diagonal* when it is usable and its class is inner or outer. For QPSK every usable symbol is diagonal.

Phase step
  ``dphi(k) = wrap10(phase(k) - phase(k-1))``. Lane 0 takes ``k-1`` from lane LANES-1 of the previous valid beat. For ``k = 0`` the predecessor is treated as a zero-magnitude symbol.

Frequency tracker
-----------------

The tracker is shared by both polarizations and runs once per valid beat. Two type-2 loops take the same measurement of every beat. The reference loop forms the fold reference ``REF``, which reaches the detector ``TRACK_LAG`` = 13 beats after the measurements that set it. The applied loop sets the frequency that derotates the beat, and it is read after it has taken the measurement of that same beat, so the applied frequency does not lag. A loop that is fast enough to follow a sweep from its first beat rings through a 13-beat reference latency and can slip to an alias Rs/4 away, so the fast loop is kept out of the fold path and the reference loop keeps gains that are slow against that latency.

Reference
  The fold reference of beat ``n`` is::

    REF(n) = W(n-13) + 12*R(n-13)       (wrap28)

  where ``W`` and ``R`` belong to the reference loop. A clear or a seed that takes effect at beat ``n0`` with the initial frequency ``W0`` and rate ``R0`` sets ``W(m) = W0 + (m - n0 + 1)*R0`` and ``R(m) = R0`` for every ``m < n0``, so ``REF(n) = W0 + (n - n0)*R0`` for the 13 beats from ``n0``. After a clear ``n0 = 0``, ``W0 = INIT_OFFSET << 4`` and ``R0 = 0``. With the bypass set, ``REF(n) = 0`` for every beat and the state of both loops stays at zero.

Detector
  A pair is the symbol ``k`` and its predecessor on one polarization, so a beat has ``2*LANES`` pairs. A symbol is *measurable* when it is neither zero magnitude nor saturated and, in the burst build, lies inside its burst: not ahead of the gate-opening symbol in the burst-start beat, not after the last payload symbol in the beat that holds it, and not in the closing beat of a truncated burst. The burst chapter gives the payload window that decides the last two. Every pair has the residual::

    f(k) = fold14((dphi(k) << 6) - (REF(n) >>> 12))
    fold14(v) = ((v + 8192) mod 16384) - 8192

  A diagonal pair has two measurable diagonal symbols. A middle pair has two measurable 16-QAM symbols of class middle. When the beat has at least one diagonal pair on either polarization, the masked pairs are its diagonal pairs. Otherwise they are its middle pairs with ``-3072 <= f(k) < 3072`` (±16.9°). Each masked pair has a weight ``a(k)``: 4 for a 16-QAM pair of two outer-class symbols, 2 for a 16-QAM diagonal pair of one outer-class and one inner-class symbol, and 1 for every other pair (inner with inner, every QPSK pair and every middle pair). Over the masked pairs of both polarizations::

    e1(n) = sum of a(k) * f(k)
    N(n)  = sum of a(k)

  The phase of an outer symbol is about three times less noisy than that of an inner one, and the weights bring the noise of the measurement close to that of an inverse-variance mean. They stop at 4 because a middle symbol that the tentative class takes for an outer one enters a pair 26.6° off, and a larger weight gives that error more room.

  The two sub-points of the middle ring lie 53.13° apart, so after the fold a pair of opposite sub-points gives ``f`` near ±6712 (±36.87°) and a pair of the same sub-point gives ``f`` near 0. The window keeps only the latter, which measure the frequency like a diagonal pair. The middle pairs stand in only for a beat without a diagonal pair, so a signal with all rings keeps exactly the measurement of the diagonal pairs. A run of middle-ring symbols alone is still tracked, but the window limits the pull-in. Pairs of the same sub-point leave the window when the residual offset exceeds 16.9° per symbol (0.047 Rs), and beyond 20° (0.055 Rs) pairs of opposite sub-points enter it, where the loop can settle 0.125 Rs away. The middle pairs are therefore meant to hold a rate that the diagonal pairs have acquired.

  ``recip(x)`` for ``x >= 1`` gives ``s = floor(log2 x) + 4`` and ``m = floor((2^(s+1) + x) / (2x))``, the integer in 8 .. 16 nearest to ``2^s / x``. With ``N(n) > 0`` and ``(m, s) = recip(N(n))`` the beat is folded a second time, about its own first mean::

    mu(n)   = (e1(n) * m) >>> s
    c_hi(n) = sum of a(k) over the masked pairs with f(k) - mu(n) >= 8192
    c_lo(n) = sum of a(k) over the masked pairs with f(k) - mu(n) < -8192
    e2(n)   = e1(n) + 16384*(c_lo(n) - c_hi(n))
    eps(n)  = (e2(n) * m * 4096) >>> s                (28 bit)

  ``N`` is at most 384, so ``s`` is at most 12 and ``eps`` is a left shift of ``e2 * m`` by ``12 - s``. ``e2`` is the weighted sum of the residuals after each has been moved by a multiple of π/2 into the quarter circle centred on ``mu``, on the same pairs, so the second fold needs no new mask or weight. A residual that noise has carried across ±π/4 of a lagging ``REF`` folds towards the reference and pulls the first mean with it, and the second fold returns it to the side of the true frequency. The measurement of the absolute frequency is ``y(n) = REF(n) + eps(n)``, which does not depend on ``N`` apart from the rounding of ``recip``. A beat with ``N(n) = 0``, and every beat before a clear or seed, carries no measurement.

Update
  Each loop is held relative to the reference, ``V(n) = W(n) - REF(n+1)``, so that the one-beat recursion works on small quantities. With ``dref(n) = wrap28(REF(n+1) - REF(n))`` and the gain pair ``(kw, kr)`` of the loop at beat ``n``::

    if beat n carries a measurement:
        R(n) = R(n-1) + (eps(n) >>> kr) - (V(n-1) >>> kr)
        V(n) = V(n-1) - dref(n) + R(n-1) + (eps(n) >>> kw) - (V(n-1) >>> kw)
    else:
        R(n) = R(n-1)
        V(n) = V(n-1) - dref(n) + R(n-1)
    W(n) = REF(n+1) + V(n)

  All sums wrap at 28 bits. This is the alpha-beta recursion ``W(n) = W(n-1) + R(n-1) + 2^-kw * (y(n) - W(n-1))``, in which ``W(n-1)`` is the prediction of the frequency of beat ``n``. The reference loop ``(V, R, W)`` runs with the gains of ``GAIN`` and the applied loop ``(V2, R2, W2)`` with those of ``APPLY_GAIN``, on the same ``eps``, ``REF`` and ``dref``. A clear or seed at beat ``n0`` sets ``V(n0-1) = V2(n0-1) = 0`` and ``R(n0-1) = R2(n0-1) = R0``.

Applied frequency
  The frequency applied to beat ``n`` is the applied loop's estimate after the measurement of beat ``n``::

    F(n) = REF(n) + V2(n-1) + (eps(n) >>> kw2) - (V2(n-1) >>> kw2)    with a measurement
    F(n) = REF(n) + V2(n-1)                                          without one
    w(n) = F(n) >>> 4                                                (24 bit)
    u(n) = R2(n) >>> 10                                              (18 bit)

  where ``kw2`` is the frequency gain of the applied loop at beat ``n``. ``F(n)`` equals ``W2(n) - R2(n-1)`` and wraps at 28 bits. With the bypass set, ``w(n) = 0`` and ``u(n) = 0``.

Gear
  Each loop narrows its gain pair in steps from an acquisition pair ``(ACQ_KW, ACQ_KR)`` to a tracking pair ``(TRK_KW, TRK_KR)``, taken from its own register. With ``c(n) = min(n, 65535)``, the gear ``g(n)`` is the number of ``i`` in 0 .. 14 for which ``c(n) >= GEAR_LEN << i``, and::

    kw = min(ACQ_KW + g(n), TRK_KW)
    kr = min(ACQ_KR + 2*g(n), TRK_KR)

  Gear 0 is the acquisition pair for ``n < GEAR_LEN``, and every doubling of the beat index after that adds one to ``kw`` and two to ``kr``, which keeps the damping of the loop while the noise bandwidth halves. With ``GEAR_LEN`` = 0 the tracking pair applies from beat 0. A seed restarts ``n`` like a clear. After a seed with ``CTRL.RATE_SEED`` clear, the applied loop runs its tracking pair from the seed on. Such a seed carries no rate, and the error of its frequency (a few 1e-4 Rs) is better left to the narrow pair than to an acquisition gear, whose noise at SNR_ref costs more than the error. With ``CTRL.RATE_SEED`` set, the gears absorb the noise of the rate seed. The reset values of ``GAIN`` and ``APPLY_GAIN`` give the following pairs.

  .. list-table::
     :header-rows: 1

     * - build
       - loop
       - pairs from the beats given
     * - continuous
       - reference
       - (2, 6) from 0, (3, 8) from 64, (4, 10) from 128, (5, 12) from 256, (6, 14) from 512, (7, 15) from 1024
     * - continuous
       - applied
       - (1, 3) from 0, (2, 5) from 16, (3, 7) from 32, (4, 9) from 64, (5, 11) from 128, (6, 13) from 256, (7, 15) from 512, (8, 17) from 1024, (9, 19) from 2048
     * - burst
       - reference
       - (2, 6) from the seed, (3, 8) from 64, (4, 10) from 128, (5, 12) from 256, (6, 14) from 512, (7, 15) from 1024
     * - burst, ``CTRL.RATE_SEED`` set
       - applied
       - (3, 7) from the seed, (4, 9) from 64, (5, 11) from 128, (6, 13) from 256, (7, 15) from 512, (8, 17) from 1024
     * - burst, ``CTRL.RATE_SEED`` clear
       - applied
       - (8, 17) from the seed

Ramp and derotation
  The ramp is of second order within a beat. ``w(n)`` applies to the middle of the beat's pairs and ``u(n)`` moves it by one beat of rate across the beat. ``B(0) = 0`` and::

    B(n+1)      = uwrap24(B(n) + LANES*w(n) + (u(n) << 6))
    theta(n, j) = uwrap24(B(n) + j*w(n) + G[j]*u(n))
    rot(n, j)   = uwrap10((theta(n, j) + 8192) >> 14)
    psi(k)      = wrap10(phase(k) - rot(n, j))

  ``G[j]`` is the integer nearest to ``32*j*(j - LANES + 2) / LANES``, rounded upward on a tie, which is 64 times the phase, in ramp LSB, that a frequency rising by one ``w`` LSB per beat adds at lane ``j`` against a frequency held at the centre of the pairs. ``G[LANES]`` = 64, so the ramp register advances by the same rule. For LANES = 4 the table is 0, -8, 0, 24. For LANES = 48 it is, from lane 0:

  .. code-block:: text

        0   -30   -59   -86  -112  -137  -160  -182  -203  -222  -240  -257
     -272  -286  -299  -310  -320  -329  -336  -342  -347  -350  -352  -353
     -352  -350  -347  -342  -336  -329  -320  -310  -299  -286  -272  -257
     -240  -222  -203  -182  -160  -137  -112   -86   -59   -30     0    31

  The magnitude, flags and class pass through untouched.

Pipeline
  The tracker unit has ``LAT_CFO`` = 13 register stages from its input to the derotated phase. The symbols of a beat wait in a delay line inside the unit while the detector, both loops and the ramp work on that beat, so beat ``n`` is derotated with ``w(n)`` and ``u(n)``. The delay is counted in clocks, so the latency is fixed and a bubble between beats changes no output. ``REF(n)`` is formed from the reference loop's state after beat ``n - 13``, which that state has reached when beat ``n`` enters the unit, whatever the bubbles. A clear or seed acts on the beats from ``n0`` on as they reach each stage, so a beat ahead of it finishes with the state it started with.

MSDD
----

The detector estimates, for every symbol ``k``, the carrier phase modulo a quadrant from the decided sub-points of nearby symbols, and takes the quadrant from its nearest predecessor. The serial form of this algorithm chains the final decision of one symbol into the reference of the next. The block form below breaks that chain with four passes. Pass 1 makes tentative decisions without any earlier decision. Passes 2 and 3 each refine the estimate of a symbol about its own estimate of the pass before, from the decisions of that pass on a window of 16 symbols around it, which reaches ahead into the same beat. Pass 4 refines it once more from the pass-3 decisions of the L symbols before it, and its result is the final reference. The result of a pass never feeds another symbol of the same pass, in the same beat or across beats.

``fold8(v)`` reduces ``v`` modulo 256 into -128 .. 127, so it strips the quadrant. ``L`` is 1, 2, 4 or 8. The normalized correction of a weighted sum ``S`` over total weight ``Wt`` is::

    corr(S, Wt) = (S * m + 2^(s-1)) >>> s       with (m, s) = recip(Wt)

Two weight tables are used. ``weight1`` gives 1, 4 and 8 for the inner, middle and outer class of 16-QAM. ``weight`` gives 1, 5 and 9 for the inner, middle and outer decided ring, close to the ratio 2 : 10 : 18 of the ring powers. Both give 1 for every QPSK symbol.

Symbols that enter nothing
  Throughout this section a symbol ahead of the start (see Flags) is handled exactly as a zero-magnitude symbol, and so is a symbol after the last payload symbol in the beat that holds it or in the closing beat of a truncated burst. The detector takes these lanes from the tracker's payload window (burst chapter), which travels with the beat. The guard therefore never enters a tap, base or anchor of the burst, although the windows of passes 2 and 3 reach up to 8 symbols ahead of ``k``. In the continuous build the window holds every lane. A *tap symbol* is a symbol that is neither zero magnitude nor saturated. Only tap symbols enter a window, a base or the anchor, because clipping moves the phase of a saturated symbol towards the diagonal. A saturated symbol is still decided, and it still serves as the quadrant predecessor of the symbol after it (see Output), since the differential code needs the direct predecessor. History before a clear consists of zero-magnitude symbols, and the anchor register starts at phase 0.

Pass 1 (tentative decisions)
  The anchor ``A(k)`` of symbol ``k`` is ``psi`` of the most recent diagonal tap symbol on an earlier lane of the same beat, and when there is none, the anchor register ``AR(n)`` of the beat. For symbol ``k`` of 16-QAM, ``base1`` is ``psi`` of the most recent outer-class tap symbol among ``k-1 .. k-16``. When there is none, and always for QPSK, ``base1 = A(k)``. An outer symbol is the preferred base because its phase is three times less noisy than that of an inner one. ``D1`` is the set of ``i`` in 1 .. 16 for which symbol ``k-i`` is a diagonal tap symbol. The pass-1 window is 16 symbols whatever L, because a window of L diagonal taps is too noisy for the decisions that every later tap depends on. When ``D1`` is not empty::

    S1  = sum over D1 of weight1(class(k-i)) * fold8(psi(k-i) - base1)
    Wt1 = sum over D1 of weight1(class(k-i))
    C1  = wrap10(base1 + corr(S1, Wt1))

  When ``D1`` is empty in 16-QAM, the middle-class tap symbols among ``k-1 .. k-16`` (the set ``M1``) take the estimate instead, each at its sub-point nearest to ``base1``::

    h(i) = fold8(psi(k-i) - base1) - 76     when fold8(psi(k-i) - base1) >= 0
    h(i) = fold8(psi(k-i) - base1) + 76     otherwise
    C1   = wrap10(base1 + corr(sum over M1 of h(i), |M1|))

  When ``D1`` is empty in QPSK, or both sets are empty, ``C1 = base1``.

Anchor register
  ``AR(0) = 0`` after a clear. When beat ``n`` holds a diagonal tap symbol, ``AR(n+1)`` is ``psi`` of its last diagonal tap symbol. Otherwise, in 16-QAM, when the beat holds a middle-class tap symbol with ``p`` the ``psi`` of the last one, ``AR(n+1) = wrap10(p - 76)`` when ``fold8(p - AR(n)) >= 0`` and ``wrap10(p + 76)`` otherwise. In every other case ``AR(n+1) = AR(n)``. The middle-ring rule lets pass 1 follow the carrier phase through a run of middle-ring symbols, in which the last diagonal anchor would stay behind until the phase has drifted past the 26.6° that separate the sub-points from the diagonal. A beat of mixed rings holds a diagonal symbol, so the rule changes nothing there.

Decision of a pass
  Pass ``p`` (1 to 4) decides symbol ``k`` against its estimate ``Cp(k)``. With ``tp = fold8(psi(k) - Cp(k))``, the ring ``ring_p(k)`` of a 16-QAM symbol that is not zero magnitude is the ring of (``rho``, ``tp``) by the slicer's ring rule below. The sub-point offset ``op`` is +76 for a middle-ring symbol with ``tp >= 0``, -76 for one with ``tp < 0`` and 0 otherwise. For QPSK and for a zero-magnitude symbol ``op = 0`` and ``ring_p`` is inner. The decided phase is ``xp(k) = wrap10(psi(k) - op(k))``.

Passes 2 and 3 (refinement over 16 symbols)
  For symbol ``k`` on lane ``j``, the window reaches ``F(j) = min(8, LANES - 1 - j)`` symbols ahead, which all lie in the same beat, and ``16 - F(j)`` symbols back, which can reach into earlier beats. ``Tp`` is the set of offsets ``i`` in ``-F(j) .. -1`` and ``1 .. 16 - F(j)`` for which symbol ``k-i`` is a tap symbol and, for 16-QAM, its decided ring ``ring_(p-1)`` is middle exactly when its class is middle. A tap whose decision contradicts its magnitude is left out, because under a rotated estimate an outer symbol is taken for a middle one (or a middle one for an outer one) and its false sub-point would pull the estimate further the same way. QPSK has no sub-point to get wrong and keeps every tap symbol. With ``e(i) = fold8(x(p-1)(k-i) - C(p-1)(k))``, and ``Cp = C(p-1)`` when ``Tp`` is empty::

    Sp  = sum over Tp of weight(ring_(p-1)(k-i)) * e(i)
    Wtp = sum over Tp of weight(ring_(p-1)(k-i))
    Cp  = wrap10(C(p-1)(k) + corr(Sp, Wtp))

  ``Wtp`` is at most 144. Each tap is folded about the estimate of symbol ``k`` itself, not about another tap. The taps ahead of ``k`` centre the window on the symbol, so a residual frequency biases the estimate of most lanes less than a window of past symbols alone would.

Pass 4 (final reference)
  ``T4`` is the set of ``i`` in 1 .. L for which symbol ``k-i`` is a tap symbol and, for 16-QAM, is not decided middle by pass 3 while its class is inner or outer. With ``e(i) = fold8(x3(k-i) - C3(k))``, and ``C4 = C3`` when ``T4`` is empty::

    S4  = sum over T4 of weight(ring_3(k-i)) * e(i)
    Wt4 = sum over T4 of weight(ring_3(k-i))
    C4  = wrap10(C3(k) + corr(S4, Wt4))

  Pass 4 keeps the taps of middle-class symbols that pass 3 decided inner or outer, because at zero residual frequency they are mostly right and leaving them out costs more than their errors. It leaves out the other contradiction, an inner or outer symbol decided middle, whose false sub-point is the one that pulls the estimate under a rotated reference.

Output
  ``T`` is the set of ``i`` in 1 .. L for which symbol ``k-i`` is not zero magnitude, saturated or not. When ``T`` is empty ``ref = C4(k)``. Otherwise, with ``i0 = min T`` and ``a = x3(k - i0)``::

    ref  = wrap10(a + fold8(C4(k) - a))
    d(k) = wrap10(psi(k) - ref)

  ``d(k)`` is the differential phase passed to the slicer: a multiple of 256 (the quadrant step) plus the within-quadrant offset of symbol ``k``. Since ``fold8(d(k)) = t4(k)``, the slicer's ring of a symbol that is not zero magnitude equals ``ring_4(k)``, and the detector passes ``ring_4`` on in the ring field. For a zero-magnitude symbol ``ring_4`` is inner, while the slicer's ring rule gives middle or outer whenever ``Tin`` is 0 (in every bin when ``ENV`` is below 9), and the slicer's rule decides. The quadrant is taken from the pass-3 decision of the predecessor, which rests on an estimate over 16 symbols and is more reliable than its pass-4 decision.

Pipeline
  The unit has ``LAT_MSDD`` = 25 register stages. Pass 1 with its decision takes stages 1 to 6, pass 2 with its decision stages 7 to 12, pass 3 with its decision stages 13 to 18, pass 4 with its decision stages 19 to 24, and stage 25 forms ``d``. A pass takes its taps ahead of ``k`` from the results of the pass before in the same beat, and its taps in the previous valid beat from that beat's results of the pass before, which it finished at least one stage before they are needed. The anchor register is the only value that passes from one beat to the next within a pass, and its update is one subtraction and a select. Every value is bound to the beat it belongs to, so bubbles never change the output.

Slicer
------

``t = fold8(d)`` and ``b = min(|t| >> 4, 7)``. The ring thresholds of bin ``b`` are ``Tin = (ENV * CIN[b]) >> 9`` and ``Tout = (ENV * COUT[b]) >> 9`` with

.. list-table::
   :header-rows: 1

   * - b
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - CIN
     - 58
     - 53
     - 50
     - 47
     - 45
     - 44
     - 43
     - 43
   * - COUT
     - 64
     - 72
     - 83
     - 100
     - 127
     - 176
     - 291
     - 871

The constants place the boundaries at ``|I| = 2d`` and ``|Q| = 2d`` of square 16-QAM with points at ±d and ±3d, where the mean magnitude is 2.9954 d, evaluated at the centre of each bin. Ring rule: inner when ``rho < Tin``, otherwise outer when ``rho >= Tout``, otherwise middle.

Decision
  For 16-QAM the sub-point offset ``o`` is +76 (middle+) for a middle-ring symbol with ``t >= 0``, -76 (middle-) for one with ``t < 0``, and 0 for the inner and outer rings. QPSK uses ``o = 0``. The quadrant step is ``q = uwrap10(d - o + 128) >> 8``.

Bits
  Each symbol gives a nibble ``{b3, b2, b1, b0}``. ``{b1, b0}`` is the Gray code of the quadrant step (0 → 00, 1 → 01, 2 → 11, 3 → 10). ``{b3, b2}`` is the ring (inner 00, middle+ 01, middle- 10, outer 11). QPSK sets ``b3 = b2 = 0``.

Reliability
  The phase margin is ``pm = 128 - |t|`` for QPSK and the inner and outer rings, and ``min(|t|, 128 - |t|)`` for the middle ring. The magnitude margin is ``Tin - rho`` for inner, ``rho - Tout`` for outer and ``min(rho - Tin, Tout - rho)`` for middle. With ``P = floor(log2(max(1, ENV >> 3)))`` and ``sh = max(0, P - 4)``::

    rp  = min(7, pm >> 3)
    rm  = min(7, mm >> sh)
    rel = rp               for QPSK
    rel = min(rp, rm)      for 16-QAM

  A zero-magnitude symbol and the symbol after it get ``rel = 0``. A saturated symbol also gets ``rel = 0``, because neither of its margins can be trusted. Symbol 0 after a clear counts as following a zero-magnitude symbol.

Transmitter convention
----------------------

The differential precoder, which the channel model implements, keeps a quadrant ``Q(k) = (Q(k-1) + g(b1, b0)) mod 4`` with ``Q(-1) = 0`` and ``g`` the inverse of the Gray code above. The 16-QAM point in quadrant 0 is (1, 1) for inner, (1, 3) for middle+, (3, 1) for middle- and (3, 3) for outer, and the point of quadrant ``Q`` is that point rotated by ``Q`` times 90° counter-clockwise. QPSK sends (1, 1) rotated the same way. Symbol 0 of a run has no predecessor, so its bits are undefined. For QPSK the receiver reproduces the data bits from symbol 1 on. For 16-QAM pass 1 has no reference before the first diagonal symbol of the run, and its wrong decisions reach the output through the windows of passes 2, 3 and 4. Pass 2 is right from 16 symbols after that symbol on and pass 3 from 32, so the bits are reproduced from L + 32 symbols after it on.

With no noise, data drawn uniformly from the constellation, the reset value of ``GAIN`` and a static offset within ±0.12 Rs of ``INIT_OFFSET``, the continuous build reproduces every data bit from beat 64 after the clear on, for both modulations and every L, in addition to the rule above. In the burst build a static offset within ±0.25 Rs decodes exactly from payload symbol 0.

"""Floating-point models of the serial algorithm and the known-carrier chain."""

import numpy as np
from scipy.special import erfc

GRAY = np.array([0, 1, 3, 2])          # quadrant step -> bits b1 b0
GRAY_INV = np.array([0, 1, 3, 2])      # bits b1 b0 -> quadrant step
# ring bits: inner 00, middle+ 01, middle- 10, outer 11; quadrant-0 points
RING_POINTS = {0: (1, 1), 1: (1, 3), 2: (3, 1), 3: (3, 3)}


def constellation(modulation):
    """Points indexed by 4 * quadrant + ring bits, unit mean energy."""
    points = []
    for quadrant in range(4):
        rotation = 1j ** quadrant
        for ring in range(4):
            if modulation == "qpsk":
                base = complex(1, 1)
            else:
                base = complex(*RING_POINTS[ring])
            points.append(base * rotation)
    points = np.array(points)
    return points / np.sqrt(np.mean(np.abs(points) ** 2))


def transmit(nibbles, modulation):
    """Differential precoder of the transmitter convention."""
    steps = GRAY_INV[nibbles & 3]
    quadrants = np.cumsum(steps) % 4
    rings = (nibbles >> 2) & 3 if modulation == "16qam" else np.zeros_like(nibbles)
    return constellation(modulation)[4 * quadrants + rings], quadrants


def bits_per_symbol(modulation):
    return 4 if modulation == "16qam" else 2


def bit_errors(sent, decided):
    diff = (np.asarray(sent) ^ np.asarray(decided)).astype(np.uint8)
    return int(np.unpackbits(diff[:, None], axis=1).sum())


def known_carrier_chain(esn0_db, modulation, count, rng):
    """Cartesian decisions with the carrier known, then differential decoding."""
    nibbles = rng.integers(0, 16 if modulation == "16qam" else 4, count)
    symbols, _ = transmit(nibbles, modulation)
    sigma = np.sqrt(10 ** (-esn0_db / 10) / 2)
    received = symbols + sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    points = constellation(modulation)
    nearest = np.argmin(np.abs(received[:, None] - points[None, :]), axis=1)
    quadrants = nearest // 4
    rings = nearest % 4
    steps = (quadrants - np.concatenate(([0], quadrants[:-1]))) % 4
    decided = (rings << 2 | GRAY[steps]) if modulation == "16qam" else GRAY[steps]
    errors = bit_errors(nibbles[1:], decided[1:])
    return errors / ((count - 1) * bits_per_symbol(modulation))


def pam4_transitions(esn0_db):
    """P(decided level | sent level) per dimension of square 16-QAM, levels -3 -1 1 3."""
    d = np.sqrt(1 / 10)
    sigma = np.sqrt(10 ** (-esn0_db / 10) / 2)
    levels = np.array([-3, -1, 1, 3]) * d
    edges = np.array([-np.inf, -2 * d, 0, 2 * d, np.inf])
    cdf = lambda x: 0.5 * erfc(-x / (np.sqrt(2) * sigma))
    table = np.zeros((4, 4))
    for sent in range(4):
        for decided in range(4):
            table[sent, decided] = cdf(edges[decided + 1] - levels[sent]) - cdf(edges[decided] - levels[sent])
    return table


def theory_ber(esn0_db, modulation):
    """Exact BER of Cartesian decisions with differential quadrant decoding in AWGN."""
    points = constellation(modulation)
    if modulation == "qpsk":
        sigma = np.sqrt(10 ** (-esn0_db / 10) / 2)
        p = 0.5 * erfc((1 / np.sqrt(2)) / (np.sqrt(2) * sigma))
        level_table = np.array([[1 - p, p], [p, 1 - p]])
        level_of = lambda z: (0 if z.real < 0 else 1, 0 if z.imag < 0 else 1)
        grid = [-1, 1]
    else:
        level_table = pam4_transitions(esn0_db)
        d = np.sqrt(1 / 10)
        level_of = lambda z: (int(round((z.real / d + 3) / 2)), int(round((z.imag / d + 3) / 2)))
        grid = [-3, -1, 1, 3]
    # decision distribution of each sent point over all points
    index_of = {}
    for index, point in enumerate(points):
        index_of[level_of(point)] = index
    decide = np.zeros((16, 16))
    for sent, point in enumerate(points):
        li, lq = level_of(point)
        for di in range(len(grid)):
            for dq in range(len(grid)):
                decide[sent, index_of[(di, dq)]] += level_table[li, di] * level_table[lq, dq]
    weights = 1 / 16
    ring_errors = 0.0
    step_errors = 0.0
    quadrant_prob = np.zeros((16, 4))
    for sent in range(16):
        for decided in range(16):
            quadrant_prob[sent, decided // 4] += decide[sent, decided]
            if modulation == "16qam":
                ring_errors += weights * decide[sent, decided] * bin((sent % 4) ^ (decided % 4)).count("1")
    for previous in range(16):
        for sent in range(16):
            true_step = (sent // 4 - previous // 4) % 4
            for q_prev in range(4):
                for q_now in range(4):
                    step = (q_now - q_prev) % 4
                    flips = bin(GRAY[step] ^ GRAY[true_step]).count("1")
                    step_errors += (weights * weights * quadrant_prob[previous, q_prev]
                                    * quadrant_prob[sent, q_now] * flips)
    return (ring_errors + step_errors) / bits_per_symbol(modulation)


def snr_ref(modulation, target=1e-3):
    """Es/N0 in dB at which the theory gives the target BER."""
    low, high = 0.0, 30.0
    for _ in range(60):
        middle = (low + high) / 2
        if theory_ber(middle, modulation) > target:
            low = middle
        else:
            high = middle
    return (low + high) / 2


def channel(nibbles, modulation, esn0_db, rng, offset=0.0, chirp=0.0, linewidth=0.0, phase=0.0):
    """AWGN, static offset and linear sweep in Rs units, Wiener phase noise (linewidth * T)."""
    symbols, _ = transmit(nibbles, modulation)
    count = len(symbols)
    k = np.arange(count)
    carrier = 2 * np.pi * (offset * k + 0.5 * chirp * k * k) + phase
    if linewidth > 0:
        carrier = carrier + np.cumsum(rng.standard_normal(count) * np.sqrt(2 * np.pi * linewidth))
    sigma = np.sqrt(10 ** (-esn0_db / 10) / 2)
    noise = sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    return symbols * np.exp(1j * carrier) + noise


def fold(angle, period=np.pi / 2):
    return (angle + period / 2) % period - period / 2


def ring_of(magnitude, folded, modulation):
    """Cartesian ring rule of square 16-QAM in the frame of the folded phase; 0 inner 1 middle 2 outer."""
    if modulation == "qpsk":
        return np.full(np.shape(magnitude), 2)
    d = np.sqrt(1 / 10)
    alpha = np.pi / 4 + folded
    coordinate_max = magnitude * np.maximum(np.abs(np.cos(alpha)), np.abs(np.sin(alpha)))
    coordinate_min = magnitude * np.minimum(np.abs(np.cos(alpha)), np.abs(np.sin(alpha)))
    return np.where(coordinate_max < 2 * d, 0, np.where(coordinate_min >= 2 * d, 2, 1))


# middle-ring pairs count only within this distance of the reference, which keeps pairs of the
# same sub-point and drops those of opposite sub-points, 36.87 degrees away after the fold
MIDDLE_WINDOW = 3072 / 16384 * np.pi / 2


def gear_gains(beat, gains):
    """Gain pair (a, b) of a loop at a beat; gains = (acq_kw, acq_kr, trk_kw, trk_kr, gear_len)."""
    acq_kw, acq_kr, trk_kw, trk_kr, gear_len = gains
    gear = sum(1 for i in range(15) if min(beat, 65535) >= gear_len << i)
    return 2.0 ** -min(acq_kw + gear, trk_kw), 2.0 ** -min(acq_kr + 2 * gear, trk_kr)


# gains of the two loops after reset in the continuous build
REFERENCE_GAINS = (2, 6, 7, 15, 64)
APPLIED_GAINS = (1, 3, 9, 19, 16)
TRACK_LAG = 13
# weights of outer-outer and outer-inner 16-QAM pairs; inner-inner pairs weigh 1
PAIR_WEIGHTS = (4, 2)


def tracker(received, modulation, lanes=48, reference=REFERENCE_GAINS, applied=APPLIED_GAINS, w0=0.0,
            bypass=False, middle=True, window=MIDDLE_WINDOW, lag=TRACK_LAG, refolds=1, weights=PAIR_WEIGHTS):
    """The block's frequency tracker in floating point; returns the derotated phases.

    The reference loop sets the fold reference from its state lag beats back, the applied loop on
    the same measurement derotates each beat after taking that beat's own measurement. A beat
    without a diagonal pair measures on its middle-ring pairs instead, when middle is set.
    """
    count = len(received) // lanes * lanes
    phase = np.angle(received[:count])
    magnitude = np.abs(received[:count])
    if modulation == "16qam":
        d = np.sqrt(1 / 10)
        tentative = np.where(magnitude < 2.288 * d, 0, np.where(magnitude >= 3.703 * d, 2, 1))
        diagonal = tentative != 1
        outer = tentative == 2
    else:
        diagonal = np.ones(count, bool)
        outer = np.zeros(count, bool)
    centre = ~diagonal & (magnitude > 0) if middle and modulation == "16qam" else np.zeros(count, bool)
    step = np.diff(phase, prepend=0.0)
    previous = lambda flags: np.concatenate(([False], flags[:-1]))
    pair = diagonal & previous(diagonal)
    middle_pair = centre & previous(centre)
    outer_count = outer.astype(int) + previous(outer).astype(int)
    pair_weight = np.where(outer_count == 2, weights[0], np.where(outer_count == 1, weights[1], 1))
    beats = count // lanes
    w_hist, r_hist = {}, {}
    state = {"reference": [w0, 0.0], "applied": [w0, 0.0]}
    applied_frequency = np.zeros(beats)
    applied_rate = np.zeros(beats)
    for n in range(beats):
        if bypass:
            continue
        ref = w_hist.get(n - lag, w0) + (lag - 1) * r_hist.get(n - lag, 0.0)
        beat = slice(n * lanes, (n + 1) * lanes)
        mask = pair[beat]
        weight = pair_weight[beat]
        if not mask.any():
            residual = fold(step[beat] - 2 * np.pi * ref)
            mask = middle_pair[beat] & (np.abs(residual) < window)
            weight = np.ones(lanes)
        measured = None
        if mask.any():
            residual = fold(step[beat][mask] - 2 * np.pi * ref)
            weight = weight[mask]
            mean = np.sum(weight * residual) / np.sum(weight)
            for _ in range(refolds):
                mean = mean + np.sum(weight * fold(residual - mean)) / np.sum(weight)
            measured = ref + mean / (2 * np.pi)
        for name, gains in (("reference", reference), ("applied", applied)):
            w_prev, r_prev = state[name]
            a, b = gear_gains(n, gains)
            innovation = 0.0 if measured is None else measured - w_prev
            if name == "applied":
                applied_frequency[n] = w_prev + a * innovation
                applied_rate[n] = r_prev + b * innovation
            state[name] = [w_prev + r_prev + a * innovation, r_prev + b * innovation]
        w_hist[n], r_hist[n] = state["reference"]
    ramp = np.zeros(count)
    base = 0.0
    lane = np.arange(lanes)
    for n in range(beats):
        # second-order ramp: the frequency applies at the centre of the beat's pairs
        ramp[n * lanes:(n + 1) * lanes] = (base + lane * applied_frequency[n]
                                           + applied_rate[n] * lane * (lane - lanes + 2) / (2 * lanes))
        base += lanes * applied_frequency[n] + applied_rate[n]
    return np.angle(np.exp(1j * (phase - 2 * np.pi * ramp))), magnitude


RING_BITS = {0: 0, 2: 3}


SERIAL_WEIGHTS = {"16qam": (1.0, 5.0, 9.0), "qpsk": (1.0, 1.0, 1.0)}


def serial_msdd(psi, magnitude, modulation, length):
    """Serial polar MSDD whose final decisions chain symbol by symbol; returns decided nibbles.

    The carrier estimate modulo a quadrant moves from the estimate of the previous symbol by the
    weighted mean of the folded decided phases of the L previous symbols, and the quadrant comes
    from the decided phase of the previous symbol.
    """
    count = len(psi)
    weights = np.array(SERIAL_WEIGHTS[modulation])
    offset = np.arctan(3) - np.pi / 4
    x = np.zeros(count)
    ring = np.zeros(count, int)
    nibbles = np.zeros(count, int)
    estimate = 0.0
    for k in range(count):
        if k == 0:
            reference = 0.0
        else:
            taps = np.arange(max(0, k - length), k)
            tap_weights = weights[ring[taps]]
            estimate = estimate + np.sum(tap_weights * fold(x[taps] - estimate)) / np.sum(tap_weights)
            reference = x[k - 1] + fold(estimate - x[k - 1])
        differential = psi[k] - reference
        folded = fold(differential)
        ring[k] = int(ring_of(magnitude[k], folded, modulation))
        sub = 0.0
        ring_bits = RING_BITS.get(ring[k], 0)
        if ring[k] == 1:
            sub = offset if folded >= 0 else -offset
            ring_bits = 1 if folded >= 0 else 2
        step = int(np.round((differential - sub) / (np.pi / 2))) % 4
        x[k] = psi[k] - sub
        nibbles[k] = (ring_bits << 2 | GRAY[step]) if modulation == "16qam" else GRAY[step]
    return nibbles


def genie_serial(received, symbols, modulation, length):
    """Serial detector whose reference is built from the true symbols; returns decided nibbles.

    The reference of symbol k is the phase of the sum of r(k-i) conj(s(k-i)) over the L previous
    symbols, which weights each by its power, turned by the true phase of s(k-1). Symbol k is
    decided against it by the Cartesian rule, and its quadrant step is taken against the true
    quadrant of symbol k-1.
    """
    count = len(received)
    products = np.concatenate(([0], np.cumsum(received * np.conj(symbols))))
    k = np.arange(count)
    carrier = products[k] - products[np.maximum(0, k - length)]
    carrier[0] = 1.0
    turned = received * np.exp(-1j * np.angle(carrier))
    points = constellation(modulation)
    nearest = np.argmin(np.abs(turned[:, None] - points[None, :]), axis=1)
    true_quadrants = np.argmin(np.abs(symbols[:, None] - points[None, :]), axis=1) // 4
    steps = (nearest // 4 - np.concatenate(([0], true_quadrants[:-1]))) % 4
    rings = nearest % 4
    return (rings << 2 | GRAY[steps]) if modulation == "16qam" else GRAY[steps]


def genie_errors(esn0_db, modulation, length, count, rng, skip=48 * 80):
    """Bit errors and bits counted of the genie-aided serial detector at zero offset."""
    nibbles = rng.integers(0, 16 if modulation == "16qam" else 4, count)
    symbols, _ = transmit(nibbles, modulation)
    received = channel(nibbles, modulation, esn0_db, rng)
    decided = genie_serial(received, symbols, modulation, length)
    return bit_errors(nibbles[skip:], decided[skip:]), (count - skip) * bits_per_symbol(modulation)


def serial_ber(esn0_db, modulation, length, count, rng, bypass=True, **channel_args):
    nibbles = rng.integers(0, 16 if modulation == "16qam" else 4, count)
    received = channel(nibbles, modulation, esn0_db, rng, **channel_args)
    psi, magnitude = tracker(received, modulation, bypass=bypass)
    decided = serial_msdd(psi, magnitude, modulation, length)
    used = len(decided)
    skip = 48 * 80
    return bit_errors(nibbles[skip:used], decided[skip:used]) / ((used - skip) * bits_per_symbol(modulation))


def serial_msdd_scalar(psi, magnitude, modulation, length):
    """serial_msdd on Python floats, for long runs; its decisions must equal serial_msdd's."""
    import math

    qam = modulation == "16qam"
    weights = SERIAL_WEIGHTS[modulation]
    offset = math.atan(3) - math.pi / 4
    quarter = math.pi / 2
    eighth = math.pi / 4
    d = math.sqrt(1 / 10)
    psi = [float(value) for value in psi]
    magnitude = [float(value) for value in magnitude]
    count = len(psi)
    x = [0.0] * count
    ring = [0] * count
    nibbles = np.zeros(count, int)
    gray = [int(value) for value in GRAY]
    estimate = 0.0
    for k in range(count):
        if k == 0:
            reference = 0.0
        else:
            total = 0.0
            weighted = 0.0
            for i in range(max(0, k - length), k):
                weight = weights[ring[i]]
                total += weight
                weighted += weight * ((x[i] - estimate + eighth) % quarter - eighth)
            estimate = estimate + weighted / total
            anchor = x[k - 1]
            reference = anchor + ((estimate - anchor + eighth) % quarter - eighth)
        differential = psi[k] - reference
        folded = (differential + eighth) % quarter - eighth
        if qam:
            alpha = eighth + folded
            c = abs(math.cos(alpha))
            s = abs(math.sin(alpha))
            coordinate_max = magnitude[k] * max(c, s)
            coordinate_min = magnitude[k] * min(c, s)
            ring_k = 0 if coordinate_max < 2 * d else (2 if coordinate_min >= 2 * d else 1)
        else:
            ring_k = 2
        ring[k] = ring_k
        sub = 0.0
        ring_bits = RING_BITS.get(ring_k, 0)
        if ring_k == 1:
            sub = offset if folded >= 0 else -offset
            ring_bits = 1 if folded >= 0 else 2
        step = int(round((differential - sub) / quarter)) % 4
        x[k] = psi[k] - sub
        nibbles[k] = (ring_bits << 2 | gray[step]) if qam else gray[step]
    return nibbles


def serial_errors(esn0_db, modulation, length, count, rng, skip=48 * 80, detector=None, **channel_args):
    """Bit errors and bits counted of the serial chain with the tracker bypassed."""
    detector = detector or serial_msdd_scalar
    nibbles = rng.integers(0, 16 if modulation == "16qam" else 4, count)
    received = channel(nibbles, modulation, esn0_db, rng, **channel_args)
    psi, magnitude = tracker(received, modulation, bypass=True)
    decided = detector(psi, magnitude, modulation, length)
    used = len(decided)
    return bit_errors(nibbles[skip:used], decided[skip:used]), (used - skip) * bits_per_symbol(modulation)


def fold_bias(modulation, esn0_db, lag, folds, beats=3000, seed=5, lanes=48):
    """Mean error in Rs of the tracker's beat measurement folded about a reference lag Rs away.

    folds = 1 is the fold about the reference alone, 2 adds the fold about the beat's own first
    mean. The pairs and weights are those of the tracker.
    """
    rng = np.random.default_rng(seed)
    nibbles = rng.integers(0, 16 if modulation == "16qam" else 4, beats * lanes)
    received = channel(nibbles, modulation, esn0_db, rng, offset=lag)
    magnitude = np.abs(received)
    if modulation == "16qam":
        d = np.sqrt(1 / 10)
        tentative = np.where(magnitude < 2.288 * d, 0, np.where(magnitude >= 3.703 * d, 2, 1))
        diagonal = tentative != 1
        outer = tentative == 2
    else:
        diagonal = np.ones(len(received), bool)
        outer = np.zeros(len(received), bool)
    step = np.diff(np.angle(received), prepend=0.0)
    previous = lambda flags: np.concatenate(([False], flags[:-1]))
    pair = diagonal & previous(diagonal)
    outer_count = outer.astype(int) + previous(outer).astype(int)
    weights = np.where(outer_count == 2, PAIR_WEIGHTS[0], np.where(outer_count == 1, PAIR_WEIGHTS[1], 1))
    means = []
    for n in range(1, beats):
        beat = slice(n * lanes, (n + 1) * lanes)
        mask = pair[beat]
        residual = fold(step[beat][mask])
        weight = weights[beat][mask]
        mean = np.sum(weight * residual) / np.sum(weight)
        for _ in range(folds - 1):
            mean = mean + np.sum(weight * fold(residual - mean)) / np.sum(weight)
        means.append(mean)
    return np.mean(means) / (2 * np.pi) - lag


def sweep_transient(rate_per_beat, reference=REFERENCE_GAINS, applied=APPLIED_GAINS, lag=TRACK_LAG,
                    beats=3000, tolerance=0.008):
    """Both loops on an exact measurement of a sweep from beat 0, from W0 = R0 = 0.

    Returns the peak error of the applied frequency and its beat, the beats on which it exceeds
    the tolerance, and the peak lag of the fold reference and its beat.
    """
    state = {"reference": [0.0, 0.0], "applied": [0.0, 0.0]}
    history = {}
    peak_applied, peak_reference, over = (0.0, 0), (0.0, 0), []
    for n in range(beats):
        measured = rate_per_beat * (n + 23 / 48)
        w_old, r_old = history.get(n - lag, (0.0, 0.0))
        ref = w_old + (lag - 1) * r_old
        for name, gains in (("reference", reference), ("applied", applied)):
            w_prev, r_prev = state[name]
            a, b = gear_gains(n, gains)
            innovation = measured - w_prev
            if name == "applied":
                error = abs(w_prev + a * innovation - measured)
                if error > peak_applied[0]:
                    peak_applied = (error, n)
                if error > tolerance:
                    over.append(n)
            state[name] = [w_prev + r_prev + a * innovation, r_prev + b * innovation]
        history[n] = tuple(state["reference"])
        if abs(ref - measured) > peak_reference[0]:
            peak_reference = (abs(ref - measured), n)
    return peak_applied, over, peak_reference

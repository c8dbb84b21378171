#!/usr/bin/env python3
"""Measure the performance figures on the bit-exact model and check them against the targets."""

import argparse
import math
import os
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "scripts"))
import pcr_float  # noqa: E402
from jobslots import Slots  # noqa: E402

MODULATIONS = ("qam16", "qpsk")
FLOAT_NAME = {"qam16": "16qam", "qpsk": "qpsk"}
LABEL = {"qam16": "16-QAM", "qpsk": "QPSK"}
SNR_REF_SPEC = {"qam16": 16.97, "qpsk": 10.35}

TARGET_BER = 1e-3
SKIP_BEATS = 128
LANES = 48
SYMBOL_RATE = 28.8e9

# beats per bit-exact point, about 3.1 million bits after the skip for both modulations
POINT_BEATS = {"qam16": 8192, "qpsk": 16384}
# symbols per serial point, about one million bits
SERIAL_SYMBOLS = {"qam16": 1 << 18, "qpsk": 1 << 19}

PENALTY_LIMIT_DB = 0.5
CAPTURE_RATIO = 2.0
CAPTURE_OFFSETS = [round(0.02 * step, 2) for step in range(-6, 7)]
CAPTURE_CENTRES = (0.0, 0.3)
CAPTURE_LOCK_RS = 0.01
CHIRP_HZ_PER_S = 80e9 / 1e-6
CHIRP_SYMBOLS = 1 << 20
CHIRP_LINEWIDTH_HZ = 100e3
CHIRP_RUN_LIMIT = 16
# 64 seeds in both directions, 128 sweeps per modulation
CHIRP_SEEDS = tuple(range(7, 71))
REVIEW_BER = 2e-3
SEED = 7

# burst build: payload of every burst from its symbol 0, offsets in the cycle 0, +step, 0, -step
BURST_PAYLOAD = 4096
BURST_GUARD = 192
ACQUISITION_BER = 2e-3
ACQUISITION_STEP_RS = 0.2
ACQUISITION_BURSTS = 128
ACQUISITION_SEEDS = (7, 8)
BURST_CAPTURE_OFFSETS = [round(0.05 * step, 2) for step in range(-5, 6)]
BURST_CAPTURE_BURSTS = 32
# swept bursts: 64 per seed and direction, 768 per modulation and rate
BURST_CHIRP_RATES = (20e9 / 1e-6, 40e9 / 1e-6, CHIRP_HZ_PER_S)
BURST_CHIRP_SEEDS = tuple(range(7, 13))
BURST_CHIRP_BURSTS = 64
LONG_BURST_PAYLOAD = (1 << 20) - 1
LONG_BURST_SEEDS = (7, 8, 9, 10)

# CTRL.RATE_SEED of every burst run, clear as it resets unless --rate-seed is given
RATE_SEED = False


# model runs of one target that may go side by side, set by --jobs
JOBS = 1


class Miss(Exception):
    pass


def run_all(function, calls):
    """Run independent points side by side and return their results in the order of the calls."""
    if JOBS <= 1:
        return [function(*args, **settings) for args, settings in calls]
    slots = Slots()

    def one(args, settings):
        with slots.slot():
            return function(*args, **settings)

    with ThreadPoolExecutor(max_workers=JOBS) as pool:
        futures = [pool.submit(one, args, settings) for args, settings in calls]
        return [future.result() for future in futures]


def run_driver(driver, modulation, esn0_db, beats, seed=SEED, lsel=3, bypass=False, offset=0.0,
               init_offset=0.0, chirp=0.0, linewidth=0.0, skip=SKIP_BEATS):
    command = [driver, "-m", modulation, "-l", str(lsel), "-e", f"{esn0_db:.4f}", "-f", repr(offset),
               "-i", repr(init_offset), "-c", repr(chirp), "-w", repr(linewidth), "-n", str(beats),
               "-s", str(skip), "-S", str(seed)]
    if bypass:
        command.append("-b")
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError(f"{' '.join(command)} exited with {result.returncode}: {result.stderr.strip()}")
    lines = result.stdout.strip().splitlines()
    if len(lines) != 1:
        raise RuntimeError(f"unexpected driver output: {result.stdout!r}")
    fields = {}
    for item in lines[0].split():
        key, separator, value = item.partition("=")
        if not separator:
            raise RuntimeError(f"unparsed driver field {item!r}")
        fields[key] = value
    for key in ("bits", "bit_errors", "longest_run", "longest_run_end", "longest_run_counted", "start_bits",
                "start_bit_errors", "known_bits", "known_bit_errors"):
        fields[key] = int(fields[key])
    for key in ("ber", "w_final_rs", "channel_frequency_rs", "known_ber", "start_ber"):
        fields[key] = float(fields[key])
    if fields["bits"] <= 0:
        raise RuntimeError("driver counted no bits")
    return fields


def run_burst(driver, modulation, esn0_db, bursts, seed=SEED, offset=0.0, step=0.0, payload=BURST_PAYLOAD,
              chirp=0.0, linewidth=0.0):
    command = [driver, "-B", "-m", modulation, "-e", f"{esn0_db:.4f}", "-f", repr(offset), "-d", repr(step),
               "-N", str(bursts), "-P", str(payload), "-G", str(BURST_GUARD), "-c", repr(chirp), "-w",
               repr(linewidth), "-S", str(seed)]
    if RATE_SEED:
        command.append("-R")
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError(f"{' '.join(command)} exited with {result.returncode}: {result.stderr.strip()}")
    lines = result.stdout.strip().splitlines()
    if len(lines) != 1:
        raise RuntimeError(f"unexpected driver output: {result.stdout!r}")
    fields = {}
    for item in lines[0].split():
        key, separator, value = item.partition("=")
        if not separator:
            raise RuntimeError(f"unparsed driver field {item!r}")
        fields[key] = value
    for key in ("bits", "bit_errors", "head_bits", "head_bit_errors", "longest_run", "longest_run_burst",
                "longest_run_index", "missed", "stray"):
        fields[key] = int(fields[key])
    for key in ("ber", "head_ber"):
        fields[key] = float(fields[key])
    fields["burst_runs"] = [int(run) for run in fields["burst_runs"].split(",")]
    if len(fields["burst_runs"]) != bursts:
        raise RuntimeError(f"driver gave {len(fields['burst_runs'])} burst runs for {bursts} bursts")
    if fields["bits"] <= 0:
        raise RuntimeError("driver counted no bits")
    return fields


def rate_seed_label():
    return "CTRL.RATE_SEED set" if RATE_SEED else "CTRL.RATE_SEED clear (reset value)"


def burst_faults(fields):
    """Bursts that did not deliver their whole payload, and payload lanes that matched no burst."""
    faults = []
    if fields["missed"]:
        faults.append(f"{fields['missed']} bursts without their whole payload")
    if fields["stray"]:
        faults.append(f"{fields['stray']} payload symbols outside any burst")
    return faults


def interpolate(points):
    """Es/N0 at TARGET_BER, log-linear between the closest points on either side."""
    above = [p for p in points if p[1] > TARGET_BER]
    below = [p for p in points if 0 < p[1] <= TARGET_BER]
    if not above or not below:
        raise RuntimeError("BER 1e-3 is not bracketed by measured points with errors")
    low = max(above, key=lambda p: p[0])
    high = min((p for p in below if p[0] > low[0]), key=lambda p: p[0], default=None)
    if high is None:
        raise RuntimeError("measured BER does not fall through 1e-3")
    slope = (math.log10(high[1]) - math.log10(low[1])) / (high[0] - low[0])
    return low[0] + (math.log10(TARGET_BER) - math.log10(low[1])) / slope


def threshold(measure, start, step=1.0, limit=12):
    """Walk in steps of one dB until BER 1e-3 is bracketed, halve the bracket twice, interpolate."""
    points = []
    bits = 0

    def point(esn0):
        nonlocal bits
        errors, counted = measure(esn0)
        bits = counted
        points.append((esn0, errors / counted, errors))
        return errors / counted

    esn0 = round(start * 4) / 4
    ber = point(esn0)
    direction = 1 if ber > TARGET_BER else -1
    for _ in range(limit):
        esn0 += direction * step
        if (point(esn0) > TARGET_BER) != (direction > 0):
            break
    else:
        raise RuntimeError(f"BER 1e-3 not reached within {limit} dB of {start:.2f} dB")
    for _ in range(2):
        low = max(p[0] for p in points if p[1] > TARGET_BER)
        high = min(p[0] for p in points if p[1] <= TARGET_BER and p[0] > low)
        point((low + high) / 2)
    return interpolate(points), sorted(points), bits


def bit_exact_measure(driver, modulation, **settings):
    def measure(esn0):
        fields = run_driver(driver, modulation, esn0, POINT_BEATS[modulation], **settings)
        return fields["bit_errors"], fields["bits"]
    return measure


def serial_measure(modulation, length):
    def measure(esn0):
        rng = np.random.default_rng([SEED, length, int(round(esn0 * 100))])
        return pcr_float.serial_errors(esn0, FLOAT_NAME[modulation], length, SERIAL_SYMBOLS[modulation], rng)
    return measure


def wrapped(frequency):
    return (frequency + 0.5) % 1.0 - 0.5


def snr_ref(modulation):
    return pcr_float.snr_ref(FLOAT_NAME[modulation])


def format_points(points):
    return ", ".join(f"{esn0:.2f} dB {ber:.3e}" for esn0, ber, _ in points)


# targets

def target_theory(driver):
    misses = []
    print("reference Es/N0 at BER 1e-3 (theory of differentially decoded Cartesian decisions)")
    print(f"{'modulation':<10} {'SNR_ref':>8} {'stated':>7} {'MC chain BER':>13} {'C channel BER':>14} "
          f"{'theory BER':>11} {'bits':>9}")
    for modulation in MODULATIONS:
        reference = snr_ref(modulation)
        rng = np.random.default_rng([SEED, 1])
        count = 1 << 20
        chain = pcr_float.known_carrier_chain(reference, FLOAT_NAME[modulation], count, rng)
        chain_bits = (count - 1) * pcr_float.bits_per_symbol(FLOAT_NAME[modulation])
        fields = run_driver(driver, modulation, reference, POINT_BEATS[modulation], bypass=True)
        theory = pcr_float.theory_ber(reference, FLOAT_NAME[modulation])
        print(f"{LABEL[modulation]:<10} {reference:8.3f} {SNR_REF_SPEC[modulation]:7.2f} {chain:13.3e} "
              f"{fields['known_ber']:14.3e} {theory:11.3e} {fields['known_bits']:9d}")
        if abs(reference - SNR_REF_SPEC[modulation]) > 0.01:
            misses.append(f"{LABEL[modulation]} SNR_ref {reference:.3f} dB differs from {SNR_REF_SPEC[modulation]} dB")
        # four standard deviations, with errors taken to come in independent events of three bits
        spread = 4 * math.sqrt(3 * TARGET_BER / chain_bits)
        if abs(chain - theory) > spread:
            misses.append(f"{LABEL[modulation]} Monte Carlo chain BER {chain:.3e} is not within {spread:.1e} of theory")
        # the C channel quantizes to 10 bits, allow 0.1 dB of implementation loss
        upper = pcr_float.theory_ber(reference - 0.1, FLOAT_NAME[modulation])
        lower = pcr_float.theory_ber(reference + 0.1, FLOAT_NAME[modulation])
        if not lower <= fields["known_ber"] <= upper:
            misses.append(f"{LABEL[modulation]} C channel known-carrier BER {fields['known_ber']:.3e} "
                          f"outside {lower:.3e} .. {upper:.3e}")
    return misses


def penalty_rows(driver, modulation):
    rows = []
    start = snr_ref(modulation) + 3.0
    for lsel in (3, 2, 1, 0):
        bypass, bypass_points, bits = threshold(
            bit_exact_measure(driver, modulation, lsel=lsel, bypass=True), start)
        tracked, tracked_points, _ = threshold(bit_exact_measure(driver, modulation, lsel=lsel), bypass)
        start = bypass
        rows.append((lsel, bypass, bypass_points, bits, tracked, tracked_points))
    return rows


def target_penalty(driver):
    misses = []
    print("tracker penalty at BER 1e-3, zero offset, bit-exact model")
    print(f"{'modulation':<10} {'L':>2} {'bypass':>8} {'tracker':>8} {'penalty':>8} {'limit':>6} {'bits/point':>11}")
    # each modulation walks its own chain of thresholds, so the two chains run side by side
    chains = run_all(penalty_rows, [((driver, modulation), {}) for modulation in MODULATIONS])
    for modulation, rows in zip(MODULATIONS, chains):
        for lsel, bypass, bypass_points, bits, tracked, tracked_points in rows:
            length = 1 << lsel
            penalty = tracked - bypass
            print(f"{LABEL[modulation]:<10} {length:2d} {bypass:8.2f} {tracked:8.2f} {penalty:8.2f} "
                  f"{PENALTY_LIMIT_DB:6.1f} {bits:11d}")
            print(f"  bypass points: {format_points(bypass_points)}")
            print(f"  tracker points: {format_points(tracked_points)}")
            if penalty > PENALTY_LIMIT_DB:
                misses.append(f"{LABEL[modulation]} L = {length} tracker penalty {penalty:.2f} dB exceeds "
                              f"{PENALTY_LIMIT_DB} dB by {penalty - PENALTY_LIMIT_DB:.2f} dB")
    return misses


def target_capture(driver):
    misses = []
    calls = []
    for modulation in MODULATIONS:
        esn0 = snr_ref(modulation) + 1.0
        calls.append(((driver, modulation, esn0, POINT_BEATS[modulation]), {}))
        for centre in CAPTURE_CENTRES:
            for relative in CAPTURE_OFFSETS:
                calls.append(((driver, modulation, esn0, POINT_BEATS[modulation]),
                              {"offset": round(centre + relative, 4), "init_offset": centre}))
    results = iter(run_all(run_driver, calls))
    for modulation in MODULATIONS:
        esn0 = snr_ref(modulation) + 1.0
        reference = next(results)
        limit = CAPTURE_RATIO * reference["ber"]
        print(f"static offset capture, {LABEL[modulation]}, L = 8, {esn0:.2f} dB, first {SKIP_BEATS} beats skipped, "
              f"zero-offset BER {reference['ber']:.3e}, limit {limit:.3e}, {reference['bits']} bits per point")
        print(f"{'INIT_OFFSET':>11} {'offset':>8} {'BER':>10} {'ratio':>6} {'final w':>9} {'result':>6}")
        for centre in CAPTURE_CENTRES:
            for relative in CAPTURE_OFFSETS:
                offset = round(centre + relative, 4)
                fields = next(results)
                locked = abs(wrapped(fields["w_final_rs"] - offset)) <= CAPTURE_LOCK_RS
                good = fields["ber"] <= limit and locked
                print(f"{centre:11.2f} {offset:8.3f} {fields['ber']:10.3e} {fields['ber'] / reference['ber']:6.2f} "
                      f"{fields['w_final_rs']:9.5f} {'pass' if good else 'MISS':>6}")
                if not good:
                    misses.append(f"{LABEL[modulation]} offset {offset:+.3f} Rs about {centre:+.2f} Rs: BER "
                                  f"{fields['ber']:.3e} ({fields['ber'] / reference['ber']:.2f} times zero offset), "
                                  f"final w {fields['w_final_rs']:+.5f} Rs")
    return misses


def target_chirp(driver):
    misses = []
    beats = -(-CHIRP_SYMBOLS // LANES) + 1
    directions = (CHIRP_HZ_PER_S, -CHIRP_HZ_PER_S)
    print(f"linear sweep of {CHIRP_HZ_PER_S / 1e15:.0f} GHz/us from symbol 0, {CHIRP_LINEWIDTH_HZ / 1e3:.0f} kHz "
          f"linewidth, L = 8, {beats - 1} beats ({(beats - 1) * LANES} symbols per polarization) from beat 1, "
          f"seeds {CHIRP_SEEDS[0]} to {CHIRP_SEEDS[-1]} upwards and downwards")
    calls = [((driver, modulation, snr_ref(modulation) + 1.0, beats),
              {"seed": seed, "chirp": chirp, "linewidth": CHIRP_LINEWIDTH_HZ})
             for modulation in MODULATIONS for seed in CHIRP_SEEDS for chirp in directions]
    results = iter(run_all(run_driver, calls))
    print(f"{'modulation':<10} {'Es/N0':>6} {'sweeps':>6} {'above limit':>11} {'longest run':>12} "
          f"{'after skip':>11} {'BER after skip':>20} {'w error':>8} {'bits':>8}")
    for modulation in MODULATIONS:
        esn0 = snr_ref(modulation) + 1.0
        sweeps = [(seed, "up" if chirp > 0 else "down", next(results))
                  for seed in CHIRP_SEEDS for chirp in directions]
        over = [sweep for sweep in sweeps if sweep[2]["longest_run"] > CHIRP_RUN_LIMIT]
        longest = max(fields["longest_run"] for _, _, fields in sweeps)
        after_skip = max(fields["longest_run_counted"] for _, _, fields in sweeps)
        bers = [fields["ber"] for _, _, fields in sweeps]
        error = max(abs(wrapped(fields["w_final_rs"] - fields["channel_frequency_rs"])) for _, _, fields in sweeps)
        print(f"{LABEL[modulation]:<10} {esn0:6.2f} {len(sweeps):6d} {len(over):11d} {longest:12d} {after_skip:11d} "
              f"{min(bers):9.3e}..{max(bers):9.3e} {error:8.5f} {sweeps[0][2]['start_bits']:8d}")
        for seed, direction, fields in over:
            print(f"  seed {seed} {direction}: longest run {fields['longest_run']} ending in beat "
                  f"{fields['longest_run_end'] // LANES}, longest after beat {SKIP_BEATS} "
                  f"{fields['longest_run_counted']}")
        if over:
            misses.append(f"{LABEL[modulation]}: {len(over)} of {len(sweeps)} sweeps made a run of symbol errors "
                          f"above {CHIRP_RUN_LIMIT}, longest {longest}")
    return misses


def target_lookahead(driver):
    # the scalar serial detector is used for the long runs, so it is first checked against serial_msdd
    for modulation in MODULATIONS:
        for lsel in range(4):
            length = 1 << lsel
            rng = np.random.default_rng([SEED, 99, length])
            count = 48 * 100
            nibbles = rng.integers(0, 16 if modulation == "qam16" else 4, count)
            esn0 = snr_ref(modulation)
            received = pcr_float.channel(nibbles, FLOAT_NAME[modulation], esn0, rng)
            psi, magnitude = pcr_float.tracker(received, FLOAT_NAME[modulation], bypass=True)
            slow = pcr_float.serial_msdd(psi, magnitude, FLOAT_NAME[modulation], length)
            fast = pcr_float.serial_msdd_scalar(psi, magnitude, FLOAT_NAME[modulation], length)
            if not np.array_equal(slow, fast):
                raise RuntimeError(f"scalar serial detector differs from serial_msdd ({LABEL[modulation]}, L = {length})")
    print("block detector against the serial detector with L taps at BER 1e-3, tracker bypassed, zero offset "
          "(below L = 8 the block windows are longer than L)")
    print(f"{'modulation':<10} {'L':>2} {'serial':>7} {'block':>7} {'penalty':>8} {'serial bits':>12} {'block bits':>11}")
    for modulation in MODULATIONS:
        for lsel in range(4):
            length = 1 << lsel
            serial, serial_points, serial_bits = threshold(serial_measure(modulation, length), snr_ref(modulation) + 1)
            block, block_points, block_bits = threshold(
                bit_exact_measure(driver, modulation, lsel=lsel, bypass=True), serial + 1)
            print(f"{LABEL[modulation]:<10} {length:2d} {serial:7.2f} {block:7.2f} {block - serial:8.2f} "
                  f"{serial_bits:12d} {block_bits:11d}")
            print(f"  serial points: {format_points(serial_points)}")
            print(f"  block points: {format_points(block_points)}")
    return None


def genie_measure(modulation, length):
    def measure(esn0):
        rng = np.random.default_rng([SEED, 77, length, int(round(esn0 * 100))])
        return pcr_float.genie_errors(esn0, FLOAT_NAME[modulation], length, SERIAL_SYMBOLS[modulation], rng)
    return measure


def target_genie(driver):
    print("genie-aided serial detector, reference from the true symbols, L = 8, zero offset")
    print(f"{'modulation':<10} {'SNR_ref':>8} {'BER at SNR_ref':>15} {'Es/N0 at 1e-3':>14} {'bits/point':>11}")
    for modulation in MODULATIONS:
        reference = snr_ref(modulation)
        measure = genie_measure(modulation, 8)
        errors, bits = measure(reference)
        figure, points, _ = threshold(measure, reference)
        print(f"{LABEL[modulation]:<10} {reference:8.2f} {errors / bits:15.3e} {figure:14.2f} {bits:11d}")
        print(f"  points: {format_points(points)}")
    print("BER at SNR_ref along the chain, L = 8, zero offset")
    print(f"{'modulation':<10} {'genie':>10} {'serial':>10} {'block':>10} {'tracking':>10}")
    for modulation in MODULATIONS:
        reference = snr_ref(modulation)
        errors, bits = genie_measure(modulation, 8)(reference)
        serial_errors, serial_bits = serial_measure(modulation, 8)(reference)
        block = run_driver(driver, modulation, reference, POINT_BEATS[modulation], bypass=True)
        tracking = run_driver(driver, modulation, reference, POINT_BEATS[modulation])
        print(f"{LABEL[modulation]:<10} {errors / bits:10.3e} {serial_errors / serial_bits:10.3e} "
              f"{block['ber']:10.3e} {tracking['ber']:10.3e}")
    return None


def target_review(driver):
    esn0 = snr_ref("qam16")
    fields = run_driver(driver, "qam16", esn0, POINT_BEATS["qam16"])
    bypassed = run_driver(driver, "qam16", esn0, POINT_BEATS["qam16"], bypass=True)
    print(f"16-QAM, L = 8, zero offset, tracker on, {esn0:.2f} dB (SNR_ref), first {SKIP_BEATS} beats skipped; "
          f"the tracker's share is the BER over that of the bypassed block on the same symbols")
    print(f"{'BER':>10} {'target':>8} {'bypassed':>9} {'share':>6} {'known carrier':>14} {'bits':>9}")
    print(f"{fields['ber']:10.3e} {REVIEW_BER:8.1e} {bypassed['ber']:9.3e} {fields['ber'] / bypassed['ber']:6.3f} "
          f"{fields['known_ber']:14.3e} {fields['bits']:9d}")
    if fields["ber"] > REVIEW_BER:
        return [f"16-QAM BER {fields['ber']:.3e} at SNR_ref is {fields['ber'] / REVIEW_BER:.2f} times the "
                f"burst acquisition target {REVIEW_BER:.0e}"]
    return []


def target_acquisition(driver):
    misses = []
    print(f"burst payload BER from payload symbol 0 at SNR_ref, {ACQUISITION_BURSTS} bursts of {BURST_PAYLOAD} "
          f"symbols per seed, guard {BURST_GUARD}, offsets 0, +{ACQUISITION_STEP_RS}, 0, -{ACQUISITION_STEP_RS} Rs "
          f"in turn, L = 8, gains at their reset values, {rate_seed_label()}")
    print(f"{'modulation':<10} {'Es/N0':>6} {'seed':>4} {'BER':>10} {'first 1024':>11} {'limit':>8} {'missed':>6} "
          f"{'bits':>9}")
    calls = [((driver, modulation, snr_ref(modulation), ACQUISITION_BURSTS),
              {"seed": seed, "step": ACQUISITION_STEP_RS})
             for modulation in MODULATIONS for seed in ACQUISITION_SEEDS]
    results = iter(run_all(run_burst, calls))
    for modulation in MODULATIONS:
        esn0 = snr_ref(modulation)
        for seed in ACQUISITION_SEEDS:
            fields = next(results)
            print(f"{LABEL[modulation]:<10} {esn0:6.2f} {seed:4d} {fields['ber']:10.3e} {fields['head_ber']:11.3e} "
                  f"{ACQUISITION_BER:8.1e} {fields['missed']:6d} {fields['bits']:9d}")
            faults = burst_faults(fields)
            if fields["ber"] > ACQUISITION_BER:
                faults.append(f"BER {fields['ber']:.3e} exceeds {ACQUISITION_BER:.0e}")
            misses += [f"{LABEL[modulation]} seed {seed}: {fault}" for fault in faults]
    return misses


def target_burst_capture(driver):
    misses = []
    calls = []
    for modulation in MODULATIONS:
        esn0 = snr_ref(modulation) + 1.0
        calls.append(((driver, modulation, esn0, BURST_CAPTURE_BURSTS), {}))
        calls += [((driver, modulation, esn0, BURST_CAPTURE_BURSTS), {"offset": offset})
                  for offset in BURST_CAPTURE_OFFSETS]
    results = iter(run_all(run_burst, calls))
    for modulation in MODULATIONS:
        esn0 = snr_ref(modulation) + 1.0
        reference = next(results)
        limit = CAPTURE_RATIO * reference["ber"]
        print(f"burst static offset capture, {LABEL[modulation]}, {esn0:.2f} dB, {BURST_CAPTURE_BURSTS} bursts of "
              f"{BURST_PAYLOAD} symbols per offset, zero-offset BER {reference['ber']:.3e}, limit {limit:.3e}, "
              f"{reference['bits']} bits per offset, {rate_seed_label()}")
        print(f"{'offset':>8} {'BER':>10} {'ratio':>6} {'missed':>6} {'result':>6}")
        for offset in BURST_CAPTURE_OFFSETS:
            fields = next(results)
            faults = burst_faults(fields)
            if fields["ber"] > limit:
                faults.append(f"BER {fields['ber']:.3e} is {fields['ber'] / reference['ber']:.2f} times zero offset")
            print(f"{offset:8.2f} {fields['ber']:10.3e} {fields['ber'] / reference['ber']:6.2f} {fields['missed']:6d} "
                  f"{'MISS' if faults else 'pass':>6}")
            misses += [f"{LABEL[modulation]} offset {offset:+.2f} Rs: {fault}" for fault in faults]
    return misses


def target_burst_chirp(driver):
    misses = []
    directions = (1.0, -1.0)
    print(f"swept bursts from the first preamble symbol, {CHIRP_LINEWIDTH_HZ / 1e3:.0f} kHz linewidth, "
          f"SNR_ref + 1 dB, L = 8, gains at their reset values, {rate_seed_label()}")
    print(f"{BURST_CHIRP_BURSTS} bursts of {BURST_PAYLOAD} payload symbols per seed and direction, seeds "
          f"{BURST_CHIRP_SEEDS[0]} to {BURST_CHIRP_SEEDS[-1]}, guard {BURST_GUARD}")
    short_calls = [((driver, modulation, snr_ref(modulation) + 1.0, BURST_CHIRP_BURSTS),
                    {"seed": seed, "chirp": sign * rate, "linewidth": CHIRP_LINEWIDTH_HZ})
                   for modulation in MODULATIONS for rate in BURST_CHIRP_RATES for seed in BURST_CHIRP_SEEDS
                   for sign in directions]
    long_calls = [((driver, modulation, snr_ref(modulation) + 1.0, 1),
                   {"seed": seed, "payload": LONG_BURST_PAYLOAD, "chirp": sign * CHIRP_HZ_PER_S,
                    "linewidth": CHIRP_LINEWIDTH_HZ})
                  for modulation in MODULATIONS for seed in LONG_BURST_SEEDS for sign in directions]
    results = iter(run_all(run_burst, short_calls + long_calls))
    print(f"{'modulation':<10} {'GHz/us':>6} {'bursts':>6} {'above limit':>11} {'share':>7} {'longest run':>12} "
          f"{'BER':>10} {'first 1024':>11} {'missed':>6}")
    for modulation in MODULATIONS:
        for rate in BURST_CHIRP_RATES:
            runs = [next(results) for _ in BURST_CHIRP_SEEDS for _ in directions]
            burst_runs = [run for fields in runs for run in fields["burst_runs"]]
            over = sum(run > CHIRP_RUN_LIMIT for run in burst_runs)
            bits = sum(fields["bits"] for fields in runs)
            ber = sum(fields["bit_errors"] for fields in runs) / bits
            head_ber = (sum(fields["head_bit_errors"] for fields in runs) /
                        sum(fields["head_bits"] for fields in runs))
            missed = sum(fields["missed"] for fields in runs)
            print(f"{LABEL[modulation]:<10} {rate / 1e15:6.0f} {len(burst_runs):6d} {over:11d} "
                  f"{over / len(burst_runs):7.2%} {max(burst_runs):12d} {ber:10.3e} {head_ber:11.3e} {missed:6d}")
            faults = [fault for fields in runs for fault in burst_faults(fields)]
            if over:
                faults.append(f"{over} of {len(burst_runs)} bursts made a run of symbol errors above "
                              f"{CHIRP_RUN_LIMIT}, longest {max(burst_runs)}")
            misses += [f"{LABEL[modulation]} {rate / 1e15:.0f} GHz/us: {fault}" for fault in faults]
    print(f"one burst of {LONG_BURST_PAYLOAD} payload symbols per seed and direction at "
          f"{CHIRP_HZ_PER_S / 1e15:.0f} GHz/us")
    print(f"{'modulation':<10} {'seed':>4} {'sweep':>6} {'longest run':>12} {'at symbol':>10} {'BER':>10} "
          f"{'first 1024':>11} {'missed':>6} {'bits':>8}")
    for modulation in MODULATIONS:
        for seed in LONG_BURST_SEEDS:
            for sign in directions:
                fields = next(results)
                direction = "up" if sign > 0 else "down"
                print(f"{LABEL[modulation]:<10} {seed:4d} {direction:>6} {fields['longest_run']:12d} "
                      f"{fields['longest_run_index']:10d} {fields['ber']:10.3e} {fields['head_ber']:11.3e} "
                      f"{fields['missed']:6d} {fields['bits']:8d}")
                faults = burst_faults(fields)
                if fields["longest_run"] > CHIRP_RUN_LIMIT:
                    faults.append(f"longest run of symbol errors {fields['longest_run']} exceeds {CHIRP_RUN_LIMIT}")
                misses += [f"{LABEL[modulation]} payload of {LONG_BURST_PAYLOAD} symbols, seed {seed}, sweep "
                           f"{direction}: {fault}" for fault in faults]
    return misses


TARGETS = {
    "theory": target_theory,
    "penalty": target_penalty,
    "capture": target_capture,
    "chirp": target_chirp,
    "lookahead": target_lookahead,
    "genie": target_genie,
    "review": target_review,
    "acquisition": target_acquisition,
    "burst_capture": target_burst_capture,
    "burst_chirp": target_burst_chirp,
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("target", choices=sorted(TARGETS))
    parser.add_argument("--driver", required=True, help="bit-exact model driver")
    parser.add_argument("--jobs", type=int, default=1, help="model runs side by side")
    parser.add_argument("--rate-seed", action="store_true",
                        help="run the burst targets with CTRL.RATE_SEED set instead of its reset value")
    args = parser.parse_args()
    global JOBS, RATE_SEED
    JOBS = max(1, args.jobs)
    RATE_SEED = args.rate_seed
    started = time.time()
    try:
        misses = TARGETS[args.target](os.path.abspath(args.driver))
    except RuntimeError as error:
        print(f"error: {args.target}: {error}", file=sys.stderr)
        print(f"TEST {args.target} FAILED")
        return 2
    elapsed = time.time() - started
    if misses is None:
        print(f"{args.target}: figures measured, no limit is stated, {elapsed:.0f} s")
        return 0
    for miss in misses:
        print(f"MISS: {miss}")
    print(f"{args.target}: {'target missed' if misses else 'target met'}, {elapsed:.0f} s")
    print(f"TEST {args.target} {'FAILED' if misses else 'PASSED'}")
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())

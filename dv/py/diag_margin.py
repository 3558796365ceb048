#!/usr/bin/env python3
# ============================================================================
# diag_margin.py : diagnostic threshold margins per segment
# ============================================================================

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import chan_gen as cg
import common as cm
import diag_expect as de

CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")
SETS = (("10g", False), ("5g", False), ("2g5", False), ("5g", True), ("2g5", True))
OHMS = (120.0, 80.0)
STEPS = 2                               # fault positions per tap
CUT_TAPS = 3                            # faults this close to the last tap are cut off

# ============================================================================
# Ideal taps
# ============================================================================


def taps_of(raw, gain, count):
    """Fe at unit gain of a raw grid response, echo at delay k - 6."""
    taps = np.zeros(count, dtype=np.int64)
    index = cm.OSR * (np.arange(count) - cm.CANC_LEAD)
    inside = (index >= 0) & (index < len(raw))
    taps[inside] = np.floor(gain * raw[index[inside]] * 65536.0 + 0.5).astype(np.int64)
    return taps


def origin_of(taps, rate):
    first, last = de.WINDOW[rate][:2]
    return max(range(first, max(first, last) + 1), key=lambda k: (abs(taps[k]), -k))


def segment_of(k, origin, ap):
    return min(7, (k - origin) >> de.SEG_SHIFT[ap])


# ============================================================================
# Terminated channels
# ============================================================================


def normal_peaks(rate, ap):
    """Largest scanned |Fe| per segment over the 30, 55 and 100 m channels."""
    count = cm.ECHO_TAPS[ap]
    skip = de.WINDOW[rate][2]
    largest = np.zeros(8)
    for length in cg.LENGTHS:
        case = cm.read_case(os.path.join(CASES, f"ch_{length}m_{rate}.txt"))
        for pair in range(cm.PAIRS):
            taps = de.ideal_taps(case, pair, count)
            origin = origin_of(taps, rate)
            for k in range(max(0, origin + skip), count):
                s = segment_of(k, origin, ap)
                largest[s] = max(largest[s], abs(taps[k]))
    return largest


# ============================================================================
# Faults placed over the reach
# ============================================================================


def fault_peaks(rate):
    """Peak |Fe| and its tap for every fault on every pair of the 30 m cable,
    placed every half tap from the first scanned tap to three taps before the
    last tap of the full build. The ap build takes the faults whose peak lies
    three taps or more before its own last tap."""
    channel = cg.Channel(30, rate)
    channel.set_gain()
    grid = channel.grid
    logs = [cg.cable_log(grid, p) for p in range(cm.PAIRS)]
    count = cm.ECHO_TAPS[False]
    skip = de.WINDOW[rate][2]
    metres = cg.VELOCITY * grid.symbol / 2.0
    end = (count - cm.CANC_LEAD + cg.FAULT_TAIL) * grid.symbol
    found = []

    # The pairs draw their reflections in turn from one generator, so pair p
    # starts after the draws of the pairs before it. The cut only drops the
    # near reflections, and echoes are kept per set of reflections left in.
    structure = np.arange(0.5, cg.STRUCT_DEPTH, 0.25)
    draws = len(cg.REFLECT_DIST[0]) + len(structure)
    cached = {}

    def echo_before(pair, cut):
        key = (pair, sum(d < cut for d in cg.REFLECT_DIST[pair]), int(np.sum(structure < cut)))
        if key not in cached:
            rng = np.random.default_rng(4242)
            for _ in range(pair * draws):
                rng.standard_normal()
            cached[key] = cg.echo_response(grid, pair, logs, rng, cut=cut)
        return cached[key]

    for pair in range(cm.PAIRS):
        plain = echo_before(pair, np.inf)
        if np.max(np.abs(plain - channel.echo_raw[pair])) > 1e-9 * np.max(np.abs(plain)):
            raise RuntimeError(f"{rate}: echo of pair {pair} differs from the channel generator")
        origin = origin_of(taps_of(plain, channel.gain, count), rate)
        first = origin + skip
        for position in np.arange(first, count - CUT_TAPS, 1.0 / STEPS):
            distance = (position - origin) * metres
            kinds = [cg.Fault(pair, "section", distance, ohms) for ohms in OHMS]
            kinds += [cg.Fault(pair, kind, distance) for kind in ("open", "short")]
            for fault in kinds:
                base = echo_before(pair, fault.cut())
                reflection = grid.to_time(grid.front * cg.fault_spectrum(grid, fault, logs))
                reflection = cg.taper(grid, reflection, end, cg.FAULT_TAPER * grid.symbol)
                taps = taps_of(base + reflection, channel.gain, count)
                near = int(np.floor(position))
                window = range(max(first, near - 1), min(count, near + 3))
                peak = max(window, key=lambda k: (abs(taps[k]), -k))
                group = "section" if fault.kind == "section" else "fault"
                found.append((group, pair, origin, peak, abs(int(taps[peak]))))
    return found


# ============================================================================
# Report
# ============================================================================


def main():
    parser = argparse.ArgumentParser(description="threshold margins per segment on ideal echo taps")
    parser.add_argument("--rates", nargs="*", default=[r for r in cg.RATE_ORDER])
    args = parser.parse_args()

    print("Mismatch: threshold over the largest terminated tap (low) and the smallest 1 m section peak")
    print("over the threshold (high). Fault: threshold over the largest section peak (low) and the")
    print("smallest open or short peak over the threshold (high). A ratio below 1 is a miss. Missed")
    print("counts the section placements of the segment whose peak is not above the mismatch threshold.")
    print()
    print(f"{'rate':<4} {'build':<5} {'seg':>3} {'normal':>7} {'MISM':>6} {'low':>5} {'sect':>7} {'high':>5} "
          f"{'sectmax':>7} {'FAULT':>6} {'low':>5} {'fault':>7} {'high':>5} {'missed':>9}")
    worst = {}
    peaks = {}
    for rate, ap in SETS:
        if rate not in args.rates:
            continue
        if rate not in peaks:
            peaks[rate] = fault_peaks(rate)
        count = cm.ECHO_TAPS[ap]
        normal = normal_peaks(rate, ap)
        limits = de.THRESHOLDS[(rate, ap)]
        section = [[] for _ in range(8)]
        fault = [[] for _ in range(8)]
        for group, pair, origin, peak, value in peaks[rate]:
            if peak >= count - CUT_TAPS:
                continue
            s = segment_of(peak, origin, ap)
            (section if group == "section" else fault)[s].append(value)
        for s in range(8):
            mismatch, threshold = limits[s]
            row = {
                "mismatch_low": mismatch / normal[s] if normal[s] else np.inf,
                "mismatch_high": min(section[s]) / mismatch if section[s] else np.nan,
                "fault_low": threshold / max(section[s]) if section[s] else np.nan,
                "fault_high": min(fault[s]) / threshold if fault[s] else np.nan,
            }
            for key, value in row.items():
                if not np.isnan(value):
                    worst[(rate, ap, key)] = min(worst.get((rate, ap, key), np.inf), value)
            print(f"{rate:<4} {'ap' if ap else 'full':<5} {s:3d} {normal[s]:7.0f} {mismatch:6d} "
                  f"{row['mismatch_low']:5.2f} {min(section[s]) if section[s] else 0:7d} {row['mismatch_high']:5.2f} "
                  f"{max(section[s]) if section[s] else 0:7d} {threshold:6d} {row['fault_low']:5.2f} "
                  f"{min(fault[s]) if fault[s] else 0:7d} {row['fault_high']:5.2f} "
                  f"{sum(v <= mismatch for v in section[s]):4d}/{len(section[s]):<4d}")
    print()
    print("Smallest ratio per rate set")
    misses = 0
    for (rate, ap, key), value in sorted(worst.items()):
        print(f"  {rate:<4} {'ap' if ap else 'full':<5} {key:<14} {value:5.2f}")
        misses += value <= 1.0
    print(f"{misses} ratios at or below 1")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
# ============================================================================
# diag_expect.py : cable diagnostic margins on ideal echo taps
# ============================================================================

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import common as cm

# ============================================================================
# Reset settings (Interface Specification, section 16.3)
# ============================================================================

# rate: window first, window last, skip, centimetres per tap in 1/256
WINDOW = {
    "10g": (2, 14, 15, 0x0CBE),
    "5g":  (3, 13, 8, 0x197B),
    "2g5": (5, 11, 5, 0x32F7),
}
SEG_SHIFT = {False: 5, True: 4}

# MISMATCH, FAULT per segment
THRESHOLDS = {
    ("10g", False): ((2299, 15000), (2341, 13815), (1859, 11778), (1498, 9522),
                     (867, 7384), (1003, 5533), (873, 4439), (803, 4010)),
    ("5g", False):  ((2282, 12934), (1886, 11070), (1073, 8436), (672, 5947),
                     (490, 4193), (643, 3327), (512, 2744), (416, 2229)),
    ("2g5", False): ((1929, 11163), (1026, 8126), (569, 5158), (351, 3328),
                     (181, 2365), (298, 1716), (230, 1249), (183, 905)),
    ("5g", True):   ((2173, 13365), (2282, 12816), (2009, 11789), (1546, 10525),
                     (1163, 9170), (1073, 7829), (819, 6567), (762, 5775)),
    ("2g5", True):  ((2048, 11852), (1893, 10511), (1096, 9039), (946, 7444),
                     (748, 5912), (569, 4558), (423, 3478), (391, 2955)),
}
THRESHOLDS[("10g", True)] = THRESHOLDS[("10g", False)]

CLASSES = ("none", "no reflection", "open", "short", "high", "low", "aborted")
VELOCITY = 0.68 * 299792458.0

# ============================================================================
# Scan of one pair on ideal taps
# ============================================================================


def ideal_taps(case, pair, count, phase_codes=0):
    """Converged Fe at unit gain: the echo at delay k - 6 plus the phase."""
    phase = phase_codes / 1024.0
    position = case.lead + case.osr * (np.arange(count) - cm.CANC_LEAD + phase)
    values = np.interp(position, np.arange(len(case.echo[pair])), case.echo[pair], left=0.0, right=0.0)
    return np.floor(values * 65536.0 + 0.5).astype(np.int64)


def scan(taps, rate, ap):
    first_window, last_window, skip, scale = WINDOW[rate]
    limits = THRESHOLDS[(rate, ap)]
    count = len(taps)
    window = range(first_window, max(first_window, last_window) + 1)
    hybrid = max(window, key=lambda k: (abs(taps[k]), -k))
    origin = hybrid
    first = max(0, origin + skip)
    result = {"hybrid": hybrid, "class": "no reflection", "tap": None, "cut": False, "tail": False,
              "margin": None, "first": first}

    def segment(k):
        return min(7, (k - origin) >> SEG_SHIFT[ap])

    run = []
    for k in range(first, count):
        above = abs(taps[k]) > limits[segment(k)][0]
        if above:
            run.append(k)
        elif run:
            break
    if not run:
        quiet = max(range(first, count), key=lambda k: abs(taps[k]) / limits[segment(k)][0])
        result["margin"] = abs(taps[quiet]) / limits[segment(quiet)][0]
        result["worst_tap"] = quiet
        return result

    peak = max(run, key=lambda k: (abs(taps[k]), -k))
    big = abs(taps[peak]) > limits[segment(peak)][1]
    negative = taps[peak] < 0
    result["class"] = ("short" if negative else "open") if big else ("low" if negative else "high")
    result["tap"] = peak
    result["cut"] = run[-1] == count - 1
    result["tail"] = run[0] == first
    result["dist_cm"] = min(65535, ((peak - origin) * scale + 128) >> 8)
    result["fault_ratio"] = abs(taps[peak]) / limits[segment(peak)][1]
    result["mismatch_ratio"] = abs(taps[peak]) / limits[segment(peak)][0]
    return result


# ============================================================================
# Report
# ============================================================================


def main():
    parser = argparse.ArgumentParser(description="scan ideal echo taps with the reset settings")
    parser.add_argument("cases", nargs="+", help="case files, each with its build and rate: file:full:10g")
    parser.add_argument("--skew", type=int, nargs=4, default=(0, 0, 0, 0), help="phase codes per pair")
    args = parser.parse_args()

    print(f"{'case':<22} {'pair':>4} {'true':<6} {'metres':>7} {'seen':<13} {'tap':>4} {'hyb':>4} "
          f"{'cm':>6} {'error':>6} {'limit':>6} {'fault':>6} {'mism':>6} flags")
    bad = 0
    for item in args.cases:
        path, build, rate = item.split(":")
        ap = build == "ap"
        case = cm.read_case(path)
        metres_per_tap = VELOCITY * cm.RATES[rate] / 2.0
        faults = {f.pair: f for f in case.faults}
        for pair in range(cm.PAIRS):
            taps = ideal_taps(case, pair, cm.ECHO_TAPS[ap], args.skew[pair])
            r = scan(taps, rate, ap)
            name = os.path.basename(path).replace(".txt", "")
            fault = faults.get(pair)
            true = fault.label if fault else "no reflection"
            flags = ("cut " if r["cut"] else "") + ("tail" if r["tail"] else "")
            line = f"{name:<22} {pair:4d} {true[:6]:<6} "
            if fault:
                error = r.get("dist_cm", 0) / 100.0 - fault.distance
                limit = metres_per_tap + 0.03 * fault.distance
                line += f"{fault.distance:7.2f} {r['class']:<13} {str(r['tap']):>4} {r['hybrid']:4d} "
                line += f"{r.get('dist_cm', 0):6d} {error:6.2f} {limit:6.2f} "
                line += f"{r.get('fault_ratio', 0):6.2f} {r.get('mismatch_ratio', 0):6.2f} {flags}"
                ok = r["class"] == true and abs(error) <= limit
            else:
                line += f"{'':>7} {r['class']:<13} {str(r['tap']):>4} {r['hybrid']:4d} {'':>6} {'':>6} {'':>6} "
                line += f"{'':>6} {r['margin'] if r['margin'] else r.get('mismatch_ratio', 0):6.2f} {flags}"
                ok = r["class"] == "no reflection"
            bad += not ok
            print(line + ("" if ok else "  differs"))
    print(f"{bad} pairs differ from the true class or distance")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
# ============================================================================
# guard_gain.py : guard gain measure against the FFE taps
# ============================================================================

import argparse
import os
import subprocess
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import common as cm

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
CASES = os.path.join(ROOT, "dv", "tests", "cases")

PAM2_CODE   = 288
CANC_GAIN   = 16          # canceller output per ADC code at the reset AGC gain
FFE_SCALE   = 128.0 / 2.0**28
GAIN_BLOCK  = 16384
SIGMA_LIMIT = 4.0

# ============================================================================
# Expected measure from the taps
# ============================================================================


def combined_response(case, pair, ffe_words, phase=0):
    """Cursor gain g[m] of a[n - m] in Yu[n], 1/128 level, and the lag of m = 0."""
    first, taps = cm.symbol_taps(case.cable[pair], case.lead, case.osr, phase)
    g = CANC_GAIN * PAM2_CODE * FFE_SCALE * np.convolve(np.asarray(ffe_words, dtype=float), taps)
    return g, first


def expected_gain(case, pair, ffe_words):
    """Mean of s[n] Yu[n] for correct decisions, and the spread of a block mean.

    The FFE of a correct set leaves only small pre-cursors, and the DFE
    takes the post-cursors, of which the first can be larger than the cursor
    (b1 near 1.6 at 100 m). The decision lag is therefore the first lag above
    half the largest combined tap, not the largest. Every other lag adds a
    term that is zero-mean over random PAM2 data, so the block mean spreads
    by the root of their energy over the block length.
    """
    g, _ = combined_response(case, pair, ffe_words)
    main = int(np.nonzero(np.abs(g) > 0.5 * np.max(np.abs(g)))[0][0])
    rest = np.delete(g, main)
    sigma = np.sqrt(np.sum(rest ** 2) / GAIN_BLOCK)
    return abs(g[main]), sigma


# ============================================================================
# Harness runs
# ============================================================================


def run_case(exe, test, seed, long_run):
    cmd = [exe, f"+test={test}", f"+seed={seed}", f"+cases={CASES}", "+guard_dump",
           "+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    if long_run:
        cmd.append("+long")
    out = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True).stdout
    rows = {}
    for line in out.splitlines():
        field = line.split()
        if len(field) == 30 and field[0] == "GUARD" and field[1] == "pair" and field[3] == "gain":
            rows[int(field[2])] = (int(field[4]), [int(v) for v in field[6:30]])
    return rows, out


def check(name, seed, pair, measured, expect, sigma):
    """Prints one row; the measure is a floor of the block mean."""
    diff = measured + 0.5 - expect
    ok = abs(diff) <= SIGMA_LIMIT * sigma + 1.0
    print(f"{name:<11} {seed:>4} {pair:>4} {measured:>9} {expect:>9.1f} {sigma:>6.1f} {4.0 * sigma:>9.1f}"
          f" {diff / max(sigma, 1e-9):>8.2f}" + ("" if ok else "  FAIL"))
    return ok


def numpy_run(name, seed):
    """The NumPy model's own measure at its guard judgment against its FFE taps."""
    import adapt_model as am
    import preset_gen
    ap = name.endswith("_ap")
    length, rate = name.removesuffix("_ap").split("_")
    case = cm.read_case(os.path.join(CASES, f"ch_{length}_{rate}.txt"))
    preset = preset_gen.preset_name(int(length.removesuffix("m")), rate, "ap" if ap else "full")
    pc, ffe, dfe = preset_gen.read_presets(os.path.join(CASES, "presets.txt"))[preset]
    plan = am.case_plan(ap, rate, length)
    res = am.simulate(case, rate, am.RESET_SETTINGS, plan,
                      am.Options(ap_build=ap, seed=seed, preset=(ffe, dfe), ffe_pc=bool(pc)))
    return case, res


def main():
    parser = argparse.ArgumentParser(description="guard gain measure against the FFE taps")
    parser.add_argument("--build-dir", default=os.path.join(ROOT, "build", "model"))
    parser.add_argument("--seeds", type=int, nargs="*", default=[1])
    parser.add_argument("--long", action="store_true")
    parser.add_argument("--numpy", action="store_true", help="the NumPy model's measure instead of the harness")
    parser.add_argument("--cases", nargs="*",
                        default=["100m_10g", "55m_10g", "30m_10g", "100m_5g", "55m_2g5", "100m_5g_ap", "30m_2g5_ap"])
    args = parser.parse_args()

    failed = 0
    print("case        seed pair  measured  expected  sigma  sigma1024 diff/sigma")
    if args.numpy:
        for name in args.cases:
            for seed in args.seeds:
                case, res = numpy_run(name, seed)
                if res.guard_gain is None:
                    print(f"FAIL {name} seed {seed}: no guard judgment in the NumPy run")
                    failed += 1
                    continue
                for pair in range(cm.PAIRS):
                    expect, sigma = expected_gain(case, pair, res.guard_ffe[pair])
                    failed += 0 if check(name, seed, pair, int(res.guard_gain[pair]), expect, sigma) else 1
        print(f"{failed} failed")
        return 1 if failed else 0

    for name in args.cases:
        ap = name.endswith("_ap")
        length, rate = name.removesuffix("_ap").split("_")
        exe = os.path.join(args.build_dir, "top_ap" if ap else "top_full", "Vtb")
        if not os.path.exists(exe):
            print(f"FAIL {name}: no harness at {exe}")
            failed += 1
            continue
        case = cm.read_case(os.path.join(CASES, f"ch_{length}_{rate}.txt"))
        for seed in args.seeds:
            rows, out = run_case(exe, f"adapt_{name}", seed, args.long)
            if len(rows) != cm.PAIRS:
                tail = " | ".join(out.strip().splitlines()[-2:])
                print(f"FAIL {name} seed {seed}: {len(rows)} GUARD lines in the output ({tail})")
                failed += 1
                continue
            for pair in range(cm.PAIRS):
                measured, words = rows[pair]
                expect, sigma = expected_gain(case, pair, words)
                failed += 0 if check(name, seed, pair, measured, expect, sigma) else 1
    print(f"{failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

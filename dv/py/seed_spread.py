#!/usr/bin/env python3
# ============================================================================
# seed_spread.py : adaptive model over the five data seeds
# ============================================================================

import argparse
import os
import sys
import time
from concurrent.futures import ProcessPoolExecutor

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import adapt_model as am
import common as cm
import preset_gen

CASE_DIR = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")


def run(job):
    length, rate, ap, seed, fixed = job
    case = cm.read_case(os.path.join(CASE_DIR, f"ch_{length}m_{rate}.txt"))
    name = preset_gen.preset_name(length, rate, "ap" if ap else "full")
    pc, ffe, dfe = preset_gen.read_presets(os.path.join(CASE_DIR, "presets.txt"))[name]
    plan = am.case_plan(ap, rate, length)
    plan = am.Plan(plan.quiet, plan.train, plan.data * am.LONG_DATA)
    settings = am.SPREAD_FIX if fixed else am.RESET_SETTINGS
    lanes = 1 if ap else 2
    window = am.window_vectors(plan, ap)
    cpu = time.process_time()
    res = am.simulate(case, rate, settings, plan,
                      am.Options(ap_build=ap, seed=seed, preset=(ffe, dfe), ffe_pc=bool(pc),
                                 error_skip=plan.data - window, snr_window=window * lanes))

    # precoder distance from the MMSE precoder of each pair, units of the cursor
    mmse = np.array([case.thp[p] for p in range(cm.PAIRS)]) / 8192.0
    distance = np.sqrt(((res.export_taps / 8192.0 - mmse) ** 2).sum(axis=1))
    return job, res, distance, time.process_time() - cpu


def main():
    parser = argparse.ArgumentParser(description="noise-free adaptive cases over the five data seeds")
    parser.add_argument("--cases", default="30:10g:full,55:10g:full",
                        help="comma-separated length:rate:build, or all")
    parser.add_argument("--fixed", action="store_true", help="FFE_START 9 and ANNEAL 8192 in place of the reset values")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    if args.cases == "all":
        cases = [(length, rate, ap) for ap, rate in am.BUILD_RATES for length in am.LENGTHS]
    else:
        cases = [(int(length), rate, build == "ap")
                 for length, rate, build in (item.split(":") for item in args.cases.split(","))]
    jobs = [(length, rate, ap, seed, args.fixed) for length, rate, ap in cases for seed in am.LONG_SEEDS]

    start = time.time()
    total = 0.0
    snr = {}
    with ProcessPoolExecutor(args.jobs) as pool:
        for job, res, distance, cpu in pool.map(run, jobs):
            length, rate, ap, seed, _ = job
            total += cpu
            snr.setdefault((length, rate, ap), []).append(res.snr)
            print(f"{length:3d} m {rate:3s} {'ap' if ap else 'full':4s} seed {seed}"
                  f"  snr {' '.join(f'{v:6.2f}' for v in res.snr)}"
                  f"  distance {' '.join(f'{v:5.3f}' for v in distance)}"
                  f"  export {am.export_train(res, am.case_plan(ap, rate, length))}"
                  f"  restarts {res.restarts}  errors {int(res.symbol_errors.sum())}", flush=True)

    # spread is the highest minus the lowest seed, per pair
    worst = 0.0
    for (length, rate, ap), values in snr.items():
        values = np.array(values)
        spread = values.max(axis=0) - values.min(axis=0)
        worst = max(worst, spread.max())
        print(f"{length:3d} m {rate:3s} {'ap' if ap else 'full':4s} spread {' '.join(f'{v:5.2f}' for v in spread)}"
              f"  mean {' '.join(f'{v:6.2f}' for v in values.mean(axis=0))}")
    print(f"largest spread {worst:.2f} dB, {time.time() - start:.0f} s wall, {total:.0f} s CPU")


if __name__ == "__main__":
    main()

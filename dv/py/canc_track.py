#!/usr/bin/env python3
# ============================================================================
# canc_track.py : canceller tracking of an echo gain step in DATA
# ============================================================================

import argparse
import copy
import os
import sys
from concurrent.futures import ProcessPoolExecutor

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import adapt_model as am
import common as cm
import ref_model

CASE_DIR = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")
BUILD_RATES = (("10g", False), ("5g", False), ("2g5", False), ("5g", True), ("2g5", True))


def read(length, rate):
    return cm.read_case(os.path.join(CASE_DIR, f"ch_{length}m_{rate}.txt"))


# ============================================================================
# Residual of a gain step at the slicer
# ============================================================================

def slicer_residual(length, rate, step_db, count=200000, seed=1):
    """Echo residual of a gain step through the case FFE, in levels: rms and peak per pair."""
    case = read(length, rate)
    rng = np.random.default_rng(seed)
    levels = 2.0 * rng.integers(0, 16, size=(cm.PAIRS, count)) - 15.0
    codes = ref_model.precode(levels, np.array([case.thp[p] / 8192.0 for p in range(cm.PAIRS)]))
    change = 10.0 ** (step_db / 20.0) - 1.0
    rms = []
    peak = []
    for p in range(cm.PAIRS):
        first, taps = cm.symbol_taps(case.echo[p], case.lead, case.osr, 0)
        echo = cm.apply_taps(codes[p].astype(float), first, taps)
        ffe = case.ffe_taps(p) / 2.0**20
        slicer = np.convolve(16.0 * change * echo, ffe)[:count]
        rms.append(np.sqrt(np.mean(slicer**2)))
        peak.append(np.max(np.abs(slicer)))
    return np.array(rms), np.array(peak)


# ============================================================================
# Return after the step, registers at reset
# ============================================================================

def recover(job):
    """Cancellers at the case words, echo larger by step_db from DATA entry."""
    length, rate, ap, step_db, vectors, canc_d, seed = job
    case = read(length, rate)
    stepped = copy.copy(case)
    gain = 10.0 ** (step_db / 20.0)
    stepped.echo = {p: case.echo[p] * gain for p in case.echo}
    settings = copy.copy(am.RESET_SETTINGS)
    if canc_d is not None:
        settings.canc_d = canc_d
    lanes = 1 if ap else 2
    opts = am.Options(ap_build=ap, seed=seed, preset_canceller=True, preset_equalizer=True,
                      trace_every=max(1, 4096 // lanes))
    res = am.simulate(stepped, rate, settings, am.Plan(0, 0, vectors), opts)
    base = am.simulate(case, rate, settings, am.Plan(0, 0, min(vectors, 16384 // lanes)),
                       am.Options(ap_build=ap, seed=seed, preset_canceller=True, preset_equalizer=True))

    # first trace point from which every pair stays within 0.5 dB of the unstepped SNR
    trace = [(point[0] * lanes, np.asarray(point[3])) for point in res.trace]
    back = -1
    for symbols, snr in reversed(trace):
        if np.any(snr < base.snr - 0.5):
            break
        back = symbols
    first = trace[0][1] if trace else np.full(cm.PAIRS, np.nan)
    return job, base.snr, first, res.snr, res.residual, back


# ============================================================================
# Time constant of a small gain step
# ============================================================================

def time_constant(job):
    """Echo taps along the step direction, remaining fraction after the run, per pair."""
    length, rate, ap, step_db, vectors, canc_d, seed = job
    case = read(length, rate)
    stepped = copy.copy(case)
    gain = 10.0 ** (step_db / 20.0)
    stepped.echo = {p: case.echo[p] * gain for p in case.echo}
    settings = copy.copy(am.RESET_SETTINGS)
    if canc_d is not None:
        settings.canc_d = canc_d
    res = am.simulate(stepped, rate, settings, am.Plan(0, 0, vectors),
                      am.Options(ap_build=ap, seed=seed, preset_canceller=True, preset_equalizer=True))
    taps = cm.ECHO_TAPS[ap]
    remaining = []
    for p in range(cm.PAIRS):
        start = case.echo_taps(p, taps) * 256.0
        error = res.echo[p] - gain * start
        remaining.append(np.dot(error, start) / np.dot((1.0 - gain) * start, start))
    remaining = np.array(remaining)
    symbols = vectors * (1 if ap else 2)
    return job, remaining, -symbols / np.log(np.clip(remaining, 1e-9, None)), res.residual


def main():
    parser = argparse.ArgumentParser(description="canceller tracking of an echo gain step in DATA")
    parser.add_argument("--lengths", type=int, nargs="+", default=[30, 55, 100])
    parser.add_argument("--step", type=float, default=1.0, help="echo gain step in dB")
    parser.add_argument("--symbols", type=int, nargs="+", default=[], help="DATA symbols of the return runs")
    parser.add_argument("--canc-d", type=int, default=None, help="CANC_D of the return runs, reset value if absent")
    parser.add_argument("--tau", type=int, nargs="+", default=[], help="DATA symbols of the time constant runs")
    parser.add_argument("--builds", nargs="+", default=[f"{r}:{'ap' if a else 'full'}" for r, a in BUILD_RATES],
                        help="rate:build of the runs")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    builds = [(item.split(":")[0], item.split(":")[1] == "ap") for item in args.builds]

    if args.tau:
        jobs = [(length, rate, ap, args.step, symbols // (1 if ap else 2), args.canc_d, args.seed)
                for symbols in args.tau for length in args.lengths for rate, ap in builds]
        with ProcessPoolExecutor(min(2, args.jobs)) as pool:
            for job, remaining, tau, residual in pool.map(time_constant, jobs):
                length, rate, ap, step_db, vectors = job[:5]
                print(f"tau {length:3d}m {rate:3s} {'ap  ' if ap else 'full'} step {step_db:+.2f} dB "
                      f"symbols {vectors * (1 if ap else 2):7d} remaining {' '.join(f'{v:5.3f}' for v in remaining)}"
                      f" tau {' '.join(f'{v:7.0f}' for v in tau)} residual {' '.join(f'{v:5.1f}' for v in residual)}",
                      flush=True)
        return

    for length in args.lengths:
        for rate in ("10g", "5g", "2g5"):
            rms, peak = slicer_residual(length, rate, args.step, seed=args.seed)
            print(f"slicer {length:3d}m {rate:3s} step {args.step:+.2f} dB rms {' '.join(f'{v:5.2f}' for v in rms)}"
                  f" peak {' '.join(f'{v:5.2f}' for v in peak)} levels", flush=True)

    jobs = [(length, rate, ap, args.step, symbols // (1 if ap else 2), args.canc_d, args.seed)
            for symbols in args.symbols for length in args.lengths for rate, ap in builds]
    with ProcessPoolExecutor(min(2, args.jobs)) as pool:
        for job, before, first, after, residual, back in pool.map(recover, jobs):
            length, rate, ap, step_db, vectors = job[:5]
            lanes = 1 if ap else 2
            print(f"return {length:3d}m {rate:3s} {'ap  ' if ap else 'full'} step {step_db:+.2f} dB "
                  f"symbols {vectors * lanes:7d} snr before {' '.join(f'{v:5.2f}' for v in before)}"
                  f" first {' '.join(f'{v:5.2f}' for v in first)} end {' '.join(f'{v:5.2f}' for v in after)}"
                  f" residual {' '.join(f'{v:5.1f}' for v in residual)} back {back}", flush=True)


if __name__ == "__main__":
    main()

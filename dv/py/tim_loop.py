#!/usr/bin/env python3
# ============================================================================
# tim_loop.py : timing loop and loop-phase sampling for the NumPy models
# ============================================================================

import argparse
import os
import sys
import time
from dataclasses import dataclass

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import common as cm

# ============================================================================
# Constants
# ============================================================================

AVG_WEIGHT     = (0, 256, 128, 85, 64)
STATE_FRACTION = 12                  # loop state bits below the phase code
WRITE_CLOCKS   = 23                  # loop state written at the end of c_adc + 23
SAMPLE_CLOCKS  = 24 + 4              # phase word out at c_adc + 24, sampled 4 clocks later
ADC_MIN        = -512
ADC_MAX        = 511
TRAIN, DATA    = 2, 3
TADP, DTRK     = 5, 6


@dataclass
class LoopConfig:
    kp:     int = 2
    ki:     int = 8
    ko:     int = 2
    master: bool = True

    def word(self):
        """TIM_STEP as the register holds it."""
        return self.kp | self.ki << 8 | self.ko << 16


def rnd(value, shift):
    """Shift rounded half up, on Python integers."""
    return (value + (1 << (shift - 1))) >> shift if shift > 0 else value


def sat32(value):
    return max(-(1 << 31), min((1 << 31) - 1, value))


def delay_vectors(period):
    """Vectors from a loop update to the first vector sampled with it."""
    return -(-SAMPLE_CLOCKS // period)


def read_lag(period):
    """Strobes between a vector and the schedule phase its loop update reads."""
    return -(-WRITE_CLOCKS // period)


# ============================================================================
# Sampling at a phase code per symbol
# ============================================================================

class Grid:
    """Output of one channel path at any phase code.

    The response is interpolated linearly between its grid points, as
    common.symbol_taps does. The sample at code c is therefore the mix of the
    outputs at the two grid offsets around c * osr / 1024, and those outputs
    are convolved once per offset and kept.
    """

    def __init__(self, paths, lead, osr):
        self.paths = paths                  # list of (symbols, response)
        self.lead = lead
        self.osr = osr
        self.cache = {}

    def at_offset(self, j):
        if j not in self.cache:
            total = None
            for symbols, response in self.paths:
                first = -((self.lead + j) // self.osr)
                position = self.lead + j + self.osr * np.arange(first, first + len(response) // self.osr + 2)
                inside = (position >= 0) & (position < len(response))
                taps = np.where(inside, response[np.clip(position, 0, len(response) - 1)], 0.0)
                out = cm.apply_taps(symbols.astype(float), int(first), taps)
                total = out if total is None else total + out
            self.cache[j] = total
        return self.cache[j]

    def sample(self, lo, hi, codes):
        """Output of symbols lo .. hi-1, codes the phase code of every symbol."""
        scaled = codes.astype(np.int64) * self.osr
        offset = scaled // 1024
        fraction = (scaled - offset * 1024) / 1024.0
        out = np.empty(hi - lo)
        for j in np.unique(offset):
            pick = offset == j
            index = np.arange(lo, hi)[pick]
            out[pick] = ((1.0 - fraction[pick]) * self.at_offset(int(j))[index]
                         + fraction[pick] * self.at_offset(int(j) + 1)[index])
        return out


class PairSampler:
    """ADC samples of every pair at per-symbol phase codes: echo, NEXT and far end."""

    def __init__(self, case, own, partner, white):
        self.case = case
        self.own = own
        self.white = white
        self.near = [Grid([(own[p], case.echo[p])] + [(own[a], case.next[(p, a)]) for a in cm.others(p)],
                          case.lead, case.osr) for p in range(cm.PAIRS)]
        self.set_partner(partner)

    def set_partner(self, partner):
        self.far = [Grid([(partner[p], self.case.cable[p])], self.case.lead, self.case.osr)
                    for p in range(cm.PAIRS)]

    def adc(self, lo, hi, codes):
        """codes has one row per pair and one column per symbol of lo .. hi-1."""
        out = np.zeros((cm.PAIRS, hi - lo))
        for p in range(cm.PAIRS):
            out[p] = self.near[p].sample(lo, hi, codes[p]) + self.far[p].sample(lo, hi, codes[p])
        return np.clip(np.floor(out + self.white[:, lo:hi] + 0.5), ADC_MIN, ADC_MAX)

    def echo(self, lo, hi, codes):
        grids = [Grid([(self.own[p], self.case.echo[p])], self.case.lead, self.case.osr) for p in range(cm.PAIRS)]
        return np.array([grids[p].sample(lo, hi, codes[p]) for p in range(cm.PAIRS)])

    def near_signal(self, lo, hi, codes):
        return np.array([self.near[p].sample(lo, hi, codes[p]) for p in range(cm.PAIRS)])


# ============================================================================
# Detector and loop
# ============================================================================

class TimingLoop:
    """Mueller-Muller detector and the second-order loop with pair offsets."""

    def __init__(self, config, lanes):
        self.config = config
        self.lanes = lanes
        self.common = 0
        self.integrator = 0
        self.offset = [0] * cm.PAIRS
        self.y_prev = np.zeros(cm.PAIRS, dtype=np.int64)
        self.d_prev = np.zeros(cm.PAIRS, dtype=np.int64)
        self.flag_prev = np.zeros(cm.PAIRS, dtype=bool)
        self.saturated = 0

    def detect(self, y, d, flagged):
        """Pair errors of a block: y, d of shape (pairs, vectors * lanes), flagged (pairs, vectors)."""
        y = y.astype(np.int64)
        d = d.astype(np.int64)
        y_before = np.concatenate([self.y_prev[:, None], y[:, :-1]], axis=1)
        d_before = np.concatenate([self.d_prev[:, None], d[:, :-1]], axis=1)
        z = y * d_before - y_before * d
        zp = z.reshape(cm.PAIRS, -1, self.lanes).sum(axis=2)
        flag_before = np.concatenate([self.flag_prev[:, None], flagged[:, :-1]], axis=1)
        self.y_prev = y[:, -1].copy()
        self.d_prev = d[:, -1].copy()
        self.flag_prev = flagged[:, -1].copy()
        return zp, flagged | flag_before

    def update(self, zp, frozen):
        """One loop update from the pair errors of one vector."""
        live = [p for p in range(cm.PAIRS) if not frozen[p]]
        total = sum(int(zp[p]) for p in live)
        avg = (total * AVG_WEIGHT[len(live)]) >> 8
        c = self.config
        values = []
        if not c.master:
            values.append(self.integrator + rnd(avg, c.ki))
            self.integrator = sat32(values[-1])
        values.append(self.common + rnd(avg, c.kp) + self.integrator)
        self.common = sat32(values[-1])
        for p in live:
            values.append(self.offset[p] + rnd(int(zp[p]) - avg, c.ko))
            self.offset[p] = sat32(values[-1])
        if any(sat32(v) != v for v in values):
            self.saturated += 1

    def codes(self):
        """Unwrapped phase of every pair in codes."""
        return np.array([(self.common + of) >> STATE_FRACTION for of in self.offset], dtype=np.int64)


# ============================================================================
# Closed loop inside the adaptive model
# ============================================================================

class ClosedLoop:
    """Samples each vector at the loop phase and runs the loop from its slicer values.

    The update of vector w reaches the ADC from vector w + delay on, so a
    block of at most delay vectors is sampled with phases that are already
    known when it starts.
    """

    def __init__(self, config, case, own, partner, white, modes, lanes, period, skew=(0, 0, 0, 0)):
        self.loop = TimingLoop(config, lanes)
        self.sampler = PairSampler(case, own, partner, white)
        self.modes = modes
        self.lanes = lanes
        self.delay = delay_vectors(period)
        self.lag = read_lag(period)
        self.skew = np.asarray(skew, dtype=np.int64)
        vectors = len(modes)
        self.applied = np.zeros((vectors + self.delay, cm.PAIRS), dtype=np.int64)
        self.flagged = np.zeros((cm.PAIRS, vectors), dtype=bool)
        self.updates = 0
        self.released = -1

    def codes(self, w, hi_w):
        vector_codes = self.applied[w:hi_w].T + self.skew[:, None]
        return np.repeat(vector_codes, self.lanes, axis=1)

    def adc(self, w, hi_w):
        assert hi_w - w <= self.delay, "block longer than the loop delay"
        lo, hi = w * self.lanes, hi_w * self.lanes
        samples = self.sampler.adc(lo, hi, self.codes(w, hi_w))
        clip = (samples == ADC_MIN) | (samples == ADC_MAX)
        self.flagged[:, w:hi_w] = clip.reshape(cm.PAIRS, hi_w - w, self.lanes).any(axis=2)
        return samples

    def symbol_codes(self, lo, hi):
        """Phase codes that sampled symbols lo .. hi-1."""
        vector = np.arange(lo, hi) // self.lanes
        return self.applied[vector].T + self.skew[:, None]

    def final_codes(self):
        return self.applied[len(self.modes) - 1] + self.skew

    def runs(self, sched, settings, v):
        """Loop hold of the schedule as read in the write cycle of vector v."""
        if self.modes[v] not in (TRAIN, DATA):
            return False
        at = min(v + self.lag - sched.lag, len(self.modes) - 1)
        phase = sched.phase[at]
        if phase == DTRK:
            return True
        return phase == TADP and sched.anneal(at, settings.ffe_floor) >= settings.ffe_floor

    def step(self, sched, settings, w, hi_w, y, d):
        """Detector and loop for vectors w .. hi_w-1 from their slicer values."""
        zp, frozen = self.loop.detect(np.floor(y + 0.5), d, self.flagged[:, w:hi_w])
        for i, v in enumerate(range(w, hi_w)):
            if self.runs(sched, settings, v):
                if self.released < 0:
                    self.released = v
                self.loop.update(zp[:, i], frozen[:, i])
                self.updates += 1
            self.applied[v + self.delay] = self.loop.codes()


def detector_inputs(mode, q, d, yu):
    """PAM2 soft value and level before DATA, the unfolded value and decision in DATA."""
    if mode == DATA:
        return yu, 2.0 * np.floor(np.floor(yu + 0.5) / 256.0) + 1.0
    return q, d


# ============================================================================
# Loop alone in DATA: convergence and wander
# ============================================================================

def track_data(case, config, vectors, skew, freq_error=0.0, freq_limit=0.0, wander=0.0, wander_period=0.0,
               walk_step=0.0, walk_limit=0.0, seed=1):
    """Fixed FFE and precoder from the case, cable only, 10G full build.

    The extra phase of the AFE (skew, frequency ramp, wander and walk) is
    added to the loop phase and rounded to a code per symbol. Returns the
    sampling phase of lane 0 of every vector and the symbol errors.
    """
    import ref_model
    lanes = 2
    count = vectors * lanes
    rng = np.random.default_rng(seed)
    levels = 2.0 * rng.integers(0, 16, size=(cm.PAIRS, count)) - 15.0
    partner = ref_model.precode(levels, np.array([case.thp[p] / 8192.0 for p in range(cm.PAIRS)]))
    far = [Grid([(partner[p], case.cable[p])], case.lead, case.osr) for p in range(cm.PAIRS)]
    ffe = np.array([case.ffe_taps(p) for p in range(cm.PAIRS)], dtype=float)

    n = np.arange(count)
    extra = np.zeros((cm.PAIRS, count)) + np.asarray(skew, dtype=float)[:, None]
    if freq_error:
        extra += np.clip(freq_error * n, -freq_limit, freq_limit)[None, :]
    if wander_period:
        extra += wander * np.sin(2.0 * np.pi * n / wander_period)[None, :]
    if walk_step:
        walk = np.zeros(count)
        value = 0.0
        steps = np.where(rng.integers(0, 2, size=count) == 1, walk_step, -walk_step)
        for i in range(count):
            value = max(-walk_limit, min(walk_limit, value + steps[i]))
            walk[i] = value
        extra += walk[None, :]
    extra = np.floor(np.abs(extra) + 0.5) * np.sign(extra)

    loop = TimingLoop(config, lanes)
    delay = delay_vectors(1)
    applied = np.zeros((vectors + delay, cm.PAIRS), dtype=np.int64)
    used = np.zeros((cm.PAIRS, vectors), dtype=np.int64)
    c_hist = np.zeros((cm.PAIRS, count + cm.FFE_TAPS))
    errors = np.zeros(cm.PAIRS, dtype=np.int64)
    for w in range(0, vectors, delay):
        hi_w = min(vectors, w + delay)
        lo, hi = w * lanes, hi_w * lanes
        codes = np.repeat(applied[w:hi_w].T, lanes, axis=1) + extra[:, lo:hi].astype(np.int64)
        used[:, w:hi_w] = codes[:, ::lanes]
        samples = np.array([np.clip(np.floor(far[p].sample(lo, hi, codes[p]) + 0.5), ADC_MIN, ADC_MAX)
                            for p in range(cm.PAIRS)])
        c_hist[:, cm.FFE_TAPS + lo:cm.FFE_TAPS + hi] = 16.0 * samples
        window = np.lib.stride_tricks.sliding_window_view(c_hist[:, lo + 1:cm.FFE_TAPS + hi], cm.FFE_TAPS,
                                                          axis=1)[:, :, ::-1]
        yr = np.floor(np.einsum("plk,pk->pl", window, ffe) / 2.0**13 + 0.5)
        du = 2.0 * np.floor(yr / 256.0) + 1.0
        q = yr - 4096.0 * np.floor((yr + 2048.0) / 4096.0)
        level = np.clip(2.0 * np.floor(q / 256.0) + 1.0, -15.0, 15.0)
        for p in range(cm.PAIRS):
            lag = case.delay[p]
            sent = levels[p, max(0, lo - lag):hi - lag]
            if lo - lag >= 0 and w >= vectors // 2:
                errors[p] += int(np.count_nonzero(level[p, :len(sent)] != sent))
        zp, frozen = loop.detect(yr, du, np.zeros((cm.PAIRS, hi_w - w), dtype=bool))
        for i, v in enumerate(range(w, hi_w)):
            loop.update(zp[:, i], frozen[:, i])
            applied[v + delay] = loop.codes()
    return used, errors


def check_alone(case_dir, long_run=False):
    """The two DATA scenarios of the design's timing tests, with the figures the tests take."""
    case = cm.read_case(os.path.join(case_dir, "ch_30m_10g.txt"))
    config = LoopConfig(kp=0, ki=8, ko=2, master=True)
    results = {}

    vectors = 120000 if long_run else 24000
    skew = (80, 100, 60, 90)
    for test, master in (("tim_converge", True), ("tim_converge_slave", False)):
        used, errors = track_data(case, LoopConfig(kp=0, ki=8, ko=2, master=master), vectors, skew,
                                  freq_error=-0.01, freq_limit=12.0)
        last = vectors - 40
        tail = slice(last - last // 8, last)
        for p in range(cm.PAIRS):
            results[f"{test} end_offset_pair{p}"] = float(np.mean(np.abs(used[p, tail])))
            results[f"{test} end_spread_pair{p}"] = float(np.ptp(used[p, tail]))
            results[f"{test} symbol_errors_pair{p}"] = int(errors[p])

    vectors = 100000 if long_run else 24000
    used, errors = track_data(case, config, vectors, (0, 0, 0, 0), wander=24.0, wander_period=16000.0,
                              walk_step=0.05, walk_limit=6.0)
    last = vectors - 40
    half = slice(last // 2, last)
    n = np.arange(vectors)[half] * 2
    wander = np.sqrt(np.mean((24.0 * np.sin(2.0 * np.pi * n / 16000.0)) ** 2))
    for p in range(cm.PAIRS):
        results[f"tim_wander residual_rms_pair{p}"] = float(np.sqrt(np.mean(used[p, half].astype(float) ** 2)))
        results[f"tim_wander wander_rms_pair{p}"] = float(wander)
        results[f"tim_wander symbol_errors_pair{p}"] = int(errors[p])
    return results


def alone_failures(results):
    """The limits of the design's timing tests, applied to the loop alone."""
    failures = []
    for p in range(cm.PAIRS):
        for test in ("tim_converge", "tim_converge_slave"):
            if results[f"{test} end_offset_pair{p}"] > 2.0:
                failures.append(f"{test} pair {p} did not converge to the channel's sampling phase")
            if results[f"{test} end_spread_pair{p}"] > 4.0:
                failures.append(f"{test} pair {p} still moving at the end of the run")
        if results[f"tim_wander residual_rms_pair{p}"] > 0.25 * results[f"tim_wander wander_rms_pair{p}"]:
            failures.append(f"tim_wander pair {p} does not track the wander")
        for test in ("tim_converge", "tim_converge_slave", "tim_wander"):
            if results[f"{test} symbol_errors_pair{p}"]:
                failures.append(f"{test} pair {p} has symbol errors")
    return failures


def check_sampling(case_dir):
    """Largest difference between the grid sampler and common.symbol_taps at fixed codes."""
    case = cm.read_case(os.path.join(case_dir, "ch_30m_10g.txt"))
    rng = np.random.default_rng(3)
    symbols = rng.integers(-288, 289, size=20000)
    worst = 0.0
    for code in (-200, -64, -37, 0, 1, 63, 64, 500):
        for response in (case.echo[0], case.cable[1], case.next[(2, 3)]):
            first, taps = cm.symbol_taps(response, case.lead, case.osr, code)
            want = cm.apply_taps(symbols.astype(float), first, taps)
            got = Grid([(symbols, response)], case.lead, case.osr).sample(0, len(symbols),
                                                                           np.full(len(symbols), code))
            worst = max(worst, float(np.max(np.abs(got - want))))
    return worst


# ============================================================================
# Reference of the adaptive run with the loop closed
# ============================================================================

LOOP_HEADER = "# generated by dv/py/tim_loop.py, do not edit"
LOOP_CASE = (30, "10g", False)
LOOP_CONFIG = LoopConfig(kp=2, ki=8, ko=2, master=True)


def loop_run(case_dir, seed, config):
    """The reference case through the adaptive model with the loop closed."""
    import adapt_model as am
    import preset_gen
    length, rate, ap = LOOP_CASE
    case = cm.read_case(os.path.join(case_dir, f"ch_{length}m_{rate}.txt"))
    name = preset_gen.preset_name(length, rate, "ap" if ap else "full")
    pc, ffe, dfe = preset_gen.read_presets(os.path.join(case_dir, "presets.txt"))[name]
    plan = am.case_plan(ap, rate, length)
    lanes = 1 if ap else 2
    window = am.window_vectors(plan, ap)
    res = am.simulate(case, rate, am.RESET_SETTINGS, plan,
                      am.Options(ap_build=ap, seed=seed, preset=(ffe, dfe), ffe_pc=bool(pc),
                                 error_skip=plan.data - window, snr_window=window * lanes,
                                 timing=config))
    return res, plan, window


def write_loop_reference(path, case_dir, seed=1):
    import adapt_model as am
    length, rate, ap = LOOP_CASE
    res, plan, window = loop_run(case_dir, seed, LOOP_CONFIG)
    lines = [LOOP_HEADER,
             "# As adapt_ref.txt for the 30 m 10G full noise-free case, with CTRL.TIM_EN set",
             "# and master_i high, so the timing loop runs from the end of the anneal at the",
             "# TIM_STEP below. phase is the phase code of every pair at the end of DATA,",
             "# loop_start the first vector whose loop update ran.",
             *am.settings_lines(am.RESET_SETTINGS),
             f"tim_step 0x{LOOP_CONFIG.word():08X}",
             "# ref: length rate build noise quiet train data snr[4] residual[4] export_vector errors restarts window",
             "#      phase[4] loop_start",
             f"ref {am.case_key(length, rate, ap, False)} {plan.quiet} {plan.train} {plan.data} "
             + " ".join(f"{v:.2f}" for v in res.snr) + " "
             + " ".join(f"{v:.1f}" for v in res.residual)
             + f" {am.export_train(res, plan)} {int(res.symbol_errors.sum())} {res.restarts} {window} "
             + " ".join(str(int(v)) for v in res.loop_phase) + f" {res.loop_start}"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return lines


# ============================================================================
# Command line
# ============================================================================

def main():
    parser = argparse.ArgumentParser(description="timing loop of the NumPy models")
    parser.add_argument("--check", action="store_true", help="sampler against symbol_taps, then the loop alone")
    parser.add_argument("--long", action="store_true", help="the loop alone at the lengths of make test-long")
    parser.add_argument("--generate", help="write the closed-loop adaptive reference here")
    parser.add_argument("--spread", type=int, nargs="+", help="reference case on these data seeds")
    parser.add_argument("--ko", type=int, help="KO_SHIFT of --spread in place of the reference's")
    args = parser.parse_args()
    case_dir = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")
    start = time.time()
    if args.check:
        worst = check_sampling(case_dir)
        print(f"sampler against symbol_taps: largest difference {worst:.3g} ADC LSB")
        if worst > 1e-6:
            print("FAIL sampler differs from symbol_taps")
            return 1
        results = check_alone(case_dir, args.long)
        for key, value in results.items():
            print(f"{key} {value:.3f}" if isinstance(value, float) else f"{key} {value}")
        failures = alone_failures(results)
        for text in failures:
            print("FAIL " + text)
        if failures:
            return 1
    if args.generate:
        for line in write_loop_reference(args.generate, case_dir):
            print(line)
    if args.spread:
        ko = LOOP_CONFIG.ko if args.ko is None else args.ko
        config = LoopConfig(LOOP_CONFIG.kp, LOOP_CONFIG.ki, ko, LOOP_CONFIG.master)
        snr = []
        for seed in args.spread:
            res, _, _ = loop_run(case_dir, seed, config)
            snr.append(res.snr)
            print(f"seed {seed} TIM_STEP 0x{config.word():08X} snr " + " ".join(f"{v:.2f}" for v in res.snr)
                  + " residual " + " ".join(f"{v:.1f}" for v in res.residual)
                  + " phase " + " ".join(str(int(v)) for v in res.loop_phase)
                  + f" errors {int(res.symbol_errors.sum())}", flush=True)
        snr = np.array(snr)
        print("mean " + " ".join(f"{v:.2f}" for v in snr.mean(axis=0))
              + " spread " + " ".join(f"{v:.2f}" for v in np.ptp(snr, axis=0)))
    print(f"{time.time() - start:.1f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())

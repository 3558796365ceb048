#!/usr/bin/env python3
# ============================================================================
# train_study.py : training schedule candidates on the adaptive model
# ============================================================================

import argparse
import os
import sys
from concurrent.futures import ProcessPoolExecutor
from dataclasses import replace

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import adapt_model as am
import common as cm
import preset_gen as pg

CASE_DIR = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")


# ============================================================================
# FFE presets
# ============================================================================

# Taps 3 to 9 in 1/16 of unit gain, the pair average of the MMSE FFE of
# chan_gen.py at 20, 45, 72 and 95 m, with the mean TSET level |C| of each.
PRESET_FIRST = 3
PRESETS = {
    "10g": ((1867, (0, 0, -1, 5, 1, 0, 0)), (1261, (0, 0, -2, 9, 2, -1, -1)),
            (960, (0, 2, -5, 16, 4, -1, -1)), (813, (-1, 4, -11, 29, 10, -3, -3))),
    "5g":  ((2037, (0, 0, -1, 5, 1, 0, 0)), (1496, (0, 0, -1, 7, 1, 0, 0)),
            (1158, (0, 1, -2, 10, 2, 0, 0)), (989, (0, 1, -4, 14, 4, -1, -1))),
    "2g5": ((2131, (0, 0, -1, 4, 1, 0, 0)), (1698, (0, 0, -1, 6, 1, 0, 0)),
            (1328, (0, 0, -2, 7, 2, 0, 0)), (1121, (0, 1, -2, 10, 2, 0, 0))),
}


class Preset:
    """Preset of the nearest class in log level, per pair."""

    def __init__(self, rate):
        self.table = PRESETS[rate]
        self.chosen = None

    def __call__(self, level):
        centres = np.log([entry[0] for entry in self.table])
        taps = np.zeros((cm.PAIRS, cm.FFE_TAPS))
        self.chosen = []
        for p in range(cm.PAIRS):
            index = int(np.argmin(np.abs(centres - np.log(max(level[p], 1.0)))))
            self.chosen.append(index)
            values = np.array(self.table[index][1]) * 1024.0
            taps[p, PRESET_FIRST:PRESET_FIRST + len(values)] = values
        return taps


# b1 to b16 in 1/16, from the same channels
DFE_PRESETS = {
    "10g": ((7, 1, 0, 0, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1),
            (13, 5, 2, 1, 0, -1, -1, -1, -2, -2, -2, -2, -2, -2, -2, -2),
            (19, 13, 7, 3, 1, -1, -2, -3, -3, -3, -3, -3, -3, -3, -2, -2),
            (25, 21, 14, 8, 4, 1, -2, -3, -5, -5, -6, -6, -5, -5, -4, -3)),
    "5g":  ((5, 1, 0, 0, 0, 0, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1),
            (10, 3, 2, 1, 0, 0, 0, -1, -1, -1, -1, -1, -1, -1, -1, -2),
            (14, 7, 4, 2, 1, 0, 0, -1, -1, -1, -1, -2, -2, -2, -2, -2),
            (18, 12, 7, 4, 3, 1, 0, 0, -1, -1, -2, -2, -2, -2, -2, -2)),
    "2g5": ((5, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0),
            (8, 2, 1, 1, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0),
            (11, 4, 2, 1, 1, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0),
            (13, 6, 4, 2, 1, 1, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0)),
}


class DfePreset:
    """DFE taps of the class the FFE preset chose."""

    def __init__(self, rate, ffe):
        self.table = DFE_PRESETS[rate]
        self.ffe = ffe

    def __call__(self, level):
        taps = np.zeros((cm.PAIRS, am.DFE_TAPS))
        for p in range(cm.PAIRS):
            values = np.array(self.table[self.ffe.chosen[p]]) / 16.0
            taps[p, :len(values)] = values
        return taps


class CasePreset:
    """The case's own FFE, an upper bound for any preset."""

    def __init__(self, case):
        self.taps = np.array([case.ffe_taps(p) for p in range(cm.PAIRS)], dtype=float)

    def __call__(self, level):
        return self.taps


class ModelPreset:
    """Pair-average MMSE FFE and DFE of the chan_gen.py channel of one length, full precision."""

    def __init__(self, rate, length):
        import chan_gen as cg
        reference = cg.Channel(100, "10g")
        reference.set_gain()
        density = cg.solve_sigma(reference) / reference.gain / np.sqrt(1.0 / cm.RATES["10g"])
        channel = cg.Channel(length, rate)
        channel.set_gain()
        sigma = density * channel.gain * np.sqrt(1.0 / cm.RATES[rate])
        channel.place(sigma)
        _, _, cable = channel.responses()
        solved = [cg.mmse_dfe(*cm.symbol_taps(cable[p], cg.LEAD), cg.design_noise(sigma))
                  for p in range(cm.PAIRS)]
        self.ffe = np.mean([item[0] for item in solved], axis=0) * 2.0**18
        self.dfe = np.mean([item[1] for item in solved], axis=0)

    def __call__(self, level):
        return np.tile(self.ffe, (cm.PAIRS, 1))


class PairPreset:
    """MMSE FFE and DFE per pair of a generic cable (pair 0 parameters) at the pair's own length."""

    def __init__(self, rate, length):
        import chan_gen as cg
        reference = cg.Channel(100, "10g")
        reference.set_gain()
        density = cg.solve_sigma(reference) / reference.gain / np.sqrt(1.0 / cm.RATES["10g"])
        self.ffe = np.zeros((cm.PAIRS, cm.FFE_TAPS))
        self.dfe = np.zeros((cm.PAIRS, am.DFE_TAPS))
        for p in range(cm.PAIRS):
            channel = cg.Channel(length * cg.PAIR_LENGTH[p], rate)
            channel.set_gain()
            sigma = density * channel.gain * np.sqrt(1.0 / cm.RATES[rate])
            channel.origin[0] = cg.best_origin(channel.gain * channel.cable_raw[0], channel.peak_index[0],
                                               channel.cable_len[0], cg.design_noise(sigma))
            _, _, cable = channel.responses()
            ffe, feedback, _ = cg.mmse_dfe(*cm.symbol_taps(cable[0], cg.LEAD), cg.design_noise(sigma))
            self.ffe[p] = ffe * 2.0**18
            self.dfe[p] = feedback

    def __call__(self, level):
        return self.ffe


class ModelDfe:
    def __init__(self, preset):
        self.preset = preset

    def __call__(self, level):
        return np.broadcast_to(self.preset.dfe, (cm.PAIRS, am.DFE_TAPS))


class CaseDfe:
    """The case's own precoder taps as the DFE start."""

    def __init__(self, case):
        self.taps = np.array([case.thp[p] for p in range(cm.PAIRS)], dtype=float) / 8192.0

    def __call__(self, level):
        return self.taps


# ============================================================================
# One run
# ============================================================================

def run(job):
    name, length, rate, ap, noisy, seed, settings, plan, extra = job
    case = cm.read_case(os.path.join(CASE_DIR, f"ch_{length}m_{rate}.txt"))
    extra = dict(extra)
    if extra.get("ffe_preset") == "table":
        extra["ffe_preset"] = Preset(rate)
        if extra.get("dfe_preset") == "table":
            extra["dfe_preset"] = DfePreset(rate, extra["ffe_preset"])
    elif str(extra.get("ffe_preset")).startswith("model"):
        given = extra["ffe_preset"][5:]
        extra["ffe_preset"] = ModelPreset(rate, int(given) if given else length)
        extra["dfe_preset"] = ModelDfe(extra["ffe_preset"])
    elif extra.get("ffe_preset") == "pair":
        extra["ffe_preset"] = PairPreset(rate, length)
        extra["dfe_preset"] = ModelDfe(extra["ffe_preset"])
    elif str(extra.get("preset")).startswith(("file", "late")):
        given = extra["preset"].split(":")
        name = pg.preset_name(int(given[1]) if len(given) > 1 else length, rate, "ap" if ap else "full",
                              given[0] == "late")
        pc, ffe, dfe = pg.read_presets(os.path.join(CASE_DIR, "presets.txt"))[name]
        extra["preset"] = (ffe, dfe)
        extra["ffe_pc"] = bool(pc)
    elif extra.get("ffe_preset") == "case":
        extra["ffe_preset"] = CasePreset(case)
        if extra.get("dfe_preset") == "case":
            extra["dfe_preset"] = CaseDfe(case)
    opts = am.Options(ap_build=ap, noise=noisy, seed=seed, trace_every=1000, guard=True, **extra)
    res = am.simulate(case, rate, settings, plan, opts)
    tadp = plan.quiet + settings.holdoff + settings.t_settle
    train = [(t[0], min(t[3])) for t in res.trace if t[1] == am.TRAIN and t[2] in (am.TDFE, am.TADP)]
    settle = -1
    if train:
        final = train[-1][1]
        settle = train[-1][0]
        for vector, snr in reversed(train):
            if abs(snr - final) > 1.0:
                break
            settle = vector
        settle -= tadp
    return job, res, settle


def line(job, res, settle):
    name, length, rate, ap, noisy, seed = job[:6]
    g = res.guard or {}
    export = res.export_vector - (job[7].quiet + job[6].holdoff + job[6].t_settle) if res.exported else -1
    errors = res.symbol_errors.sum() if res.symbol_errors is not None else -1
    text = (f"{name:12s} {length:3d}m {rate:3s} {'ap  ' if ap else 'full'} {'noisy' if noisy else 'clean'} "
            f"seed {seed} export {export:7d} settle {settle:7d} errors {errors:6d} "
            f"snr {' '.join(f'{v:5.2f}' for v in res.snr)}")
    text += f" restarts {res.restarts} rejected {res.guard_fails}" + (" retrain" if res.retrain else "")
    for vector, m in res.rejected:
        text += (f" [reject {vector} gain {' '.join(f'{v:.0f}' for v in m['gain'])}"
                 f" main {' '.join(str(v) for v in m['main'])} b1 {' '.join(f'{v:.0f}' for v in m['b1'])}]")
    if res.tset_level is not None:
        text += f" level {' '.join(f'{v:5.0f}' for v in res.tset_level)}"
    if g:
        text += (f" | g0 {' '.join(f'{v:5.2f}' for v in g['g0'])} pre1 {' '.join(f'{v:5.2f}' for v in g['pre1'])}"
                 f" b1 {' '.join(f'{v:5.2f}' for v in g['b1'])} peak {' '.join(str(v) for v in g['peak'])}"
                 f" fsum {' '.join(f'{v:4.2f}' for v in g['fsum'])}")
    return text


# ============================================================================
# Candidates
# ============================================================================

BASE = am.PROPOSED


def candidate(name, **extra):
    settings = replace(extra.pop("base", BASE), **extra.pop("settings", {}))
    return name, settings, extra


CANDIDATES = dict(
    (c[0], c) for c in (
        candidate("base"),
        candidate("collapse", settings=dict(ffe_start=5)),
        candidate("hold", settings=dict(ffe_hold=8192)),
        candidate("hold_anneal", settings=dict(ffe_hold=8192), train_floor=13, dfe_floor=8),
        candidate("anneal", train_floor=13, dfe_floor=8),
        candidate("hold_pc", precond=0.75, precond_order=2, settings=dict(ffe_hold=8192, ffe_start=6)),
        candidate("reference", reference=6),
        candidate("table_hold", settings=dict(ffe_hold=8192), ffe_preset="table", dfe_preset="table"),
        candidate("table_ref", reference=6, ffe_preset="table", dfe_preset="table"),
        candidate("model90_hold", settings=dict(ffe_hold=8192), ffe_preset="model90"),
        candidate("model_hold", settings=dict(ffe_hold=8192), ffe_preset="model"),
        candidate("case_hold", settings=dict(ffe_hold=8192), ffe_preset="case", dfe_preset="case"),
        candidate("model_strict", ffe_preset="model", settings=dict(ffe_hold=8192, export_mse=0x300)),
        candidate("model_anneal", ffe_preset="model", train_floor=13, dfe_floor=8,
                  settings=dict(ffe_hold=8192, export_mse=0x300)),
        candidate("late", reference=7),
        candidate("pair_hold", settings=dict(ffe_hold=8192), ffe_preset="pair"),
        candidate("pair_pc", settings=dict(ffe_hold=8192), ffe_preset="pair", precond=0.75, precond_order=2),
        candidate("model_pc", settings=dict(ffe_hold=8192), ffe_preset="model", precond=0.75, precond_order=2),
        candidate("model_pc_dwell", ffe_preset="model", precond=0.75, precond_order=2,
                  settings=dict(ffe_hold=8192, export_dwell=0x4000)),
        candidate("scheme", preset="file", base=am.RESET_SETTINGS),
        candidate("scheme_late", preset="late", base=am.RESET_SETTINGS),
        candidate("scheme_30", preset="file:30", base=am.RESET_SETTINGS),
    ))


# ============================================================================
# Canceller tracking in DATA
# ============================================================================

def push(job):
    """Largest echo tap of pair 0 moved down by ref/fraction at DATA entry, registers at reset."""
    rate, strobes, fraction, shift, seed = job
    case = cm.read_case(os.path.join(CASE_DIR, f"ch_30m_{rate}.txt"))
    tap = int(np.argmax(np.abs(case.echo_taps(0, 256))))
    ref = int(case.coef[tap])
    delta = ref // fraction
    res = am.simulate(case, rate, am.CANC_STUDY, am.Plan(0, 0, strobes),
                      am.Options(seed=seed, preset_canceller=True, preset_equalizer=True,
                                 echo_push=(tap, -delta), regressor_shift=shift))
    moved = res.echo[:, tap] - res.echo_start

    # peak at the slicer in levels, precoder output up to 512 codes, cursor tap of the FFE only
    peak = delta / 2.0**20 * 512.0 * case.ffe_taps(0)[cm.FFE_CURSOR] / 2.0**13 / 128.0
    return (f"push {rate:3s} strobes {strobes:6d} ref/{fraction:<3d} ({delta:7d} LSB, peak {peak:4.2f}) "
            f"shift {shift:2d} "
            f"seed {seed} moved {' '.join(f'{v:8.0f}' for v in moved)} "
            f"snr {' '.join(f'{v:5.1f}' for v in res.snr)}")


def sawtooth_gain(peaks, count=2000000):
    """DATA update against the correct one for a uniform residual of the given peak in levels."""
    u = np.random.default_rng(1).uniform(-1.0, 1.0, count)
    gains = []
    for peak in peaks:
        wrapped = peak * u - 2.0 * np.floor((peak * u + 1.0) / 2.0)
        gains.append(np.mean(wrapped * u) / (peak * np.mean(u * u)))
    return gains


# ============================================================================
# FFE regressor spread
# ============================================================================

def spread(length, rate, a=0.75, order=2):
    """Eigenvalue spread of the FFE regressor of pair 0, plain and with Q^T Q."""
    from scipy.linalg import toeplitz
    case = cm.read_case(os.path.join(CASE_DIR, f"ch_{length}m_{rate}.txt"))
    _, taps = cm.symbol_taps(case.cable[0], case.lead, case.osr, 0)
    lags = np.concatenate([np.correlate(taps, taps, "full")[len(taps) - 1:], np.zeros(cm.FFE_TAPS)])
    corr = toeplitz(lags[:cm.FFE_TAPS])
    q = np.array([1.0])
    for _ in range(order):
        q = np.convolve(q, [1.0, -a])
    pre = np.concatenate([np.correlate(q, q, "full")[len(q) - 1:], np.zeros(cm.FFE_TAPS)])
    plain = np.linalg.eigvalsh(corr)
    shaped = np.sort(np.real(np.linalg.eigvals(toeplitz(pre[:cm.FFE_TAPS]) @ corr)))

    # taps 0 to 6 with the symbols before the cursor symbol removed, as a DFE leaves them
    ahead = []
    for p in range(cm.PAIRS):
        first, taps = cm.symbol_taps(case.cable[p], case.lead, case.osr, 0)
        rows = np.zeros((cm.FFE_CURSOR + 1, cm.FFE_CURSOR + 1))
        for k in range(cm.FFE_CURSOR + 1):
            for j in range(first, first + len(taps)):
                if 0 <= k + j <= cm.FFE_CURSOR:
                    rows[k, cm.FFE_CURSOR - k - j] += taps[j - first]
        values = np.linalg.eigvalsh(rows @ rows.T)
        ahead.append(values[-1] / values[0])
    return plain[-1] / plain[0], shaped[-1] / shaped[0], min(ahead), max(ahead)


def main():
    parser = argparse.ArgumentParser(description="training schedule candidates")
    parser.add_argument("--cand", nargs="+", default=["base", "hold", "model_hold"])
    parser.add_argument("--chan", nargs="+", default=["100:10g:full", "30:2g5:full", "55:10g:full", "100:5g:ap"],
                        help="length:rate:build")
    parser.add_argument("--seeds", type=int, nargs="+", default=[1, 2, 3])
    parser.add_argument("--train", type=int, default=60000)
    parser.add_argument("--quiet", type=int, default=30000)
    parser.add_argument("--data", type=int, default=16000)
    parser.add_argument("--noise", action="store_true")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--push", action="store_true", help="canceller tracking in DATA instead")
    parser.add_argument("--spread", action="store_true", help="FFE regressor spread instead")
    parser.add_argument("--set", nargs="+", default=[], metavar="FIELD=VALUE",
                        help="register fields of the candidates, for example export_dwell=0x4000")
    args = parser.parse_args()

    if args.spread:
        for length, rate in ((30, "2g5"), (55, "10g"), (100, "5g"), (100, "10g")):
            plain, shaped, low, high = spread(length, rate)
            print(f"spread {length:3d}m {rate:3s} plain {plain:7.0f} preconditioned {shaped:5.0f} "
                  f"pre-cursor taps {low:5.0f} to {high:5.0f}")
        return

    if args.push:
        peaks = (0.9, 1.0, 1.2, 1.4, 1.6, 2.0, 2.5)
        print("gain " + " ".join(f"{p:.1f}:{g:.2f}" for p, g in zip(peaks, sawtooth_gain(peaks))))
        jobs = [(rate, 2500, fraction, shift, seed) for rate in ("10g", "2g5")
                for fraction in (4, 8, 16, 64) for shift in (0,) for seed in args.seeds]
        jobs += [(rate, 2500, 64, shift, args.seeds[0]) for rate in ("10g", "2g5") for shift in (-1, 1)]
        with ProcessPoolExecutor(min(3, args.jobs)) as pool:
            for text in pool.map(push, jobs):
                print(text, flush=True)
        return

    jobs = []
    for name in args.cand:
        _, settings, extra = CANDIDATES[name]
        settings = replace(settings, **{key: int(value, 0) for key, value in
                                        (item.split("=") for item in args.set)})
        for chan in args.chan:
            length, rate, build = chan.split(":")
            ap = build == "ap"
            scale = 2 if ap else 1
            plan = am.Plan(args.quiet * scale, args.train * scale, args.data * scale)
            for seed in args.seeds:
                jobs.append((name, int(length), rate, ap, args.noise, seed, settings, plan, extra))
    with ProcessPoolExecutor(min(3, args.jobs)) as pool:
        for job, res, settle in pool.map(run, jobs):
            print(line(job, res, settle), flush=True)


if __name__ == "__main__":
    main()

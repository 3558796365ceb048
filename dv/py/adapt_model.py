#!/usr/bin/env python3
# ============================================================================
# adapt_model.py : double-precision model of the adaptive receiver
# ============================================================================

import argparse
import os
import sys
import time
from dataclasses import dataclass, field, replace

import numpy as np
from numpy.lib.stride_tricks import sliding_window_view

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import common as cm
import ref_model

# ============================================================================
# Constants
# ============================================================================

QUIET, TRAIN, DATA = 1, 2, 3
OFF_PHASE, HOLD, QSET, QCAN, TSET, TADP, DTRK, TDFE = range(8)
BLOCKS      = 8
DFE_TAPS    = 48
PAM2_CODE   = 288
ADC_MIN     = -512
ADC_MAX     = 511
MSE_SHIFT   = 11
GAIN_BLOCK  = 16384      # symbols of one guard gain measure
SNR_WINDOW  = 8192       # symbols per pair at the end of DATA

PERIOD = {(False, "10g"): 1, (False, "5g"): 2, (False, "2g5"): 4,
          (True, "5g"): 1, (True, "2g5"): 2}


# ============================================================================
# Register settings
# ============================================================================

@dataclass
class Settings:
    canc_q:       int = 7
    canc_t:       int = 10
    canc_d:       int = 10
    ffe_start:    int = 8
    ffe_floor:    int = 11
    dfe_shift:    int = 6
    holdoff:      int = 64
    anneal:       int = 2048
    q_settle:     int = 1024
    t_settle:     int = 1024
    ffe_init:     int = 0x4000
    export_mse:   int = 0x400
    export_dwell: int = 0x100
    ffe_hold:     int = 0        # strobes of TDFE
    train_limit:  int = 0        # TDFE and TADP without an export, units of 256 strobes, 0 for none
    gain_en:      bool = False
    main_en:      bool = False
    b1_en:        bool = False
    restart_limit: int = 0
    gain_min:     int = 864
    gain_max:     int = 1440
    b1_window:    int = 0x800

    def words(self):
        return {
            "CANC_STEP":    self.canc_q | self.canc_t << 8 | self.canc_d << 16,
            "FFE_STEP":     self.ffe_start | self.ffe_floor << 8 | self.dfe_shift << 16,
            "SCHED_HOLD":   self.holdoff | self.anneal << 16,
            "SCHED_SETTLE": self.q_settle | self.t_settle << 16,
            "FFE_INIT":     self.ffe_init & 0xFFFFF,
            "EXPORT_MSE":   self.export_mse,
            "EXPORT_DWELL": self.export_dwell,
            "SCHED_TRAIN":  self.ffe_hold | self.train_limit << 16,
            "GUARD_GAIN":   self.gain_min | self.gain_max << 16,
            "GUARD_CTRL":   (int(self.gain_en) | int(self.main_en) << 1 | int(self.b1_en) << 2
                             | self.restart_limit << 8 | self.b1_window << 16),
        }


# register values before the training redesign, kept for the canceller study
CANC_STUDY = Settings()

# proposed register values of the training study, FFE_HOLD and the guard off
PROPOSED = Settings(canc_q=6, canc_t=12, canc_d=13, ffe_start=8, ffe_floor=11, dfe_shift=5,
                    holdoff=64, anneal=4096, q_settle=256, t_settle=256, ffe_init=0x4000,
                    export_mse=0xC00, export_dwell=0x800)

# reset values of the registers
RESET_SETTINGS = Settings(canc_q=6, canc_t=12, canc_d=13, ffe_start=8, ffe_floor=11, dfe_shift=5,
                          holdoff=64, anneal=4096, q_settle=256, t_settle=256, ffe_init=0x4000,
                          export_mse=0xC00, export_dwell=0x4000, ffe_hold=8192, train_limit=0x100,
                          gain_en=True, main_en=True, b1_en=True, restart_limit=3,
                          gain_min=864, gain_max=1440, b1_window=0x800)

# A first FFE step at shift 8 can be thrown by a low-frequency stretch of the
# training data at 10G and leave a displaced precoder. These values start the
# anneal at 9 and give it two steps of 8192.
SPREAD_FIX = replace(RESET_SETTINGS, ffe_start=9, anneal=8192)


@dataclass
class Plan:
    quiet: int = 30000       # vectors in each mode
    train: int = 40000
    data:  int = 16000


@dataclass
class Options:
    ap_build:         bool = False
    noise:            bool = False
    seed:             int = 1
    phase:            tuple = (0, 0, 0, 0)   # sampling phase codes per pair
    regressor_shift:  int = 0                # canceller regressor moved by this many symbols
    pair_taps_rule:   bool = True            # taps 5 and 7 move together in DATA
    trace_every:      int = 0                # vectors between trace points, 0 for none
    preset_canceller: bool = False           # start from the case's fixed canceller words
    preset_equalizer: bool = False           # case FFE from the start, case precoder in DATA
    preset:           tuple = None           # (W[4][24], Bd[4][48]) loaded at the end of TSET, PRESET_EN
    ffe_pc:           bool = False           # FFE_PC, Q^T Q with a = 0.75, order 2, in TRAIN
    # training candidates, off by default
    precond:          float = 0.0            # a of the FFE gradient preconditioner Q = (1 - a z^-1)^order
    precond_order:    int = 0
    ffe_preset:       object = None          # callable (TSET level per pair) -> FFE filter taps per pair
    dfe_preset:       object = None          # callable (TSET level per pair) -> DFE taps b per pair
    train_floor:      int = -1               # FFE shift that ends the TRAIN anneal, -1 for FFE_FLOOR
    dfe_floor:        int = -1               # DFE shift stepping with A up to this, -1 for fixed DFE_SHIFT
    ffe_last:         int = 23               # last FFE tap updated in TRAIN, later taps held
    guard:            bool = False           # collect the export guard quantities
    echo_push:        tuple = None           # (tap, delta in stored LSB) added to echo taps at DATA entry
    reference:        int = -1               # TRAIN decisions from the partner symbol this many symbols back
    snr_window:       int = SNR_WINDOW        # symbols per pair at the end of DATA for the SNR
    error_skip:       int = 2000             # DATA vectors before the symbol errors are counted


@dataclass
class Result:
    snr:          np.ndarray = None
    residual:     np.ndarray = None
    exported:     bool = False
    export_vector: int = -1
    export_taps:  np.ndarray = None
    ffe:          np.ndarray = None
    dfe:          np.ndarray = None
    echo:         np.ndarray = None
    mse_train:    np.ndarray = None
    limited:      int = 0
    trace:        list = field(default_factory=list)
    guard:        dict = None
    tset_level:   np.ndarray = None
    symbol_errors: np.ndarray = None
    echo_start:   np.ndarray = None
    restarts:     int = 0
    guard_fails:  int = 0
    retrain:      bool = False
    rejected:     list = field(default_factory=list)
    guard_gain:   np.ndarray = None          # gain measure of every pair at the last guard judgment
    guard_ffe:    np.ndarray = None          # FFE taps at that judgment
    data_power:   np.ndarray = None


# ============================================================================
# Channel on the symbol grid
# ============================================================================

def rnd(value, shift):
    """Shift rounded half up, as every stored update is formed."""
    return np.floor(value / 2.0**shift + 0.5)


def symbol_response(response, case, phase):
    first, taps = cm.symbol_taps(response, case.lead, case.osr, phase)
    return first, taps


def channel_out(codes, response, case, phase):
    first, taps = symbol_response(response, case, phase)
    return cm.apply_taps(codes.astype(float), first, taps)


# ============================================================================
# Schedule
# ============================================================================

class Schedule:
    """Phase seen by the updates of every vector.

    A phase applies from the cycle after the strobe that enters it, and a
    unit reads it when it writes an update, about 20 clocks after the ADC
    strobe, so vector w sees the phase entered by the strobe of w + lag.
    A restart at strobe w puts TSET back with T = 0 and reruns the rest.
    """

    def __init__(self, settings, modes, lag):
        self.s = settings
        self.modes = modes
        self.lag = lag
        count = len(modes)
        self.after = np.zeros(count, dtype=np.int64)
        self.starts = np.full(count, -1, dtype=np.int64)
        self.adapt_from = np.full(count, -1, dtype=np.int64)
        self.enter_tset = np.zeros(count, dtype=bool)
        self.leave_tset = np.zeros(count, dtype=bool)
        self.run(0, OFF_PHASE, 0, 0, -1, -1)

    def run(self, first, phase, timer, previous, start, adapt):
        bounds = {HOLD: self.s.holdoff, QSET: self.s.q_settle, TSET: self.s.t_settle, TDFE: self.s.ffe_hold}
        self.leave_tset[first:] = False
        for w in range(first, len(self.modes)):
            mode = self.modes[w]
            if mode != previous:
                phase, timer, start, adapt = (OFF_PHASE if mode == 0 else HOLD), 0, -1, -1
            elif phase in bounds:
                if timer + 1 >= max(1, bounds[phase]):
                    timer = 0
                    if phase == HOLD:
                        phase = {QUIET: QSET, TRAIN: TSET, DATA: DTRK}[mode]
                        self.enter_tset[w] = phase == TSET
                    elif phase == QSET:
                        phase = QCAN
                    elif phase == TSET and self.s.ffe_hold:
                        phase = TDFE
                        adapt = w
                        self.leave_tset[w] = True
                    else:
                        adapt = w if phase == TSET else adapt
                        self.leave_tset[w] = phase == TSET
                        phase = TADP
                        start = w
                else:
                    timer += 1
            self.after[w] = phase
            self.starts[w] = start
            self.adapt_from[w] = adapt
            previous = mode
        index = np.minimum(np.arange(len(self.modes)) + self.lag, len(self.modes) - 1)
        self.phase = self.after[index]
        self.tadp_start = self.starts[index] - self.lag

    def restart(self, w):
        """The strobe of vector w enters TSET again."""
        self.enter_tset[w:] = False
        self.enter_tset[w] = True
        self.after[w] = TSET
        self.starts[w] = -1
        self.adapt_from[w] = -1
        self.run(w + 1, TSET, 0, self.modes[w], -1, -1)

    def anneal(self, w, floor=-1):
        """FFE shift A of vector w in TADP, FFE_START from the strobe that enters it."""
        floor = self.s.ffe_floor if floor < 0 else floor
        start = self.tadp_start[w]
        steps = (w - start) // max(1, self.s.anneal)
        return min(floor, self.s.ffe_start + steps) if self.s.ffe_start < floor else self.s.ffe_start


# ============================================================================
# Simulation
# ============================================================================

def simulate(case, rate, settings, plan, opts):
    ap = opts.ap_build
    lanes = 1 if ap else 2
    period = PERIOD[(ap, rate)]
    log_period = int(np.log2(period))
    echo_taps = cm.ECHO_TAPS[ap]
    next_taps = cm.NEXT_TAPS[ap]
    adj_vectors = 23 if lanes == 1 else 12
    rng = np.random.default_rng(opts.seed)

    modes = np.concatenate([np.full(plan.quiet, QUIET), np.full(plan.train, TRAIN),
                            np.full(plan.data, DATA)]).astype(np.int64)
    sched = Schedule(settings, modes, -(-20 // period))
    vectors = len(modes)
    count = vectors * lanes
    sym_mode = np.repeat(modes, lanes)
    data_start = (plan.quiet + plan.train) * lanes

    # own transmit codes
    own = np.where(rng.integers(0, 2, size=(cm.PAIRS, count)) == 1, PAM2_CODE, -PAM2_CODE).astype(np.int64)
    levels = 2.0 * rng.integers(0, 16, size=(cm.PAIRS, count - data_start)) - 15.0
    taps_own = np.array([case.thp[p] / 8192.0 for p in range(cm.PAIRS)])
    own[:, data_start:] = ref_model.precode(levels, taps_own)
    own[:, sym_mode == 0] = 0

    # partner codes before DATA
    partner = np.zeros((cm.PAIRS, count), dtype=np.int64)
    train = sym_mode == TRAIN
    bits = rng.integers(0, 16, size=(cm.PAIRS, count))
    partner[:, train] = np.where((bits[:, train] & 1) == 1, PAM2_CODE, -PAM2_CODE)
    partner_index = bits
    white = rng.standard_normal((cm.PAIRS, count)) * (case.noise if opts.noise else 0.0)

    # echo and NEXT at the ADC, then everything but the far end
    near = np.zeros((cm.PAIRS, count))
    echo_adc = np.zeros((cm.PAIRS, count))
    for p in range(cm.PAIRS):
        echo_adc[p] = channel_out(own[p], case.echo[p], case, opts.phase[p])
        near[p] = echo_adc[p].copy()
        for a in cm.others(p):
            near[p] += channel_out(own[a], case.next[(p, a)], case, opts.phase[p])
    far = np.zeros((cm.PAIRS, count))
    for p in range(cm.PAIRS):
        far[p] = channel_out(partner[p], case.cable[p], case, opts.phase[p])

    def adc(lo, hi):
        return np.clip(np.floor(far[:, lo:hi] + near[:, lo:hi] + white[:, lo:hi] + 0.5), ADC_MIN, ADC_MAX)

    samples = adc(0, count)

    # regressor windows, own codes padded for history and look-ahead
    pad_e = np.concatenate([np.zeros((cm.PAIRS, echo_taps)), own.astype(float),
                            np.zeros((cm.PAIRS, 16))], axis=1)
    pad_n = np.concatenate([np.zeros((cm.PAIRS, next_taps)), own.astype(float),
                            np.zeros((cm.PAIRS, 16))], axis=1)
    win_e = sliding_window_view(pad_e, echo_taps, axis=1)
    win_n = sliding_window_view(pad_n, next_taps, axis=1)
    aggressor = np.array([cm.others(p) for p in range(cm.PAIRS)])

    def regress(win, taps, lo, hi, shift=0):
        # row i holds x[lo + i + 6 - k] for k = 0 .. taps-1
        start = lo + cm.CANC_LEAD + 1 + shift
        return win[:, start:hi + cm.CANC_LEAD + 1 + shift, ::-1]

    block_e = np.arange(echo_taps) // (echo_taps // BLOCKS)
    block_n = np.arange(next_taps) // (next_taps // BLOCKS)

    # state, in the stored units of the coefficient bus
    w_echo = np.zeros((cm.PAIRS, echo_taps))
    w_next = np.zeros((cm.PAIRS, 3, next_taps))
    w_ffe = np.zeros((cm.PAIRS, cm.FFE_TAPS))
    if opts.preset_canceller:
        for p in range(cm.PAIRS):
            w_echo[p] = case.echo_taps(p, echo_taps) * 256.0
            for j in range(3):
                w_next[p, j] = case.next_taps(p, j, next_taps) * 256.0
    w_dfe = np.zeros((cm.PAIRS, DFE_TAPS))
    if opts.preset_equalizer and plan.train == 0:
        w_ffe[:] = np.array([case.ffe_taps(p) for p in range(cm.PAIRS)]) * 256.0
    canc = np.zeros((cm.PAIRS, count + cm.FFE_TAPS))      # C, with 24 leading zeros
    err = np.zeros((cm.PAIRS, count + cm.FFE_TAPS))       # err, 24 trailing zeros
    soft = np.zeros((cm.PAIRS, count))
    ffe_out = np.zeros((cm.PAIRS, count))
    train_floor = settings.ffe_floor if opts.train_floor < 0 else opts.train_floor
    tset_sum = np.zeros(cm.PAIRS)
    tset_count = 0
    preset_done = False
    precond = (0.75, 2) if opts.ffe_pc else (opts.precond, opts.precond_order)
    train_first = plan.quiet * lanes
    if opts.preset is not None:
        b1_preset = np.floor(np.asarray(opts.preset[1], dtype=float)[:, 0] / 256.0)
    sign = np.zeros((cm.PAIRS, count + DFE_TAPS))         # s, with 48 leading zeros
    mse = np.zeros(cm.PAIRS)
    dwell = 0
    export_taps = None
    export_vector = -1
    limited = 0
    adjoint_next = 0                                      # next vector for the adjoint error
    result = Result()
    decay = 1.0 - 2.0 ** -MSE_SHIFT

    # update delays in vectors, from the write cycle to the first vector that reads it
    delay_ffe = -(-19 // period)
    delay_dfe = -(-4 // period)
    delay_quiet = -(-11 // period)
    delay_adjoint = -(-27 // period)
    pending = []

    def post(landing, target, delta):
        pending.append((landing, target, delta))

    block_vectors = 8
    w = 0
    while w < vectors:
        keep = []
        for landing, target, delta in pending:
            if landing <= w:
                target += delta
            else:
                keep.append((landing, target, delta))
        pending = keep
        hi_w = min(vectors, w + block_vectors)
        # one mode and phase per block
        for cut in range(w + 1, hi_w):
            if modes[cut] != modes[w] or sched.phase[cut] != sched.phase[w] or sched.enter_tset[cut - 1] \
                    or sched.leave_tset[cut - 1]:
                hi_w = cut
                break
        lo, hi = w * lanes, hi_w * lanes
        mode = modes[w]
        phase = sched.phase[w]

        # partner switches to its precoder at DATA entry with the exported set
        if lo == data_start:
            if opts.guard and result.guard is None:
                result.guard = guard_quantities(ffe_out, sign, lo - lanes, lo, settings.export_dwell * lanes,
                                                w_ffe, w_dfe)
            if opts.echo_push is not None:
                w_echo[:, opts.echo_push[0]] += opts.echo_push[1]
                result.echo_start = w_echo[:, opts.echo_push[0]].copy()
            if opts.preset_equalizer:
                export_taps = np.array([case.thp[p] for p in range(cm.PAIRS)], dtype=np.int64)
            if export_taps is None:
                export_taps = np.zeros((cm.PAIRS, DFE_TAPS), dtype=np.int64)
            result.exported = export_vector >= 0
            result.export_taps = export_taps.copy()
            data_levels = 2.0 * (partner_index[:, data_start:]) - 15.0
            partner[:, data_start:] = ref_model.precode(data_levels, export_taps / 8192.0)
            for p in range(cm.PAIRS):
                far[p] = channel_out(partner[p], case.cable[p], case, opts.phase[p])
            samples[:, data_start:] = adc(data_start, count)

        # canceller output
        reg_e = regress(win_e, echo_taps, lo, hi)
        reg_n = regress(win_n, next_taps, lo, hi)[aggressor]
        replica = np.einsum("plk,pk->pl", reg_e, w_echo) + np.einsum("pjlk,pjk->pl", reg_n, w_next)
        c_block = 16.0 * samples[:, lo:hi] - replica / 2.0**20
        canc[:, cm.FFE_TAPS + lo:cm.FFE_TAPS + hi] = c_block

        # level in TSET and the preset at the first TADP vector
        if phase == TSET:
            tset_sum += np.abs(c_block).sum(axis=1)
            tset_count += hi - lo
        if phase in (TDFE, TADP) and opts.ffe_preset is not None and not preset_done:
            result.tset_level = tset_sum / max(1, tset_count)
            w_ffe[:] = np.asarray(opts.ffe_preset(result.tset_level), dtype=float) * 256.0
            pending = [item for item in pending if item[1] is not w_ffe]
            if opts.dfe_preset is not None:
                w_dfe[:] = np.asarray(opts.dfe_preset(result.tset_level), dtype=float) * 2.0**21
                pending = [item for item in pending if item[1] is not w_dfe]
            preset_done = True

        # FFE
        c_win = sliding_window_view(canc[:, lo + 1:cm.FFE_TAPS + hi], cm.FFE_TAPS, axis=1)[:, :, ::-1]
        y = np.einsum("plk,pk->pl", c_win, w_ffe) / 2.0**28 * 128.0
        ffe_out[:, lo:hi] = y

        # DFE and slicer, units of 1/128 level
        if mode == TRAIN:
            q = np.empty_like(y)
            d = np.empty_like(y)
            bd = w_dfe[:, ::-1] * 9.0 / 2.0**14
            for i in range(hi - lo):
                n = lo + i
                r = np.einsum("pk,pk->p", bd, sign[:, n:n + DFE_TAPS])
                q[:, i] = np.clip(y[:, i] - r, -2048.0, 2047.0)
                d[:, i] = np.where(q[:, i] >= 0, 9.0, -9.0)
                if opts.reference >= 0 and phase == TADP:
                    d[:, i] = 9.0 * np.sign(partner[:, n - opts.reference])
                sign[:, n + DFE_TAPS] = np.sign(d[:, i])
        elif mode == DATA:
            q = y - 4096.0 * np.floor((y + 2048.0) / 4096.0)
            d = 2.0 * np.floor(q / 256.0) + 1.0
        else:
            q = np.clip(y, -2048.0, 2047.0)
            d = np.where(q >= 0, 9.0, -9.0)
            sign[:, lo + DFE_TAPS:hi + DFE_TAPS] = np.sign(d)
        e = q - 128.0 * d
        soft[:, lo:hi] = q
        err[:, lo:hi] = e

        # MSE estimate over TRAIN and DATA
        if mode in (TRAIN, DATA):
            v = 256.0 * np.clip(e, -2048.0, 2047.0) ** 2
            span = hi - lo
            weight = (1.0 - decay) * decay ** np.arange(span - 1, -1, -1)
            mse = decay ** span * mse + v @ weight

        # FFE update
        ffe_shift = None
        if phase == TADP:
            ffe_shift = sched.anneal(w, train_floor)
        elif phase == DTRK:
            ffe_shift = settings.ffe_floor
        if ffe_shift is not None:
            count_v = hi_w - w
            grad = np.einsum("pvl,pvlk->pvk", e.reshape(cm.PAIRS, count_v, lanes),
                             c_win.reshape(cm.PAIRS, count_v, lanes, cm.FFE_TAPS))
            # preconditioner Q^T Q on the TRAIN gradient, truncated to the 24 taps
            if mode == TRAIN:
                for _ in range(precond[1]):
                    grad[:, :, :-1] -= precond[0] * grad[:, :, 1:].copy()
                for _ in range(precond[1]):
                    grad[:, :, 1:] -= precond[0] * grad[:, :, :-1].copy()
            step = rnd(grad, ffe_shift)
            if mode == TRAIN:
                step[:, :, opts.ffe_last + 1:] = 0.0
            if mode == DATA and opts.pair_taps_rule:
                mean = np.floor(0.5 * (step[:, :, 5] + step[:, :, 7]))
                step[:, :, 5] = mean
                step[:, :, 7] = mean
            post(hi_w + delay_ffe, w_ffe, -step.sum(axis=1))

        # DFE update until the export
        if phase in (TDFE, TADP) and export_vector < 0:
            s_win = sliding_window_view(sign[:, lo:hi + DFE_TAPS - 1], DFE_TAPS, axis=1)[:, :, ::-1]
            count_v = hi_w - w
            grad = np.einsum("pvl,pvlk->pvk", e.reshape(cm.PAIRS, count_v, lanes),
                             s_win.reshape(cm.PAIRS, count_v, lanes, DFE_TAPS))
            dfe_shift = settings.dfe_shift
            if opts.dfe_floor >= 0:
                steps = sched.anneal(w, train_floor) - settings.ffe_start if phase == TADP else 0
                dfe_shift = min(opts.dfe_floor, settings.dfe_shift + max(0, steps))
            post(hi_w + delay_dfe, w_dfe, rnd(64.0 * grad, dfe_shift).sum(axis=1))

        # canceller error vectors of this block, with their round-robin blocks
        source = None
        if phase == QCAN:
            source = (w, hi_w, c_block, settings.canc_q)
        elif phase in (TDFE, TADP, DTRK):
            ready = hi_w - adj_vectors
            first = max(adjoint_next, 0)
            if ready > first:
                a_lo, a_hi = first * lanes, ready * lanes
                e_win = sliding_window_view(err[:, a_lo:a_hi + cm.FFE_TAPS - 1], cm.FFE_TAPS, axis=1)
                fa = w_ffe / 2.0**12
                ef = np.clip(rnd(np.einsum("plk,pk->pl", e_win, np.floor(fa)), 8), -32768.0, 32767.0)
                valid = np.repeat(modes[first:ready] >= TRAIN, lanes)
                ef = ef * valid
                shift = settings.canc_d if phase == DTRK else settings.canc_t
                source = (first, ready, ef, shift)
                adjoint_next = ready
        if phase not in (TDFE, TADP, DTRK):
            adjoint_next = hi_w

        if source is not None:
            v_lo, v_hi, ec, shift = source
            shift += log_period
            rows = (v_hi - v_lo) * lanes
            owner = np.repeat(np.arange(v_lo, v_hi), lanes)
            mask = np.zeros((rows, BLOCKS))
            for i in range(period):
                mask[np.arange(rows), (owner * period + i) % BLOCKS] = 1.0
            s_lo, s_hi = v_lo * lanes, v_hi * lanes
            reg_e = regress(win_e, echo_taps, s_lo, s_hi, opts.regressor_shift)
            reg_n = regress(win_n, next_taps, s_lo, s_hi, opts.regressor_shift)[aggressor]
            count_v = v_hi - v_lo
            ec_v = ec.reshape(cm.PAIRS, count_v, lanes)
            g_e = np.einsum("pvl,pvlk->pvk", ec_v, reg_e.reshape(cm.PAIRS, count_v, lanes, echo_taps))
            g_n = np.einsum("pvl,pjvlk->pjvk", ec_v, reg_n.reshape(cm.PAIRS, 3, count_v, lanes, next_taps))
            # each vector updates only the taps of its own round-robin blocks
            vector_mask = mask.reshape(count_v, lanes, BLOCKS)[:, 0, :]
            mask_e = vector_mask[:, block_e]
            mask_n = vector_mask[:, block_n]
            landing = hi_w + (delay_quiet if phase == QCAN else delay_adjoint)
            post(landing, w_echo, (rnd(g_e, shift) * mask_e[None]).sum(axis=1))
            post(landing, w_next, (rnd(g_n, shift) * mask_n[None, None]).sum(axis=2))

        # initialization at the strobe that enters TSET
        # initialization, cursor-only when TSET is entered or the preset when it ends
        if sched.enter_tset[hi_w - 1] and opts.preset is None:
            w_ffe[:] = 0.0
            w_ffe[:, cm.FFE_CURSOR] = settings.ffe_init * 256.0
            w_dfe[:] = 0.0
            pending = [item for item in pending if item[1] is not w_ffe and item[1] is not w_dfe]
            if opts.preset_equalizer:
                w_ffe[:] = np.array([case.ffe_taps(p) for p in range(cm.PAIRS)]) * 256.0
        if sched.leave_tset[hi_w - 1] and opts.preset is not None:
            w_ffe[:] = np.asarray(opts.preset[0], dtype=float)
            w_dfe[:] = np.asarray(opts.preset[1], dtype=float)
            pending = [item for item in pending if item[1] is not w_ffe and item[1] is not w_dfe]

        # export trigger and guard, checked per block
        restart = False
        if phase == TADP and export_vector < 0 and not result.retrain \
                and sched.anneal(w, train_floor) == train_floor:
            if np.all(np.floor(mse / 256.0) < settings.export_mse):
                dwell += hi_w - w
                if dwell >= settings.export_dwell:
                    passed, measures = export_guard(settings, opts, ffe_out, sign, train_first, hi,
                                                    w_ffe, w_dfe, b1_preset if opts.preset is not None else None)
                    result.guard_gain = measures["gain"].copy()
                    result.guard_ffe = w_ffe.copy()
                    if passed:
                        export_vector = hi_w
                        export_taps = np.floor(w_dfe / 256.0).astype(np.int64)
                        over = np.abs(export_taps[:, 0]) > 16383
                        limited = int(np.sum(over))
                        export_taps[:, 0] = np.clip(export_taps[:, 0], -16383, 16383)
                    else:
                        result.guard_fails += 1
                        result.rejected.append((hi_w - plan.quiet, measures))
                        restart = True
                    if opts.guard:
                        result.guard = guard_quantities(ffe_out, sign, lo, hi, settings.export_dwell * lanes,
                                                        w_ffe, w_dfe)
            else:
                dwell = 0
        else:
            dwell = 0

        # TRAIN_LIMIT on TDFE and TADP without an export
        start = sched.adapt_from[hi_w - 1]
        if settings.train_limit and mode == TRAIN and export_vector < 0 and start >= 0 \
                and not result.retrain and hi_w - start >= settings.train_limit * 256:
            restart = True
        if restart and hi_w < vectors and modes[hi_w] == TRAIN:
            if result.restarts + 1 > settings.restart_limit:
                result.retrain = True
            else:
                result.restarts += 1
                sched.restart(hi_w)

        if mode == TRAIN:
            result.mse_train = mse / 256.0 / 16384.0
        if opts.trace_every and (hi_w // opts.trace_every) != (w // opts.trace_every):
            span = slice(max(0, hi - 1024), hi)
            power = np.mean((err[:, span] / 128.0) ** 2, axis=1)
            resid = np.mean((canc[:, cm.FFE_TAPS + span.start:cm.FFE_TAPS + span.stop] / 16.0) ** 2, axis=1)
            result.trace.append((hi_w, int(mode), int(phase), 10.0 * np.log10(85.0 / np.maximum(power, 1e-12)),
                                 10.0 * np.log10(np.maximum(resid, 1e-12))))
        w = hi_w

    # steady-state slicer SNR over the end of DATA, and the error power per 1,024 DATA symbols
    span = slice(count - min(opts.snr_window, count - data_start), count)
    power = np.mean((err[:, span] / 128.0) ** 2, axis=1)
    result.snr = 10.0 * np.log10(85.0 / power)
    chunks = (count - data_start) // 1024
    tail = (err[:, data_start:data_start + chunks * 1024] / 128.0) ** 2
    result.data_power = tail.reshape(cm.PAIRS, chunks, 1024).mean(axis=2)

    # echo and NEXT residual with the final coefficients
    lo = count - min(SNR_WINDOW, count - data_start)
    reg_e = regress(win_e, echo_taps, lo, count)
    reg_n = regress(win_n, next_taps, lo, count)[aggressor]
    replica = (np.einsum("plk,pk->pl", reg_e, w_echo) + np.einsum("pjlk,pjk->pl", reg_n, w_next)) / 2.0**24
    residual = near[:, lo:count] - replica
    result.residual = 10.0 * np.log10(np.mean(echo_adc[:, lo:count] ** 2, axis=1)
                                      / np.mean(residual ** 2, axis=1))
    result.symbol_errors = symbol_errors(soft, partner_index, data_start + opts.error_skip * lanes, count)
    result.export_vector = export_vector
    result.limited = limited
    result.ffe = w_ffe.copy()
    result.dfe = w_dfe.copy()
    result.echo = w_echo.copy()
    return result


# ============================================================================
# Export guard quantities and symbol errors
# ============================================================================

def export_guard(settings, opts, ffe_out, sign, train_first, now, w_ffe, w_dfe, b1_preset):
    """Rules of the export guard for every pair, judged with the trigger."""
    blocks = (now - train_first) // GAIN_BLOCK
    gain = np.zeros(cm.PAIRS)
    if blocks > 0:
        first = train_first + (blocks - 1) * GAIN_BLOCK
        yu = np.floor(ffe_out[:, first:first + GAIN_BLOCK] + 0.5)
        gain = np.floor(np.sum(yu * sign[:, first + DFE_TAPS:first + DFE_TAPS + GAIN_BLOCK], axis=1) / GAIN_BLOCK)
    filt = np.abs(np.floor(w_ffe / 256.0))
    main = filt[:, cm.FFE_CURSOR] >= filt.max(axis=1)
    b1 = np.floor(w_dfe[:, 0] / 256.0)
    passed = True
    if settings.gain_en:
        passed &= bool(np.all((gain >= settings.gain_min) & (gain <= settings.gain_max)))
    if settings.main_en:
        passed &= bool(np.all(main))
    if settings.b1_en and b1_preset is not None:
        passed &= bool(np.all(np.abs(b1 - b1_preset) <= settings.b1_window))
    measures = {"gain": gain, "main": np.argmax(filt, axis=1), "b1": b1,
                "b1_preset": b1_preset}
    return passed, measures


def guard_quantities(ffe_out, sign, lo, hi, span, w_ffe, w_dfe):
    """FFE output against the PAM2 decisions over the dwell before the export."""
    start = max(DFE_TAPS, lo + DFE_TAPS - span)
    stop = hi + DFE_TAPS - 1
    y = ffe_out[:, start - DFE_TAPS:stop - DFE_TAPS]
    s = sign[:, start:stop]
    level = 9.0 * 128.0

    def corr(lag):
        # y[n] against s[n - lag]
        if lag >= 0:
            return np.mean(y[:, lag:] * s[:, :s.shape[1] - lag], axis=1) / level
        return np.mean(y[:, :lag] * s[:, -lag:], axis=1) / level

    taps = w_ffe / 2.0**22
    return {"g0": corr(0), "pre1": corr(-1), "post1": corr(1),
            "b1": w_dfe[:, 0] / 2.0**21, "bsum": np.abs(w_dfe).sum(axis=1) / 2.0**21,
            "peak": np.argmax(np.abs(taps), axis=1), "fsum": np.abs(taps).sum(axis=1)}


def symbol_errors(soft, index, first, count):
    """DATA decisions from symbol first on against the partner levels, best alignment."""
    if first + 64 >= count:
        return None
    decision = np.clip(2.0 * np.floor(soft[:, first:count] / 256.0) + 1.0, -15.0, 15.0)
    errors = np.zeros(cm.PAIRS, dtype=np.int64)
    for p in range(cm.PAIRS):
        best = None
        for lag in range(0, 40):
            sent = 2.0 * index[p, first - lag:count - lag] - 15.0
            wrong = int(np.count_nonzero(decision[p] != sent))
            best = wrong if best is None else min(best, wrong)
        errors[p] = best
    return errors


# ============================================================================
# Reference file
# ============================================================================

HEADER = "# generated by dv/py/adapt_model.py, do not edit"
BUILD_RATES = ((False, "10g"), (False, "5g"), (False, "2g5"), (True, "5g"), (True, "2g5"))
LENGTHS = (30, 55, 100)
PHASES = tuple(range(-64, 65, 16))
LONG_SEEDS = (1, 2, 3, 4, 5)
LONG_DATA = 4                      # DATA of the long runs, times the plan, as the long tests run it
SETTING_WORDS = ("CANC_STEP", "FFE_STEP", "SCHED_HOLD", "SCHED_SETTLE", "FFE_INIT", "EXPORT_MSE",
                 "EXPORT_DWELL", "SCHED_TRAIN", "GUARD_GAIN", "GUARD_CTRL")

# vectors of QUIET, TRAIN and DATA per build and rate; the DATA tracking
# settles within the DATA vectors before the SNR window
PLANS = {
    (False, "10g"): Plan(30000, 120000, 20480),
    (False, "5g"):  Plan(30000, 45000, 20480),
    (False, "2g5"): Plan(30000, 45000, 20480),
    (True, "5g"):   Plan(60000, 45000, 40960),
    (True, "2g5"):  Plan(60000, 45000, 40960),
}
WINDOW_SYMBOLS = 32768


def case_plan(ap, rate, length):
    return PLANS[(ap, rate)]


def window_vectors(plan, ap):
    """DATA vectors of the SNR window at the end of DATA, at least a quarter of DATA."""
    return max(plan.data // 4, WINDOW_SYMBOLS // (1 if ap else 2))


def reference_job(job):
    _, length, rate, ap, noisy, case_dir, settings, plan, phase, seed = job
    import preset_gen
    case = cm.read_case(os.path.join(case_dir, f"ch_{length}m_{rate}.txt"))
    name = preset_gen.preset_name(length, rate, "ap" if ap else "full")
    pc, ffe, dfe = preset_gen.read_presets(os.path.join(case_dir, "presets.txt"))[name]
    lanes = 1 if ap else 2
    res = simulate(case, rate, settings, plan,
                   Options(ap_build=ap, noise=noisy, seed=seed, phase=(phase,) * cm.PAIRS,
                           preset=(ffe, dfe), ffe_pc=bool(pc), error_skip=plan.data - window_vectors(plan, ap),
                           snr_window=window_vectors(plan, ap) * lanes))
    return job, res


def case_key(length, rate, ap, noisy):
    return f"{length} {rate} {'ap' if ap else 'full'} {'noisy' if noisy else 'clean'}"


def settings_lines(settings):
    words = settings.words()
    return ["# settings: " + " ".join(SETTING_WORDS),
            "settings " + " ".join(f"0x{words[k]:08X}" for k in SETTING_WORDS)]


def export_train(res, plan):
    return res.export_vector - plan.quiet if res.exported else -1


def write_reference(path, case_dir, settings, jobs_max):
    from concurrent.futures import ProcessPoolExecutor
    jobs = [("ref", length, rate, ap, noisy, case_dir, settings, case_plan(ap, rate, length), 0, 1)
            for ap, rate in BUILD_RATES for length in LENGTHS for noisy in (False, True)]
    phase_plan = case_plan(False, "10g", 30)
    jobs += [("phase", 30, "10g", False, False, case_dir, settings, phase_plan, phase, 1) for phase in PHASES]
    lines = [HEADER,
             "# Registers at their reset values with PRESET_EN set, presets from presets.txt,",
             "# FFE_PC set where the preset says pc 1, data seed 1. snr is the slicer SNR and",
             "# errors the symbol errors of the four pairs over the last window DATA vectors,",
             "# export_vector the TRAIN vectors to the export, restarts those of the schedule.",
             *settings_lines(settings),
             "# ref: length rate build noise quiet train data snr[4] residual[4] export_vector errors restarts window",
             "# phase: sampling phase code, snr[4] of the 30 m 10G full noise-free case"]
    with ProcessPoolExecutor(jobs_max) as pool:
        for job, res in pool.map(reference_job, jobs):
            kind, length, rate, ap, noisy = job[:5]
            used = job[7]
            if kind == "phase":
                lines.append(f"phase {job[8]} " + " ".join(f"{v:.2f}" for v in res.snr))
            else:
                lines.append(f"ref {case_key(length, rate, ap, noisy)} {used.quiet} {used.train} {used.data} "
                             + " ".join(f"{v:.2f}" for v in res.snr) + " "
                             + " ".join(f"{v:.1f}" for v in res.residual)
                             + f" {export_train(res, used)} {int(res.symbol_errors.sum())} {res.restarts}"
                             + f" {window_vectors(used, ap)}")
            print(lines[-1], flush=True)
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def write_long(path, case_dir, settings, jobs_max, noise=(False, True)):
    """Cases of the given noise over the long seeds, the file rewritten as each case completes.

    Lines of an existing file made with the same settings are kept for the
    cases not run, so the noise-free and noisy cases can be run apart.
    """
    from concurrent.futures import ProcessPoolExecutor
    order = sorted(((length, rate, ap) for ap, rate in BUILD_RATES for length in LENGTHS),
                   key=lambda item: -item[0])
    jobs = []
    for noisy in noise:
        for length, rate, ap in order:
            plan = case_plan(ap, rate, length)
            plan = Plan(plan.quiet, plan.train, plan.data * LONG_DATA)
            jobs += [("long", length, rate, ap, noisy, case_dir, settings, plan, 0, seed) for seed in LONG_SEEDS]
    kept = []
    if os.path.exists(path):
        with open(path) as handle:
            old = handle.read().splitlines()
        if settings_lines(settings)[1] in old:
            kept = [line for line in old if line.startswith("ref ")
                    and (line.split()[4] == "noisy") not in noise]
    header = [HEADER,
              f"# As adapt_ref.txt, with DATA {LONG_DATA} times as long and data",
              "# seeds " + ", ".join(str(v) for v in LONG_SEEDS) + ". snr_mean and residual_mean are the means"
              " over the seeds, snr_worst",
              "# the lowest seed per pair, errors the most symbol errors of a seed, export_first and",
              "# export_last the earliest and latest export.",
              *settings_lines(settings),
              "# ref: length rate build noise quiet train data snr_mean[4] residual_mean[4] export_first",
              "#      export_last snr_worst[4] errors restarts window"]
    lines = kept
    runs = {}
    with ProcessPoolExecutor(jobs_max) as pool:
        for job, res in pool.map(reference_job, jobs):
            length, rate, ap, noisy = job[1:5]
            items = runs.setdefault((length, rate, ap, noisy), [])
            items.append((job, res))
            print(case_key(length, rate, ap, noisy), "seed", job[9], " ".join(f"{v:.2f}" for v in res.snr),
                  int(res.symbol_errors.sum()), export_train(res, job[7]), res.restarts, flush=True)
            if len(items) < len(LONG_SEEDS):
                continue
            used = job[7]
            snr = np.array([res.snr for _, res in items])
            residual = np.array([res.residual for _, res in items])
            exports = [export_train(res, used) for _, res in items]
            lines.append(f"ref {case_key(length, rate, ap, noisy)} {used.quiet} {used.train} {used.data} "
                         + " ".join(f"{v:.2f}" for v in snr.mean(axis=0)) + " "
                         + " ".join(f"{v:.1f}" for v in residual.mean(axis=0))
                         + f" {min(exports)} {max(exports)} "
                         + " ".join(f"{v:.2f}" for v in snr.min(axis=0))
                         + f" {max(int(res.symbol_errors.sum()) for _, res in items)}"
                         + f" {max(res.restarts for _, res in items)} {window_vectors(used, ap)}")
            with open(path, "w") as handle:
                handle.write("\n".join(header + lines) + "\n")


# ============================================================================
# Command line
# ============================================================================

def main():
    parser = argparse.ArgumentParser(description="adaptive receiver on a channel case")
    parser.add_argument("--case", help="one case file to run")
    parser.add_argument("--generate", help="write the reference file of every case here")
    parser.add_argument("--generate-long", help="write the reference file of the long runs here")
    parser.add_argument("--long-noise", choices=("both", "clean", "noisy"), default="both",
                        help="cases of the long runs, the other lines of an existing file kept")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--rate", default=None)
    parser.add_argument("--ap", action="store_true")
    parser.add_argument("--noise", action="store_true")
    parser.add_argument("--reset-values", action="store_true", help="registers at their reset values")
    parser.add_argument("--quiet", type=int, default=Plan.quiet)
    parser.add_argument("--train", type=int, default=Plan.train)
    parser.add_argument("--data", type=int, default=Plan.data)
    parser.add_argument("--shift", type=int, default=0, help="canceller regressor offset in symbols")
    parser.add_argument("--trace", type=int, default=0)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    settings = RESET_SETTINGS if args.reset_values else PROPOSED
    plan = Plan(args.quiet, args.train, args.data)
    start = time.time()
    if args.generate or args.generate_long:
        case_dir = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")
        if args.generate:
            write_reference(args.generate, case_dir, RESET_SETTINGS, min(3, args.jobs))
        if args.generate_long:
            noise = {"both": (False, True), "clean": (False,), "noisy": (True,)}[args.long_noise]
            write_long(args.generate_long, case_dir, RESET_SETTINGS, min(3, args.jobs), noise)
        print(f"{time.time() - start:.1f} s")
        return
    if not args.case:
        parser.error("--case or --generate is needed")

    case = cm.read_case(args.case)
    rate = args.rate or os.path.basename(args.case).split("_")[-1].split(".")[0]
    opts = Options(ap_build=args.ap, noise=args.noise, seed=args.seed, regressor_shift=args.shift,
                   trace_every=args.trace)
    res = simulate(case, rate, settings, plan, opts)
    for point in res.trace:
        print("vector %6d mode %d phase %d snr %s  C %s" % (point[0], point[1], point[2],
              " ".join(f"{v:6.2f}" for v in point[3]), " ".join(f"{v:6.1f}" for v in point[4])))
    print(f"exported {res.exported} at vector {res.export_vector}, limited {res.limited}")
    for p in range(cm.PAIRS):
        print(f"pair {p}  snr {res.snr[p]:6.2f} dB  residual {res.residual[p]:6.1f} dB"
              f"  b1 {res.export_taps[p][0] / 8192.0:6.3f}")
    print(f"{time.time() - start:.1f} s")


if __name__ == "__main__":
    main()

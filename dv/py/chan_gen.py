#!/usr/bin/env python3
# ============================================================================
# chan_gen.py : channel cases and fixed coefficients for link tests
# ============================================================================

import argparse
import os
import sys
import time

import numpy as np
from scipy import signal

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import common as cm
import ref_model

# ============================================================================
# Model constants
# ============================================================================

LENGTHS      = (30, 55, 100)
RATE_ORDER   = ("10g", "5g", "2g5")
NFFT         = 1 << 16
LEAD_SYMBOLS = 8
LEAD         = LEAD_SYMBOLS * cm.OSR
VELOCITY     = 0.68 * 299792458.0       # m/s, Category 6A nominal velocity

TX_POLES     = 2
TX_CORNER    = 0.60                     # fraction of the baud rate
RX_POLES     = 3
RX_CORNER    = 0.50

PEAK_TARGET  = 400.0                    # ADC LSB, composite at phase code 0
SNR_TARGET   = 30.0                     # dB, noisy 100 m at 10G
SIGMA_X2     = 1024.0 / 12.0            # precoder output power, level^2
B1_LIMIT     = 1.95
BSUM_LIMIT   = 12.0

ECHO_END     = 300e-9                   # echo tapered to zero here
ECHO_TAPER   = 30e-9
NEXT_END     = 62e-9
NEXT_TAPER   = 12e-9

CABLE_SPAN   = 360e-9                   # cable kept this long after its peak
CABLE_TAPER  = 120e-9
SIM_SYMBOLS  = 30000

LATE_CASE    = (30, "10g")
LATE_SHIFT   = 5                        # grid points after the placed phase

# per-pair spread of the cable, hybrid and coupling
PAIR_LENGTH  = (1.000, 1.012, 0.991, 1.021)
PAIR_SKIN    = (1.00, 1.03, 0.98, 1.02)
PAIR_DIELEC  = (1.00, 0.95, 1.06, 1.03)
HYBRID_DC    = (0.200, 0.180, 0.225, 0.165)
RING_FREQ    = (70e6, 63e6, 78e6, 66e6)
RING_Q       = (3.0, 3.5, 2.6, 3.2)
RING_GAIN    = (0.12, 0.10, 0.14, 0.11)
REFLECT_DIST = ((1.6, 4.2, 11.5, 23.0),
                (1.8, 3.9, 12.4, 22.2),
                (1.5, 4.6, 10.8, 23.6),
                (1.7, 4.0, 12.0, 21.8))
REFLECT_GAIN = (0.045, -0.030, 0.035, 0.025)
STRUCT_GAIN  = 0.004
STRUCT_DEPTH = 28.0


# ============================================================================
# Frequency grid and analog blocks
# ============================================================================

class Grid:
    def __init__(self, rate):
        self.symbol = cm.RATES[rate]
        self.step = self.symbol / cm.OSR
        self.freq = np.fft.rfftfreq(NFFT, self.step)
        self.omega = 2.0 * np.pi * self.freq
        self.time = np.arange(NFFT) * self.step
        hold = np.zeros(NFFT)
        hold[:cm.OSR] = 1.0
        front = np.fft.rfft(hold)
        front *= butter(TX_POLES, TX_CORNER / self.symbol, self.omega)
        front *= butter(RX_POLES, RX_CORNER / self.symbol, self.omega)
        self.front = front

    def to_time(self, spectrum):
        return np.fft.irfft(spectrum, NFFT)

    def delay(self, seconds):
        return np.exp(-1j * self.omega * seconds)


def butter(order, corner, omega):
    num, den = signal.butter(order, 2.0 * np.pi * corner, analog=True)
    return signal.freqs(num, den, omega)[1]


def cable_log(grid, pair):
    """Minimum-phase log response of one metre of the pair's cable (nepers)."""
    mhz = np.maximum(grid.freq / 1e6, 1.0)
    loss_db = (1.82 * PAIR_SKIN[pair] * np.sqrt(mhz)
               + 0.0091 * PAIR_DIELEC[pair] * mhz
               + 0.25 / np.sqrt(mhz)) / 100.0
    magnitude = -loss_db * np.log(10.0) / 20.0
    cepstrum = np.fft.irfft(magnitude, NFFT)
    folded = np.zeros(NFFT)
    folded[0] = cepstrum[0]
    folded[1:NFFT // 2] = 2.0 * cepstrum[1:NFFT // 2]
    folded[NFFT // 2] = cepstrum[NFFT // 2]
    return np.fft.rfft(folded)


def taper(grid, response, end, width):
    weight = np.ones(NFFT)
    ramp = (grid.time > end - width) & (grid.time < end)
    weight[ramp] = 0.5 * (1.0 + np.cos(np.pi * (grid.time[ramp] - end + width) / width))
    weight[grid.time >= end] = 0.0
    return response * weight


# ============================================================================
# Channel responses (unit analog gain, per DAC code step)
# ============================================================================

def cable_response(grid, length, pair, logs):
    # Cut the slow skin-effect tail so the case file stays small. What is
    # left is the channel of record for the coefficients and the model.
    spectrum = grid.front * np.exp(length * PAIR_LENGTH[pair] * logs[pair])
    response = grid.to_time(spectrum)
    peak = grid.time[np.argmax(response)]
    return taper(grid, response, peak + CABLE_SPAN, CABLE_TAPER)


def echo_response(grid, pair, logs, rng, cut=np.inf):
    """Hybrid echo with the cable's reflections nearer than cut (metres)."""
    s = 1j * grid.omega
    w0 = 2.0 * np.pi * RING_FREQ[pair]
    bandwidth = w0 / RING_Q[pair]
    hybrid = HYBRID_DC[pair] + RING_GAIN[pair] * s * bandwidth / (s * s + s * bandwidth + w0 * w0)

    # connector reflections
    for index, distance in enumerate(REFLECT_DIST[pair]):
        gain = REFLECT_GAIN[index] * (1.0 + 0.1 * rng.standard_normal())
        if distance < cut:
            hybrid = hybrid + gain * np.exp(2.0 * distance * logs[pair]) * grid.delay(2.0 * distance / VELOCITY)

    # structural return loss along the first metres of the cable
    for distance in np.arange(0.5, STRUCT_DEPTH, 0.25):
        gain = STRUCT_GAIN * rng.standard_normal() * np.exp(-distance / 12.0)
        if distance < cut:
            hybrid = hybrid + gain * np.exp(2.0 * distance * logs[pair]) * grid.delay(2.0 * distance / VELOCITY)

    return taper(grid, grid.to_time(grid.front * hybrid), ECHO_END, ECHO_TAPER)


def next_response(grid, victim, logs, rng):
    level_db = rng.uniform(38.0, 44.0)
    coupling = 10.0 ** (-level_db / 20.0) * (1j * grid.freq / 100e6) ** 0.75
    points = np.zeros(grid.freq.shape, dtype=complex)
    points += 0.6 * np.sign(rng.standard_normal())
    for distance in np.sort(rng.uniform(0.3, 4.5, size=5)):
        gain = 0.08 * rng.standard_normal()
        points += gain * np.exp(2.0 * distance * logs[victim]) * grid.delay(2.0 * distance / VELOCITY)
    points /= np.abs(np.interp(100e6, grid.freq, np.abs(points)))
    response = grid.to_time(grid.front * coupling * points)
    return taper(grid, response, NEXT_END, NEXT_TAPER)


def file_span(response, origin, length):
    """Grid points origin - LEAD .. origin - LEAD + length - 1, zero-padded."""
    out = np.zeros(length)
    start = origin - LEAD
    lo = max(0, -start)
    hi = min(length, len(response) - start)
    out[lo:hi] = response[start + lo:start + hi]
    return out


def trim(values):
    nonzero = np.nonzero(values)[0]
    return values[:nonzero[-1] + 1] if len(nonzero) else values[:1]


# ============================================================================
# Finite-length MMSE-DFE
# ============================================================================

def mmse_dfe(first, taps, noise_q):
    """Unbiased MMSE-DFE for cable taps in LSB per code, noise in (1/4 LSB)^2.

    Returns the FFE in level per 1/4 LSB, b1..b48 and the predicted slicer
    error power in level^2.
    """
    h = 128.0 * taps
    lags = first + np.arange(len(h))
    u_min = lags[0]
    u_max = lags[-1] + cm.FFE_TAPS - 1
    span = u_max - u_min + 1
    matrix = np.zeros((cm.FFE_TAPS, span))
    for i in range(cm.FFE_TAPS):
        matrix[i, i:i + len(h)] = h

    cursor = cm.FFE_CURSOR - u_min
    target = np.arange(cursor, min(cursor + cm.THP_TAPS + 1, span))
    corr = SIGMA_X2 * matrix @ matrix.T + noise_q * np.eye(cm.FFE_TAPS)
    corr_inv = np.linalg.inv(corr)
    part = matrix[:, target]
    error_cov = SIGMA_X2 * np.eye(len(target)) - SIGMA_X2 ** 2 * part.T @ corr_inv @ part
    solve = np.linalg.solve(error_cov, np.eye(len(target))[:, 0])
    g = np.zeros(span)
    g[target] = solve / solve[0]

    ffe = SIGMA_X2 * corr_inv @ matrix @ g
    combined = matrix.T @ ffe
    ffe = ffe / combined[cursor]
    combined = combined / combined[cursor]
    feedback = np.zeros(cm.THP_TAPS)
    feedback[:len(target) - 1] = combined[target[1:]]
    outside = np.ones(span, dtype=bool)
    outside[target] = False
    mse = SIGMA_X2 * np.sum(combined[outside] ** 2) + noise_q * np.sum(ffe ** 2)
    return ffe, feedback, mse


def design_noise(sigma):
    # AWGN plus the ADC rounding, in (1/4 LSB)^2
    return 16.0 * (sigma ** 2 + 1.0 / 12.0)


def best_origin(cable, peak_index, length, noise_q):
    """Grid point of the MMSE-best sampling phase within the precoder limits."""
    def solve(origin):
        span = file_span(cable, origin, length)
        first, taps = cm.symbol_taps(span, LEAD)
        ffe, feedback, mse = mmse_dfe(first, taps, noise_q)
        legal = abs(feedback[0]) < B1_LIMIT and np.sum(np.abs(feedback)) <= BSUM_LIMIT
        return ffe, mse, legal

    # fractional phase over one symbol around the pulse peak
    best = None
    for origin in range(peak_index - cm.OSR // 2, peak_index + cm.OSR // 2):
        _, mse, legal = solve(origin)
        if legal and (best is None or mse < best[1]):
            best = (origin, mse)
    if best is None:
        raise RuntimeError("no sampling phase meets the precoder limits")

    # The MMSE repeats with the symbol period. Take the whole-symbol shift
    # that puts the largest FFE tap on the cursor tap, because the canceller
    # and FFE adaptation align their error to that tap.
    for shift in (0, -1, 1, -2):
        origin = best[0] + shift * cm.OSR
        ffe, mse, legal = solve(origin)
        close = 10.0 * np.log10(mse / best[1]) < 0.1
        if legal and close and np.argmax(np.abs(ffe)) == cm.FFE_CURSOR:
            return origin
    return best[0]


# ============================================================================
# Case construction
# ============================================================================

class Channel:
    def __init__(self, length, rate):
        self.grid = Grid(rate)
        shape_rng = np.random.default_rng(4242)
        logs = [cable_log(self.grid, p) for p in range(cm.PAIRS)]

        self.cable_raw = [cable_response(self.grid, length, p, logs) for p in range(cm.PAIRS)]
        self.echo_raw = [echo_response(self.grid, p, logs, shape_rng) for p in range(cm.PAIRS)]
        self.next_raw = {}
        for v in range(cm.PAIRS):
            for a in cm.others(v):
                self.next_raw[(v, a)] = next_response(self.grid, v, logs, shape_rng)

        # file lengths
        self.echo_len = LEAD + int(np.ceil(ECHO_END / self.grid.step)) + 1
        self.next_len = LEAD + int(np.ceil(NEXT_END / self.grid.step)) + 1
        self.peak_index = [int(np.argmax(c)) for c in self.cable_raw]
        self.cable_len = [LEAD + 3 * cm.OSR + int(np.ceil(CABLE_SPAN / self.grid.step))] * cm.PAIRS
        self.origin = list(self.peak_index)
        self.gain = 1.0

    def responses(self):
        echo = {p: cm.round_values(self.gain * file_span(self.echo_raw[p], 0, self.echo_len))
                for p in range(cm.PAIRS)}
        near = {key: cm.round_values(self.gain * file_span(r, 0, self.next_len))
                for key, r in self.next_raw.items()}
        cable = {p: cm.round_values(self.gain * file_span(self.cable_raw[p], self.origin[p],
                                                          self.cable_len[p]))
                 for p in range(cm.PAIRS)}
        return echo, near, cable

    def composite_peak(self, symbols=65536):
        """Largest composite ADC value for uniform codes at phase code 0."""
        echo, near, cable = self.responses()
        rng = np.random.default_rng(7)
        partner = rng.integers(-512, 512, size=(cm.PAIRS, symbols)).astype(float)
        own = rng.integers(-512, 512, size=(cm.PAIRS, symbols)).astype(float)
        peak = 0.0
        for p in range(cm.PAIRS):
            total = cm.apply_taps(partner[p], *cm.symbol_taps(cable[p], LEAD))
            total += cm.apply_taps(own[p], *cm.symbol_taps(echo[p], LEAD))
            for a in cm.others(p):
                total += cm.apply_taps(own[a], *cm.symbol_taps(near[(p, a)], LEAD))
            peak = max(peak, np.max(np.abs(total[256:-256])))
        return peak

    def set_gain(self):
        self.gain = 1.0
        self.gain = PEAK_TARGET / self.composite_peak()

    def place(self, sigma):
        noise_q = design_noise(sigma)
        for p in range(cm.PAIRS):
            self.origin[p] = best_origin(self.gain * self.cable_raw[p], self.peak_index[p],
                                         self.cable_len[p], noise_q)

    def predicted_snr(self, sigma):
        _, _, cable = self.responses()
        worst = np.inf
        for p in range(cm.PAIRS):
            first, taps = cm.symbol_taps(cable[p], LEAD)
            mse = mmse_dfe(first, taps, design_noise(sigma))[2]
            worst = min(worst, 10.0 * np.log10(cm.PAM16_POWER / mse))
        return worst


def solve_sigma(channel):
    """AWGN that puts the worst pair at the target SNR, placing each phase."""
    low, high = 0.0, 20.0
    for _ in range(30):
        sigma = 0.5 * (low + high)
        channel.place(sigma)
        if channel.predicted_snr(sigma) > SNR_TARGET:
            low = sigma
        else:
            high = sigma
    return 0.5 * (low + high)


# ============================================================================
# Coefficient words
# ============================================================================

def clamp_signed(value, bits):
    return int(min(max(value, -(1 << (bits - 1))), (1 << (bits - 1)) - 1))


def canceller_word(value):
    return clamp_signed(int(np.floor(value * 2.0**16 + 0.5)), 18) << 8


def write_case(path, channel, sigma):
    echo, near, cable = channel.responses()
    lines = [cm.HEADER, f"osr {cm.OSR}", f"lead {LEAD}"]
    for p in range(cm.PAIRS):
        lines.append(f"echo {p} {len(trim(echo[p]))} {cm.format_values(trim(echo[p]))}")
    for v in range(cm.PAIRS):
        for a in cm.others(v):
            values = trim(near[(v, a)])
            lines.append(f"next {v} {a} {len(values)} {cm.format_values(values)}")
    for p in range(cm.PAIRS):
        lines.append(f"cable {p} {len(cable[p])} {cm.format_values(cable[p])}")
    lines.append(f"noise {sigma:.7g}")

    summary = []
    coef_lines, thp_lines, delay_lines = [], [], []
    for p in range(cm.PAIRS):
        base = p * cm.PAIR_STRIDE

        # echo and NEXT
        taps = cm.window_taps(echo[p], LEAD, 256)
        for k in range(256):
            coef_lines.append(f"coef 0x{base + cm.ECHO_BASE + k:04x} {canceller_word(taps[k])}")
        for slot, a in enumerate(cm.others(p)):
            taps = cm.window_taps(near[(p, a)], LEAD, 64)
            for k in range(64):
                address = base + cm.NEXT_BASE + cm.NEXT_STRIDE * slot + k
                coef_lines.append(f"coef 0x{address:04x} {canceller_word(taps[k])}")

        # FFE and precoder
        first, taps = cm.symbol_taps(cable[p], LEAD)
        ffe, feedback, mse = mmse_dfe(first, taps, design_noise(sigma))
        for k in range(cm.FFE_TAPS):
            word = clamp_signed(int(np.floor(ffe[k] * 2.0**18 + 0.5)), 20) << 8
            coef_lines.append(f"coef 0x{base + cm.FFE_BASE + k:04x} {word}")
        stored = [clamp_signed(int(np.floor(b * 8192.0 + 0.5)), 16) for b in feedback]
        for k, value in enumerate(stored):
            thp_lines.append(f"thp {p} {k + 1} {value}")
        delay_lines.append(f"delay {p} {cm.FFE_CURSOR}")
        summary.append({
            "pair": p,
            "b1": stored[0] / 8192.0,
            "bsum": np.sum(np.abs(stored)) / 8192.0,
            "predicted": 10.0 * np.log10(cm.PAM16_POWER / mse),
            "cursor": taps[-first],
            "main_tap": int(np.argmax(np.abs(ffe))),
        })

    lines += coef_lines + thp_lines + delay_lines
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")

    # reference SNR from the written file
    case = cm.read_case(path)
    results = ref_model.simulate(case, SIM_SYMBOLS, seed=1)
    with open(path, "a") as handle:
        for entry in results:
            handle.write(f"snr_ref {entry['pair']} {entry['clean']:.3f} {entry['noisy']:.3f}\n")
    return summary, results


# ============================================================================
# Cable faults
# ============================================================================

LINE_OHMS    = 100.0
SECTION_LEN  = 1.0                      # m, section of other impedance
FAULT_TAIL   = 24                       # symbols kept past the last echo tap
FAULT_TAPER  = 8
FAULT_HEADER = "# generated by dv/py/chan_gen.py --faults, do not edit"


class Fault:
    def __init__(self, pair, kind, distance, ohms=None, length=SECTION_LEN):
        self.pair = pair
        self.kind = kind
        self.distance = distance
        self.ohms = ohms
        self.length = length

    def gamma(self):
        if self.kind == "open":
            return 1.0
        if self.kind == "short":
            return -1.0
        return (self.ohms - LINE_OHMS) / (self.ohms + LINE_OHMS)

    def label(self):
        if self.kind in ("open", "short"):
            return self.kind
        return "high" if self.ohms > LINE_OHMS else "low"

    def cut(self):
        # nothing is seen beyond an open or a short
        return self.distance if self.kind in ("open", "short") else np.inf

    def round_trip(self, grid):
        return 2.0 * self.distance / VELOCITY / grid.symbol


def fault_spectrum(grid, fault, logs):
    """Reflected wave of a unit incident wave, through the cable both ways."""
    def line(distance):
        return np.exp(2.0 * distance * logs[fault.pair]) * grid.delay(2.0 * distance / VELOCITY)

    gamma = fault.gamma()
    if fault.kind in ("open", "short"):
        return gamma * line(fault.distance)

    # Both ends of the section, the far one through the near boundary twice.
    # Reflections inside the section are below 1.3 % and left out.
    far = -gamma * (1.0 - gamma * gamma)
    return gamma * line(fault.distance) + far * line(fault.distance + fault.length)


def fault_echo(grid, faults, logs, taps):
    """Echo of the four pairs with one fault each, in the order of Channel."""
    rng = np.random.default_rng(4242)
    end = (taps - cm.CANC_LEAD + FAULT_TAIL) * grid.symbol
    echo = []
    for p in range(cm.PAIRS):
        fault = faults[p]
        base = echo_response(grid, p, logs, rng, cut=fault.cut())
        reflection = grid.to_time(grid.front * fault_spectrum(grid, fault, logs))
        reflection = taper(grid, reflection, end, FAULT_TAPER * grid.symbol)
        echo.append(base + reflection)
    return echo


# Each case holds one fault per pair over the base case's cable, NEXT and
# noise. Distances are measured along the pair.
FAULT_CASES = {
    "fault_10g_a":    ("10g", "full", 30, [Fault(0, "open", 1.91), Fault(1, "short", 14.0),
                                           Fault(2, "open", 31.35), Fault(3, "section", 8.0, 120.0)]),
    "fault_10g_b":    ("10g", "full", 30, [Fault(0, "short", 2.5), Fault(1, "open", 19.0),
                                           Fault(2, "short", 27.0), Fault(3, "section", 16.0, 80.0)]),
    "fault_5g_a":     ("5g", "full", 30, [Fault(0, "open", 2.04), Fault(1, "short", 28.0),
                                          Fault(2, "open", 62.7), Fault(3, "section", 15.0, 120.0)]),
    "fault_5g_b":     ("5g", "full", 30, [Fault(0, "short", 2.6), Fault(1, "open", 38.0),
                                          Fault(2, "short", 53.0), Fault(3, "section", 30.0, 80.0)]),
    "fault_2g5_a":    ("2g5", "full", 30, [Fault(0, "open", 2.55), Fault(1, "short", 55.0),
                                           Fault(2, "open", 125.4), Fault(3, "section", 20.0, 120.0)]),
    "fault_2g5_b":    ("2g5", "full", 30, [Fault(0, "short", 4.1), Fault(1, "open", 75.0),
                                           Fault(2, "short", 105.0), Fault(3, "section", 40.0, 80.0)]),
    "fault_5g_a_ap":  ("5g", "ap", 30, [Fault(0, "open", 2.04), Fault(1, "short", 14.0),
                                        Fault(2, "open", 30.1), Fault(3, "section", 8.0, 120.0)]),
    "fault_5g_b_ap":  ("5g", "ap", 30, [Fault(0, "short", 2.6), Fault(1, "open", 20.0),
                                        Fault(2, "short", 26.0), Fault(3, "section", 12.0, 80.0)]),
    "fault_2g5_a_ap": ("2g5", "ap", 30, [Fault(0, "open", 2.55), Fault(1, "short", 28.0),
                                         Fault(2, "open", 60.1), Fault(3, "section", 15.0, 120.0)]),
    "fault_2g5_b_ap": ("2g5", "ap", 30, [Fault(0, "short", 4.1), Fault(1, "open", 40.0),
                                         Fault(2, "short", 52.0), Fault(3, "section", 25.0, 80.0)]),
    "fault_10g_live": ("10g", "full", 30, [Fault(0, "section", 5.0, 120.0), Fault(1, "section", 12.0, 80.0),
                                           Fault(2, "section", 20.0, 120.0), Fault(3, "section", 9.0, 80.0)]),
    "fault_5g_live_ap": ("5g", "ap", 30, [Fault(0, "section", 5.0, 120.0), Fault(1, "section", 12.0, 80.0),
                                          Fault(2, "section", 20.0, 120.0), Fault(3, "section", 9.0, 80.0)]),
}


def write_fault_case(out_dir, name, spec):
    rate, build, length, faults = spec
    base = f"ch_{length}m_{rate}"
    taps = cm.ECHO_TAPS[build == "ap"]

    # the base case's own gain, checked against the echo it holds
    channel = Channel(length, rate)
    channel.set_gain()
    stored = cm.read_case(os.path.join(out_dir, base + ".txt"))
    for p in range(cm.PAIRS):
        mine = cm.round_values(channel.gain * file_span(channel.echo_raw[p], 0, channel.echo_len))
        held = stored.echo[p]
        width = min(len(mine), len(held))
        if np.max(np.abs(mine[:width] - held[:width])) > 1e-6 * np.max(np.abs(held)):
            raise RuntimeError(f"{base}: echo of pair {p} differs from the case file")

    grid = channel.grid
    logs = [cable_log(grid, p) for p in range(cm.PAIRS)]
    echo = fault_echo(grid, faults, logs, taps)
    span = LEAD + (taps - cm.CANC_LEAD + FAULT_TAIL) * cm.OSR + 1
    # Rounding to 1e-6 LSB per code, far below the canceller's resolution of
    # 2^-16, keeps the file small.
    echo = [np.round(channel.gain * file_span(e, 0, span), 6) for e in echo]

    lines = [FAULT_HEADER, f"base {base}.txt"]
    for p in range(cm.PAIRS):
        values = trim(echo[p])
        lines.append(f"echo {p} {len(values)} {cm.format_values(values)}")
    for fault in faults:
        text = (f"fault {fault.pair} {fault.label()} {fault.distance:.3f} "
                f"{fault.round_trip(grid):.3f}")
        if fault.kind == "section":
            text += f" {fault.ohms:.0f} {fault.length:.3f}"
        lines.append(text)
    for p in range(cm.PAIRS):
        values = cm.window_taps(echo[p], LEAD, taps)
        for k in range(taps):
            address = p * cm.PAIR_STRIDE + cm.ECHO_BASE + k
            lines.append(f"coef 0x{address:04x} {canceller_word(values[k])}")
    with open(os.path.join(out_dir, name + ".txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return channel.gain


def main_faults(out_dir, names):
    print(f"{'case':<22} {'pair':>4} {'class':<6} {'metres':>8} {'symbols':>8}")
    for name, spec in FAULT_CASES.items():
        if names and name not in names:
            continue
        write_fault_case(out_dir, name, spec)
        grid = Grid(spec[0])
        for fault in spec[3]:
            print(f"{name:<22} {fault.pair:4d} {fault.label():<6} {fault.distance:8.3f} "
                  f"{fault.round_trip(grid):8.3f}")


# ============================================================================
# Main
# ============================================================================

def main():
    parser = argparse.ArgumentParser(description="generate the channel cases")
    parser.add_argument("--out", default="dv/tests/cases")
    parser.add_argument("--faults", nargs="*", help="write only the fault cases, or the ones named")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    start = time.time()
    if args.faults is not None:
        main_faults(args.out, args.faults)
        print(f"done in {time.time() - start:.1f} s")
        return

    # input-referred noise from the 100 m 10G case
    reference = Channel(100, "10g")
    reference.set_gain()
    sigma_ref = solve_sigma(reference)
    noise_density = sigma_ref / reference.gain / np.sqrt(1.0 / cm.RATES["10g"])

    print(f"{'case':<18} {'gain':>7} {'sigma':>6} {'peak':>6} {'pair':>4} {'b1':>7} "
          f"{'sum|b|':>7} {'cursor':>7} {'pred':>6} {'clean':>6} {'noisy':>6} "
          f"{'resid':>6} {'clip':>5} {'main':>4}")

    def emit(name, channel, sigma):
        peak = channel.composite_peak()
        summary, results = write_case(os.path.join(args.out, name + ".txt"), channel, sigma)
        for item, entry in zip(summary, results):
            print(f"{name:<18} {channel.gain:7.4f} {sigma:6.3f} {peak:6.1f} {item['pair']:4d} "
                  f"{item['b1']:7.3f} {item['bsum']:7.3f} {item['cursor']:7.3f} "
                  f"{item['predicted']:6.2f} {entry['clean']:6.2f} {entry['noisy']:6.2f} "
                  f"{entry['residual']:6.1f} {entry['noisy_clip']:5d} {item['main_tap']:4d}")

    for length in LENGTHS:
        for rate in RATE_ORDER:
            channel = reference if (length, rate) == (100, "10g") else Channel(length, rate)
            if channel is not reference:
                channel.set_gain()
            sigma = noise_density * channel.gain * np.sqrt(1.0 / cm.RATES[rate])
            channel.place(sigma)
            emit(f"ch_{length}m_{rate}", channel, sigma)

            # Late sampling gives a first pre-cursor of about half the cursor.
            # The MMSE FFE then has its main tap after the cursor and a negative
            # real response relative to the cursor tap near the Nyquist frequency.
            if (length, rate) == LATE_CASE:
                channel.origin = [origin + LATE_SHIFT for origin in channel.origin]
                emit(f"ch_{length}m_{rate}_late", channel, sigma)
    print(f"done in {time.time() - start:.1f} s")


if __name__ == "__main__":
    main()

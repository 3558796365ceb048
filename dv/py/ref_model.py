#!/usr/bin/env python3
# ============================================================================
# ref_model.py : double-precision model of the receive data path
# ============================================================================

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import common as cm

SETTLE = 2000
TAIL   = 64


# ============================================================================
# Transmit
# ============================================================================

def precode(levels, taps):
    """Direct-form THP of every row of levels, returns DAC codes (1/32 level)."""
    streams, count = levels.shape
    order = taps.shape[1]
    history = np.zeros((streams, count + order))
    codes = np.zeros((streams, count), dtype=np.int64)
    reverse = taps[:, ::-1]
    for n in range(count):
        value = levels[:, n] - np.sum(reverse * history[:, n:n + order], axis=1)
        code = np.floor(32.0 * value + 0.5).astype(np.int64)
        code = ((code + 512) & 1023) - 512
        codes[:, n] = code
        history[:, n + order] = code / 32.0
    return codes


def precode_lookahead(levels, coef):
    """Integer look-ahead precoder of the Interface Specification, section 4.2."""
    streams, count = levels.shape
    poly = np.zeros((streams, 51), dtype=np.int64)
    poly[:, 0] = 8192
    poly[:, 1:49] = coef
    b1 = poly[:, 1]
    n2 = (b1 * b1 + (1 << 14)) >> 15
    look = np.zeros((streams, 51), dtype=np.int64)
    for k in range(2, 51):
        prev2 = poly[:, k - 2]
        look[:, k] = (poly[:, k] * 8192 - b1 * poly[:, k - 1] + n2 * prev2 + 4096) >> 13
    reverse = look[:, 50:1:-1]
    codes = np.zeros((streams, count + 50), dtype=np.int64)
    extended = np.zeros((streams, count + 2), dtype=np.int64)
    level = levels.astype(np.int64)
    for n in range(count):
        past = codes[:, n:n + 49]
        total = (level[:, n] << 18) - ((b1 * extended[:, n + 1]) << 5) \
            + ((n2 * extended[:, n]) << 5) - np.sum(reverse * past, axis=1)
        total = ((total + (1 << 26)) & ((1 << 27) - 1)) - (1 << 26)
        rounded = ((total + 4096) >> 13) & 0x3FFF
        code = ((rounded + 512) & 1023) - 512
        fold = ((rounded >> 10) + ((rounded >> 9) & 1)) & 15
        fold = ((fold + 8) & 15) - 8
        codes[:, n + 50] = code
        extended[:, n + 2] = level[:, n] - 32 * fold
    return codes[:, 50:]


def random_levels(rng, streams, count):
    return 2.0 * rng.integers(0, 16, size=(streams, count)) - 15.0


# ============================================================================
# Canceller replica, as the hardware forms it
# ============================================================================

def replica_fixed(codes, taps):
    """sat20((sum F[k] x[n+6-k] + 2^11) >>> 12), units of 1/16 LSB."""
    full = np.convolve(codes, taps)
    count = len(codes)
    out = np.zeros(count, dtype=np.int64)
    # full[m] = sum_k F[k] x[m-k], so x[n+6-k] needs m = n + 6
    upper = min(count, len(full) - cm.CANC_LEAD)
    out[:upper] = full[cm.CANC_LEAD:cm.CANC_LEAD + upper]
    out = (out + 2048) >> 12
    return np.clip(out, -(1 << 19), (1 << 19) - 1)


def replica_float(codes, taps):
    return cm.apply_taps(codes.astype(float), -cm.CANC_LEAD, taps)


# ============================================================================
# Link simulation at phase code 0
# ============================================================================

def simulate(case, symbols=40000, seed=1, ap_build=False, lookahead=False, fixed=False):
    rng = np.random.default_rng(seed)
    count = symbols + SETTLE + TAIL
    echo_count = cm.ECHO_TAPS[ap_build]
    next_count = cm.NEXT_TAPS[ap_build]

    bk = np.array([case.thp[p] / 8192.0 for p in range(cm.PAIRS)])
    partner_levels = random_levels(rng, cm.PAIRS, count)
    own_levels = random_levels(rng, cm.PAIRS, count)
    codes = precode(np.vstack([partner_levels, own_levels]), np.vstack([bk, bk]))
    partner_codes, own_codes = codes[:cm.PAIRS], codes[cm.PAIRS:]
    if lookahead:
        stored = np.array([case.thp[p] for p in range(cm.PAIRS)])
        partner_codes = precode_lookahead(partner_levels, stored)
    white = rng.standard_normal((cm.PAIRS, count))

    results = []
    for p in range(cm.PAIRS):
        first, taps = cm.symbol_taps(case.cable[p], case.lead, case.osr)
        far = cm.apply_taps(partner_codes[p].astype(float), first, taps)

        first, taps = cm.symbol_taps(case.echo[p], case.lead, case.osr)
        echo = cm.apply_taps(own_codes[p].astype(float), first, taps)
        replica = replica_float(own_codes[p], cm.window_taps(case.echo[p], case.lead, echo_count))
        replica_hw = replica_fixed(own_codes[p], case.echo_taps(p, echo_count))

        crosstalk = np.zeros(count)
        for slot, aggressor in enumerate(cm.others(p)):
            response = case.next[(p, aggressor)]
            first, taps = cm.symbol_taps(response, case.lead, case.osr)
            crosstalk += cm.apply_taps(own_codes[aggressor].astype(float), first, taps)
            replica += replica_float(own_codes[aggressor],
                                     cm.window_taps(response, case.lead, next_count))
            replica_hw += replica_fixed(own_codes[aggressor],
                                        case.next_taps(p, slot, next_count))

        ffe = case.ffe_taps(p) / 2.0**20
        delay = case.delay[p]
        span = slice(SETTLE, SETTLE + symbols)
        entry = {"pair": p}

        for label, sigma in (("clean", 0.0), ("noisy", case.noise)):
            analog = far + echo + crosstalk + sigma * white[p]
            adc = np.clip(np.floor(analog + 0.5), -512, 511)
            cancelled = 16.0 * adc - replica_hw if fixed else 16.0 * (adc - replica)
            soft = np.convolve(cancelled, ffe)[:count]
            folded = soft - 32.0 * np.floor((soft + 16.0) / 32.0)
            decision = 2.0 * np.floor(folded / 2.0) + 1.0
            error = folded - decision
            sent = np.concatenate([np.full(delay, np.nan), partner_levels[p][:count - delay]])
            entry[label] = 10.0 * np.log10(cm.PAM16_POWER / np.mean(error[span] ** 2))
            entry[label + "_ser"] = np.mean(decision[span] != sent[span])
            entry[label + "_clip"] = int(np.sum((adc == -512) | (adc == 511)))
            entry[label + "_peak"] = float(np.max(np.abs(analog[span])))

        # canceller residual with the stored coefficients
        echo_power = np.mean(echo[span] ** 2)
        error = (echo + crosstalk - replica_hw / 16.0)[span]
        entry["residual"] = 10.0 * np.log10(echo_power / np.mean(error ** 2))
        adc = np.clip(np.floor(far + echo + crosstalk + 0.5), -512, 511)
        error = (adc - far - replica_hw / 16.0)[span]
        entry["residual_adc"] = 10.0 * np.log10(echo_power / np.mean(error ** 2))
        results.append(entry)
    return results


# ============================================================================
# Command line
# ============================================================================

def main():
    parser = argparse.ArgumentParser(description="slicer SNR of a channel case")
    parser.add_argument("--case", required=True)
    parser.add_argument("--noise", action="store_true", help="add the case's AWGN")
    parser.add_argument("--symbols", type=int, default=40000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--ap", action="store_true", help="ap build tap counts")
    parser.add_argument("--fixed", action="store_true",
                        help="cancel with the stored coefficients and rounded replicas")
    parser.add_argument("--lookahead", action="store_true",
                        help="partner uses the integer look-ahead precoder")
    args = parser.parse_args()

    case = cm.read_case(args.case)
    label = "noisy" if args.noise else "clean"
    for entry in simulate(case, args.symbols, args.seed, args.ap, args.lookahead,
                          args.fixed):
        print(f"pair {entry['pair']}  snr {entry[label]:6.2f} dB"
              f"  ser {entry[label + '_ser']:.2e}"
              f"  clip {entry[label + '_clip']}"
              f"  residual {entry['residual']:5.1f} dB"
              f"  residual_adc {entry['residual_adc']:5.1f} dB")


if __name__ == "__main__":
    main()

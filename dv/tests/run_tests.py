#!/usr/bin/env python3
# ============================================================================
# run_tests.py : top-level test runner and figure report
# ============================================================================

import argparse
import os
import subprocess
import sys
import tempfile
import time
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
CASES = os.path.join(ROOT, "dv", "tests", "cases")
KNOWN_FAIL = os.path.join(ROOT, "dv", "tests", "known_fail.txt")
UNIT = os.path.join(ROOT, "dv", "unit")

# ============================================================================
# Test list: name, build, seed, timeout in seconds, longer run
# ============================================================================

# Training from the presets runs in make test on one channel length per rate
# and build, with one data seed. The other lengths run in make test-long at
# the length of make test, and every noise-free case runs there with DATA four
# times as long on five data seeds, against the NumPy model's long reference.
ADAPT_KEPT = {("full", "10g"): 100, ("full", "5g"): 55, ("full", "2g5"): 30, ("ap", "5g"): 100, ("ap", "2g5"): 100}
ADAPT_SEEDS = (1, 2, 3, 4, 5)


def test_list(long_run=False):
    tests = []

    def add(name, build="full", seed=1, timeout=300, long_only=False, moved=False, seeds=(), short=False):
        if (long_only or moved) and not long_run:
            return
        if short:
            tests.append((name, build, seed, timeout, False, name))
            return
        if seeds and long_run:
            tests.extend((name, build, s, timeout, True, f"{name}.seed{s}") for s in seeds)
        else:
            tests.append((name, build, seed, timeout, long_run, name))
        if moved:
            tests.append((name, build, seed, timeout, False, name + ".short"))

    for length in (30, 55, 100):
        add(f"data_{length}m_10g", seed=10 + length)
        add(f"data_{length}m_10g_noisy", seed=20 + length)
    for length in (30, 55, 100):
        for rate in ("5g", "2g5"):
            add(f"data_{length}m_{rate}", seed=30 + length)
            add(f"data_{length}m_{rate}_noisy", seed=40 + length)
            add(f"ap_{length}m_{rate}", build="ap", seed=50 + length)
            add(f"ap_{length}m_{rate}_noisy", build="ap", seed=60 + length)
    add("latency_10g", seed=3)
    add("fold_boundary", seed=4)
    for name in ("tim_converge", "tim_converge_slave", "tim_wander", "tim_wrap", "tim_loss", "canc_lead"):
        add(name, seed=5)
    add("canc_rates", seed=6)
    add("tim_pairs_frozen", seed=6)
    add("canc_step_wide", seed=6)
    add("canc_manual_modes", seed=6)
    add("canc_manual_modes_2g5", seed=6)
    add("canc_clamp_limits", seed=6)
    add("canc_quiet_blip", seed=5, timeout=600)
    add("canc_rates_ap", build="ap", seed=6)
    for name in ("adc_missing", "adc_offstrobe", "underrun", "load_faults", "load_in_data", "apb_unmapped"):
        add(name, seed=7)
    add("apb_unmapped_ap", build="ap", seed=7)
    add("reset_midtraffic", seed=8)
    add("reset_first_cycle", seed=8)
    add("reset_first_cycle_ap", build="ap", seed=8)
    add("reset_held_apb", seed=8)
    add("rate_change", seed=8)
    add("rate_change_ap", build="ap", seed=8)
    for name in ("apb_protocol", "reg_reset_values", "commit_rates", "coef_rw", "coef_update_collision", "header_check",
                 "irq_clear_strobe"):
        add(name, seed=9)
    add("commit_b2b", seed=9)
    for name in ("reg_reset_values_ap", "commit_rates_ap", "commit_b2b_ap", "coef_rw_ap", "header_check_ap",
                 "irq_clear_strobe_ap"):
        add(name, build="ap", seed=9)
    for name in ("loops_data", "loops_data_clean", "flags_counts", "counter_saturation", "sat_sources", "rate_change_data"):
        add(name, seed=11)
    for name in ("flags_counts_ap", "counter_saturation_ap", "sat_sources_ap", "rate_change_data_ap"):
        add(name, build="ap", seed=11)
    for name in ("export_backpressure", "export_abort_quiet", "export_abort_off", "export_abort_reset",
                 "export_taps_hold", "sched_phases", "reset_mid_schedule", "apb_reset_begun", "regs_new",
                 "coef_collision_adapt", "sat_update_counts", "export_flush_abort", "export_flush_done",
                 "dfe_clamp_flush"):
        add(name, seed=13)
    for name in ("export_backpressure_ap", "export_abort_data_ap", "export_abort_reset_ap", "export_taps_hold_ap",
                 "sched_phases_ap", "reset_mid_schedule_ap", "apb_reset_begun_ap", "regs_new_ap",
                 "coef_collision_adapt_ap", "sat_update_counts_ap", "export_flush_preset_ap", "dfe_clamp_flush_ap"):
        add(name, build="ap", seed=13)

    # recovery paths at every rate, acknowledge protocol, resets and registers
    for rate in ("10g", "5g", "2g5"):
        add(f"recov_paths_{rate}", seed=16, timeout=900)
    for rate in ("5g", "2g5"):
        add(f"recov_paths_{rate}_ap", build="ap", seed=16, timeout=900)
    for name in ("recov_stuck_adc", "recov_ack", "recov_episode_rollback", "recov_sat_divergence", "recov_reset",
                 "recov_regs"):
        add(name, seed=16, timeout=600)
        add(name + "_ap", build="ap", seed=16, timeout=600)

    # recovery from bursts, divergence, checkpoint faults and a rate change in DATA
    for name in ("burst_recovery", "burst_recovery_valid", "ffe_divergence", "burst_in_snapshot",
                 "ecc_single_rollback", "ecc_double_rollback", "rate_change_linked", "persistent_fault",
                 "slow_drift", "snap_start_divergence", "ceiling_26db", "sat_rule_flagged", "recurring_fault",
                 "recurring_fault_expired"):
        add(name, seed=21, timeout=600)
        add(name + "_ap", build="ap", seed=21, timeout=600)
    add("persistent_fault_latent_ap", build="ap", seed=12, timeout=600)

    # precoder tap 1 limit on the bus, port cycles of the bus, the controls and STATUS
    for name in ("thp_bus_b1_limit", "cbus_commit_cycles", "cbus_read_cycles", "adapt_ctrl_cycles",
                 "status_ready_cycle"):
        add(name, seed=23)
        add(name + "_ap", build="ap", seed=23)
    for name in ("recov_rollback_flush", "recov_rollback_cycles", "recov_snap_preset"):
        add(name, seed=16, timeout=600)
        add(name + "_ap", build="ap", seed=16, timeout=600)

    # cable diagnostics, control
    for name in ("diag_abort_rate", "diag_abort_mode", "diag_abort_rollback", "diag_start_rollback", "diag_start_busy",
                 "diag_apb_collision", "diag_snapshot_collision", "diag_reset_midscan", "diag_random",
                 "diag_flush_end"):
        add(name, seed=41, timeout=600)
        add(name + "_ap", build="ap", seed=41, timeout=600)

    # committed writes in the cycle of an equalizer initialization, a timing loop update or a load word
    for name in ("init_bus_collision", "timing_bus_collision", "thp_bus_load_collision"):
        add(name, seed=25)

    # training from the presets at every length, rate and build
    for build, rates in (("full", ("10g", "5g", "2g5")), ("ap", ("5g", "2g5"))):
        for length in (30, 55, 100):
            for rate in rates:
                suffix = "_ap" if build == "ap" else ""
                timeout = 1200 if rate == "2g5" else 600
                for noise in ("", "_noisy"):
                    add(f"adapt_{length}m_{rate}{noise}{suffix}", build=build, seed=length + 13,
                        timeout=timeout, moved=ADAPT_KEPT[(build, rate)] != length, seeds=ADAPT_SEEDS,
                        short=noise != "")
    # export guard on the one-symbol-late lock, and the training limit
    add("adapt_guard_late", seed=15, timeout=1200)
    add("adapt_guard_collapse", seed=15, timeout=1200, long_only=True)
    add("adapt_train_limit", seed=15)
    add("adapt_train_limit_ap", build="ap", seed=15)
    for name in ("adapt_impulse", "adapt_dfe_boundary", "adapt_rate_change"):
        add(name, seed=12, timeout=900)
        add(name + "_ap", build="ap", seed=12, timeout=900)
    for name in ("adapt_drift", "adapt_wander", "adapt_timing"):
        add(name, seed=14, timeout=1200, long_only=name != "adapt_timing")

    # canceller tracking of an echo gain change in DATA at the reset CANC_D;
    # the return from a 1 dB step or drift takes several time constants
    for build, rates in (("full", ("10g", "5g", "2g5")), ("ap", ("5g", "2g5"))):
        suffix = "_ap" if build == "ap" else ""
        for rate in rates:
            add(f"canc_track_rate_{rate}{suffix}", build=build, seed=31, timeout=900,
                long_only=(build, rate) not in (("full", "10g"), ("ap", "5g")))
            add(f"canc_track_step_{rate}{suffix}", build=build, seed=32, timeout=1800, long_only=True)
            add(f"canc_track_drift_{rate}{suffix}", build=build, seed=33, timeout=1800, long_only=True)

    # training from reset as a timing slave with the residual frequency error
    for rate in ("10g", "2g5"):
        add(f"train_slave_freq_{rate}", seed=34, timeout=1200)
    # the same inside the budget: 12 codes built up at 10 ppm and held, and a lasting 0.1 ppm
    for name in ("budget", "drift"):
        for rate in ("10g", "2g5"):
            add(f"train_slave_{name}_{rate}", seed=34, timeout=1200)

    # cable diagnostics, measurement
    for name in ("diag_10g_a", "diag_10g_b", "diag_5g_a", "diag_5g_b", "diag_2g5_a", "diag_2g5_b",
                 "diag_normal_30m_10g", "diag_normal_55m_5g", "diag_normal_100m_5g", "diag_normal_100m_2g5",
                 "diag_live_10g"):
        add(name, seed=41)
    for name in ("diag_5g_a_ap", "diag_5g_b_ap", "diag_2g5_a_ap", "diag_2g5_b_ap", "diag_normal_55m_2g5_ap",
                 "diag_normal_100m_5g_ap", "diag_live_5g_ap"):
        add(name, build="ap", seed=41)
    for rate in ("10g", "5g", "2g5"):
        add(f"diag_quiet_settle_{rate}", seed=42, timeout=900, long_only=True)
    for rate in ("5g", "2g5"):
        add(f"diag_quiet_settle_{rate}_ap", build="ap", seed=42, timeout=900, long_only=True)
    return tests


# An entry names the label of one run, as printed. Entries of the form
# <unit>_<build>.<case> belong to the unit bench runners, which check them.
def read_known_fail():
    known = {}
    if os.path.exists(KNOWN_FAIL):
        with open(KNOWN_FAIL) as f:
            for line in f:
                text, _, reason = line.partition("#")
                label = text.strip()
                if label:
                    known[label] = reason.strip()
    return known


def unit_entry(label):
    bench, _, build = label.split(".", 1)[0].rpartition("_")
    return build in ("full", "ap") and os.path.exists(os.path.join(UNIT, bench, f"run_{bench}.py"))


def stale_entries(known):
    labels = {t[5] for long_run in (False, True) for t in test_list(long_run)}
    return sorted(label for label in known if label not in labels and not unit_entry(label))


# ============================================================================
# Running
# ============================================================================

def run_timed(cmd, timeout):
    """Runs cmd, returns its output, exit code (None on timeout) and CPU seconds."""
    with tempfile.TemporaryFile(mode="w+") as out:
        proc = subprocess.Popen(cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT, text=True)
        deadline = time.time() + timeout
        timed_out = False
        while True:
            pid, status, usage = os.wait4(proc.pid, os.WNOHANG)
            if pid:
                break
            if time.time() > deadline:
                proc.kill()
                timed_out = True
            time.sleep(0.2)
        proc.returncode = os.waitstatus_to_exitcode(status)
        out.seek(0)
        output = out.read()
    code = None if timed_out else proc.returncode
    return output, code, usage.ru_utime + usage.ru_stime


def run_one(build_dir, test, long_run):
    name, build, seed, timeout, longer, label = test
    exe = os.path.join(build_dir, f"top_{build}", "Vtb")
    if longer:
        timeout *= 10
    if not os.path.exists(exe):
        return label, name, build, False, f"no {build} build at {exe}", [], 0.0, 0.0
    cmd = [exe, f"+test={name}", f"+seed={seed}", f"+cases={CASES}",
           "+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    if longer:
        cmd.append("+long")
    start = time.time()
    output, code, cpu = run_timed(cmd, timeout)
    if code is None:
        output += f"\nRESULT FAIL {name}: timeout after {timeout} s"
        code = -1
    elapsed = time.time() - start

    figures = [line.split(None, 1)[1] for line in output.splitlines() if line.startswith("FIGURE ")]
    passed = code == 0 and f"RESULT PASS {name}" in output
    reason = ""
    if not passed:
        fails = [line for line in output.splitlines() if line.startswith("RESULT FAIL")]
        if fails:
            reason = fails[-1].split(":", 1)[-1].strip()
        else:
            tail = [line for line in output.splitlines() if line.strip()][-3:]
            reason = f"exit code {code}: " + " | ".join(tail)
    log_dir = os.path.join(build_dir, "logs")
    os.makedirs(log_dir, exist_ok=True)
    with open(os.path.join(log_dir, f"{label}.log"), "w") as f:
        f.write(" ".join(cmd) + "\n" + output)
    return label, name, build, passed, reason, figures, elapsed, cpu


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build-dir", default=os.path.join(ROOT, "build"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--long", action="store_true")
    parser.add_argument("--target", default="test-top")
    parser.add_argument("--only", nargs="*", help="run only these tests")
    args = parser.parse_args()

    tests = test_list(args.long)
    if args.only:
        tests = [t for t in tests if t[0] in args.only]
        missing = set(args.only) - {t[0] for t in tests}
        if missing:
            print("unknown tests: " + " ".join(sorted(missing)))
            return 2
    known = read_known_fail()
    stale = stale_entries(known)
    if stale:
        print("known failures that name no run: " + " ".join(stale))
        return 2

    passed = failed = xfail = 0
    cpu_total = 0.0
    figure_lines = []
    seed_figures = {}
    # Tests with the longest time limits start first, so that no long run
    # is left alone at the end. Results are printed in list order.
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [None] * len(tests)
        for index in sorted(range(len(tests)), key=lambda i: -tests[i][3]):
            futures[index] = pool.submit(run_one, args.build_dir, tests[index], args.long)
        for future in futures:
            label, name, build, ok, reason, figures, elapsed, cpu = future.result()
            cpu_total += cpu
            listed = label in known
            if ok and not listed:
                status = "PASS"
                passed += 1
            elif ok and listed:
                status = "XPASS"
                passed += 1
            elif listed:
                status = "XFAIL"
                xfail += 1
            else:
                status = "FAIL"
                failed += 1
            line = f"{status:<6} {label:<28} {build:<4} {elapsed:6.1f} s wall {cpu:6.1f} s cpu"
            if not ok:
                line += f"  {reason}"
            print(line, flush=True)
            figure_lines += [f"  {args.target:<10} {fig}" for fig in figures]
            if ".seed" in label:
                for fig in figures:
                    _, key, value = fig.split()[:3]
                    seed_figures.setdefault((name, key), []).append(float(value))

    print()
    print("Measured figures (make target, test, figure, value, unit)")
    for line in figure_lines:
        print(line)
    if seed_figures:
        print()
        print("Over the data seeds (make target, test, figure, worst, mean, spread, seeds)")
        for (name, key), values in sorted(seed_figures.items()):
            if key == "symbol_errors":
                worst = max(values)
            elif key.startswith("snr_pair"):
                worst = min(values)
            elif key.startswith("snr_gap_pair"):
                worst = max(values, key=abs)
            else:
                continue
            mean = sum(values) / len(values)
            spread = max(values) - min(values)
            print(f"  {args.target:<10} {name} {key} {worst:.2f} {mean:.2f} {spread:.2f} {len(values)}")

    print()
    print(f"{xfail} known failures")
    print(f"{cpu_total / 60:.1f} CPU minutes in {len(tests)} tests")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

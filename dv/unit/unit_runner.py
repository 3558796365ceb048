# ============================================================================
# unit_runner.py : runs unit testbench builds and sums up
# ============================================================================

import argparse
import os
import re
import subprocess
import sys

PLUSARGS = ["+verilator+rand+reset+2", "+verilator+seed+7"]


def known_failures(path):
    names = set()
    try:
        with open(path) as handle:
            for line in handle:
                name = line.split("#", 1)[0].strip()
                if name:
                    names.add(name)
    except FileNotFoundError:
        pass
    return names


def run_build(binary, timeout, extra=(), env=None, plusargs=True):
    """Yield (name, ok, line) per case result and (None, None, line) for notes."""
    build = os.path.basename(os.path.dirname(os.path.abspath(binary)))
    try:
        listing = subprocess.run([binary, "--list"], capture_output=True, text=True, timeout=60, env=env)
        expected = [line.strip() for line in listing.stdout.splitlines() if line.strip()]
    except (OSError, subprocess.SubprocessError) as error:
        yield f"{build}.startup", False, f"FAIL {build}.startup (cannot start: {error})"
        return
    if not expected:
        yield f"{build}.startup", False, f"FAIL {build}.startup (no cases listed)"
        return

    command = [binary] + list(extra) + (PLUSARGS if plusargs else [])
    try:
        proc = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                              timeout=timeout, env=env)
        output, code = proc.stdout, proc.returncode
    except subprocess.TimeoutExpired as error:
        output = error.stdout.decode() if isinstance(error.stdout, bytes) else (error.stdout or "")
        code = "timeout"

    seen = set()
    for line in output.splitlines():
        match = re.match(r"^(PASS|FAIL) (\S+)", line)
        if match:
            seen.add(match.group(2))
            yield match.group(2), match.group(1) == "PASS", line
        elif line.strip():
            yield None, None, line
    for name in expected:
        if name not in seen:
            yield name, False, f"FAIL {name} (not completed, exit {code})"
    if code not in (0, 1):
        yield f"{build}.exit", False, f"FAIL {build}.exit (exit {code})"


def run_tests(binaries, known, timeout, extra=()):
    passed = failed = unexpected = 0
    for binary in binaries:
        build = os.path.basename(os.path.dirname(os.path.abspath(binary)))
        cases = set()
        for name, ok, line in run_build(binary, timeout, extra):
            if name is None:
                print(line)
                continue
            cases.add(name)
            if ok:
                passed += 1
                print(line)
            else:
                failed += 1
                if name in known:
                    print(line + " [known]")
                else:
                    unexpected += 1
                    print(line)
            sys.stdout.flush()

        # known failures of this build that name no case
        cases -= {f"{build}.startup", f"{build}.exit"}
        for label in sorted(known):
            if label.startswith(build + ".") and label not in cases:
                failed += 1
                unexpected += 1
                print(f"FAIL {label} (known failure that names no case)")
    print(f"{passed} passed, {failed} failed")
    return 1 if unexpected else 0


# Self-test: fault 0 must pass every case, every planted fault must fail one
def run_faults(binaries, faults, timeout, fault_env):
    bad = 0
    for binary in binaries:
        for fault in range(faults + 1):
            env = dict(os.environ, **{fault_env: str(fault)})
            results = [(name, ok) for name, ok, _ in run_build(binary, timeout, env=env, plusargs=False) if name]
            failing = [name for name, ok in results if not ok]
            if fault == 0:
                status = "PASS" if results and not failing else "FAIL"
                detail = f"{len(failing)} of {len(results)} cases fail"
            else:
                status = "PASS" if failing else "FAIL"
                detail = f"caught by {len(failing)} cases" if failing else "not caught"
            bad += status == "FAIL"
            print(f"{status} {os.path.basename(binary)}.fault{fault} ({detail})")
            sys.stdout.flush()
    return 1 if bad else 0


# command line of a bench with a model self-test
def bench_main(timeout, fault_env):
    parser = argparse.ArgumentParser()
    parser.add_argument("--known", default="")
    parser.add_argument("--faults", type=int, default=0)
    parser.add_argument("binaries", nargs="+")
    args = parser.parse_args()
    if args.faults:
        return run_faults(args.binaries, args.faults, timeout, fault_env)
    return run_tests(args.binaries, known_failures(args.known) if args.known else set(), timeout)

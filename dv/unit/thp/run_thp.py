#!/usr/bin/env python3
# ============================================================================
# run_thp.py : runs the dk_thp testbench builds and sums up
# ============================================================================

import argparse
import os
import re
import subprocess
import sys

PLUSARGS = ["+verilator+rand+reset+2", "+verilator+seed+7"]
TIMEOUT = 1200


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


def run_build(binary, extra):
    """Yield (name, ok, line) per case result and (None, None, line) for notes."""
    build = os.path.basename(os.path.dirname(os.path.abspath(binary)))
    try:
        listing = subprocess.run([binary, "--list"], capture_output=True, text=True, timeout=60)
        expected = [line.strip() for line in listing.stdout.splitlines() if line.strip()]
    except (OSError, subprocess.SubprocessError) as error:
        yield f"{build}.startup", False, f"FAIL {build}.startup (cannot start: {error})"
        return
    if not expected:
        yield f"{build}.startup", False, f"FAIL {build}.startup (no cases listed)"
        return

    try:
        proc = subprocess.run([binary] + extra + PLUSARGS, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              text=True, timeout=TIMEOUT)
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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--known", default="")
    parser.add_argument("--case-dir", default="")
    parser.add_argument("binaries", nargs="+")
    args = parser.parse_args()

    known = known_failures(args.known) if args.known else set()
    extra = ["--case-dir", args.case_dir] if args.case_dir else []
    passed = failed = unexpected = 0
    for binary in args.binaries:
        for name, ok, line in run_build(binary, extra):
            if name is None:
                print(line)
            elif ok:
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
    print(f"{passed} passed, {failed} failed")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# ============================================================================
# run_super.py : runs the dk_recov testbench builds and sums up
# ============================================================================

import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
from unit_runner import known_failures, run_build, run_tests  # noqa: E402

TIMEOUT = 1800


# Self-test: fault 0 must pass every case, every planted fault must fail one
def run_faults(binaries, faults):
    bad = 0
    for binary in binaries:
        for fault in range(faults + 1):
            env = dict(os.environ, SUPER_FAULT=str(fault))
            results = [(name, ok) for name, ok, _ in run_build(binary, TIMEOUT, env=env, plusargs=False) if name]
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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--known", default="")
    parser.add_argument("--faults", type=int, default=0)
    parser.add_argument("binaries", nargs="+")
    args = parser.parse_args()
    if args.faults:
        return run_faults(args.binaries, args.faults)
    return run_tests(args.binaries, known_failures(args.known) if args.known else set(), TIMEOUT)


if __name__ == "__main__":
    sys.exit(main())

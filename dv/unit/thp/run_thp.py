#!/usr/bin/env python3
# ============================================================================
# run_thp.py : runs the dk_thp testbench builds and sums up
# ============================================================================

import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
from unit_runner import known_failures, run_tests  # noqa: E402

TIMEOUT = 1200


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--known", default="")
    parser.add_argument("--case-dir", default="")
    parser.add_argument("binaries", nargs="+")
    args = parser.parse_args()

    known = known_failures(args.known) if args.known else set()
    extra = ["--case-dir", args.case_dir] if args.case_dir else []
    return run_tests(args.binaries, known, TIMEOUT, extra)


if __name__ == "__main__":
    sys.exit(main())

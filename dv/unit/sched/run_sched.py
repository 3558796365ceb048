#!/usr/bin/env python3
# ============================================================================
# run_sched.py : runs the dk_sched testbench builds and sums up
# ============================================================================

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
from unit_runner import bench_main  # noqa: E402

TIMEOUT = 1800

if __name__ == "__main__":
    sys.exit(bench_main(TIMEOUT, "SCHED_FAULT"))

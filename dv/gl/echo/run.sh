#!/usr/bin/env bash
# ============================================================================
# run.sh : gate-level bench of dk_echo at its layout size
# ============================================================================

set -euo pipefail

here=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
bash "$here/../canc_bench.sh" echo tb_echo "$here/tb_echo.sv"

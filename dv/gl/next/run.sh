#!/usr/bin/env bash
# ============================================================================
# run.sh : gate-level bench of dk_next at its layout size
# ============================================================================

set -euo pipefail

here=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
bash "$here/../canc_bench.sh" next tb_next "$here/tb_next.sv"

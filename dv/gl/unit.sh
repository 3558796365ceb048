#!/usr/bin/env bash
# ============================================================================
# unit.sh : gate-level test of one datapath unit at its layout size
# ============================================================================
#
# Usage: dv/gl/unit.sh <unit>
# Runs dv/gl/<unit>/run.sh, the unit's own bench on its netlist at the
# layout size of syn/pnr/config.mk. A unit without a bench, a build error or
# a missing PASS line fails the check.

set -euo pipefail

repo=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
unit=${1:?usage: dv/gl/unit.sh <unit>}
unit=${unit#dk_}
bench=$repo/dv/gl/$unit/run.sh

if [[ ! -f $bench ]]; then
  echo "gl-unit: dk_$unit has no gate-level bench" >&2
  exit 1
fi

log=$repo/${BUILD_DIR:-build}/gl/unit_$unit.log
mkdir -p "$(dirname "$log")"
bash "$bench" 2>&1 | tee "$log"
grep -q "^PASS gl-unit dk_$unit" "$log"

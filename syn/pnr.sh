#!/usr/bin/env bash
# ============================================================================
# pnr.sh : place and route units with the stock flow
# ============================================================================
#
# Usage: syn/pnr.sh [unit ...]
# Runs the units one after the other, each in PNR_DIR/<unit> (default
# dk_pnr in the temporary folder), or in PNR_DIR/ap/<unit> for the ap build
# (UNIT_AP=1), at nice 10 on NUM_CORES cores (default 2), then prints the
# summary of syn/pnr_report.py. PNR_SRC selects the source tree to lay out
# (default this repository). A failing run fails the script.

set -uo pipefail

repo=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
src=$(realpath "${PNR_SRC:-$repo}")
root=$(realpath -m "${PNR_DIR:-${TMPDIR:-/tmp}/dk_pnr}")
cores=${NUM_CORES:-2}
ap=${UNIT_AP:-0}
units=("$@")
# dk_ffe is beyond these machines whole, so its five parts stand in for it
(( ${#units[@]} == 0 )) && units=(slicer rxcond super regs ckpt diag timing dfe next echo thp_pair
                                  ffe_filt ffe_grad ffe_lms ffe_coef ffe_adjoint)

case $root in
  "$repo" | "$repo"/*)
    echo "pnr.sh: the build folder must lie outside the repository" >&2
    exit 1
    ;;
esac

case $ap in
  0) build=$root;    report=() ;;
  1) build=$root/ap; report=(--ap) ;;
  *) echo "pnr.sh: UNIT_AP must be 0 or 1, not $ap" >&2; exit 1 ;;
esac

status=0
for unit in "${units[@]}"; do
  unit=${unit#dk_}
  work=$build/$unit
  mkdir -p "$work"
  echo "pnr.sh: $unit in $work"
  if ! (cd "$work" && nice -n 10 make -f "$FLOW_HOME/Makefile" \
          "DESIGN_CONFIG=$repo/syn/pnr/config.mk" "UNIT=$unit" "UNIT_AP=$ap" \
          "PNR_SRC=$src" "WORK_HOME=$work" "NUM_CORES=$cores" \
          > "$work/flow.log" 2>&1); then
    echo "pnr.sh: $unit failed, see $work/flow.log" >&2
    status=1
  fi
done

python3 "$repo/syn/pnr_report.py" "${report[@]}" "$root" "${units[@]}" || status=1
exit $status

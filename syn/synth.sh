#!/usr/bin/env bash
# ============================================================================
# synth.sh : full-size synthesis and slow-corner timing of every unit
# ============================================================================
#
# Usage: syn/synth.sh [build folder]
# Runs syn/run_unit.sh for every unit at its full size in both builds and
# prints one line per run: unit, build, cells, worst setup slack, worst path.
# SYNTH_JOBS runs side by side (default 2), SYNTH_UNITS limits the list.
# A run that fails or leaves no report fails the target.

set -uo pipefail

repo=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
root=$(realpath -m "${1:-${TMPDIR:-/tmp}/dk_synth}")
jobs=${SYNTH_JOBS:-2}
cores=$(( $(nproc) / jobs ))
(( cores < 1 )) && cores=1

# unit build [top], largest first: per-pair units are synthesized as one
# pair, the others whole
runs=(
  "thp full dk_thp" "echo full" "next full" "thp ap dk_thp" "echo ap" "next ap"
  "ffe full" "ffe ap" "dfe full" "dfe ap" "timing full" "timing ap"
  "rxcond full" "rxcond ap" "slicer full" "slicer ap"
  "super full" "super ap" "regs full" "regs ap" "ckpt full" "ckpt ap"
  "diag full" "diag ap"
)

one_run() {
  local unit=$1 build=$2 top=${3:-}
  local ap=0
  [[ $build == ap ]] && ap=1
  local name=${unit}_$build
  local log=$root/$name.log
  mkdir -p "$root"
  if [[ $unit == thp ]]; then
    THP_TOP=$top THP_AP=$ap NUM_CORES=$cores bash "$repo/syn/run_unit.sh" thp "$root/$name" > "$log" 2>&1
  else
    UNIT_AP=$ap NUM_CORES=$cores bash "$repo/syn/run_unit.sh" "$unit" "$root/$name" > "$log" 2>&1
  fi
  local status=$?
  local cells slack start end
  cells=$(grep -E "cells$" "$log" | tail -n 1 | awk '{print $1}')
  slack=$(sed -n 's/^worst slack max //p' "$log" | tail -n 1)
  start=$(sed -n 's/^Startpoint: \([^ ]*\).*/\1/p' "$log" | head -n 1)
  end=$(sed -n 's/^Endpoint: \([^ ]*\).*/\1/p' "$log" | head -n 1)
  if [[ $status -ne 0 || -z $cells || -z $slack ]]; then
    printf '%-18s FAIL (exit %s, see %s)\n' "$name" "$status" "$log"
  else
    printf '%-18s %9s cells  slack %8s ps  %s -> %s\n' "$name" "$cells" "$slack" "$start" "$end"
  fi
}
export -f one_run
export repo root cores

selected=()
for run in "${runs[@]}"; do
  unit=${run%% *}
  if [[ -z ${SYNTH_UNITS:-} || " $SYNTH_UNITS " == *" $unit "* ]]; then
    selected+=("$run")
  fi
done

mkdir -p "$root"
printf '%s\n' "${selected[@]}" | xargs -P "$jobs" -I{} bash -c 'one_run {}' | tee "$root/summary.txt"

echo "summary in $root/summary.txt"
! grep -q ' FAIL ' "$root/summary.txt" && ! awk '$4 == "slack" && $5 < 0 { bad = 1 } END { exit !bad }' "$root/summary.txt"

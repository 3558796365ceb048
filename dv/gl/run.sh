#!/usr/bin/env bash
# ============================================================================
# run.sh : gate-level reset check of one unit netlist
# ============================================================================
#
# Usage: dv/gl/run.sh <unit>
# GL_NETLIST names the netlist. Without it the routed netlist of syn/pnr.sh
# (in PNR_DIR) is taken, else the synthesized one of syn/run_unit.sh (in
# SYN_DIR) at the layout size, else at full size, each at its script's
# default and of the build that UNIT_AP selects. No netlist, a build error
# or a missing PASS line fails the check.

set -euo pipefail

repo=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
unit=${1#dk_}
tmp=${TMPDIR:-/tmp}
ap=${UNIT_AP:-0}
case $ap in
  0) pnr_build=${PNR_DIR:-$tmp/dk_pnr};    design=dk_$unit ;;
  1) pnr_build=${PNR_DIR:-$tmp/dk_pnr}/ap; design=dk_${unit}_ap ;;
  *) echo "gl-reset: UNIT_AP must be 0 or 1, not $ap" >&2; exit 1 ;;
esac
pnr=$pnr_build/$unit/results/asap7/$design/base/6_final.v
layout=${SYN_DIR:-$tmp/dk_syn/${unit}_layout}/results/asap7/$design/base/1_2_yosys.v
syn=${SYN_DIR:-$tmp/dk_syn/$unit}/results/asap7/dk_${unit}_ap$ap/base/1_2_yosys.v

netlist=${GL_NETLIST:-}
if [[ -z $netlist ]]; then
  for candidate in "$pnr" "$layout" "$syn"; do
    if [[ -f $candidate ]]; then
      netlist=$candidate
      break
    fi
  done
fi
if [[ -z $netlist || ! -f $netlist ]]; then
  echo "gl-reset: no netlist of dk_$unit (looked for $pnr, $layout and $syn)" >&2
  exit 1
fi

build=$repo/${BUILD_DIR:-build}/gl/$unit
mkdir -p "$build"
cells=$FLOW_HOME/platforms/asap7/verilog
models=("$cells"/stdcell/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_TT_201020.v
        "$cells"/stdcell/asap7sc7p5t_SEQ_RVT_TT_220101.v)
[[ $unit == ckpt ]] && models+=("$repo/dv/gl/fakeram7_2048x39.v")

echo "gl-reset: dk_$unit from $netlist"
python3 "$repo/dv/gl/gl_ports.py" "$netlist" "$unit" "$build/gl_ports.vh"
iverilog -o "$build/gl_reset" -I "$build" -s gl_reset_tb \
  "$repo/dv/gl/gl_reset_tb.v" "$netlist" "${models[@]}" 2> "$build/iverilog.log" ||
  { cat "$build/iverilog.log" >&2; exit 1; }
vvp -n "$build/gl_reset" | tee "$build/vvp.log"
grep -q '^PASS gl-reset' "$build/vvp.log"

#!/usr/bin/env bash
# ============================================================================
# run.sh : dk_ffe bench on its netlist at the layout size
# ============================================================================
#
# Usage: dv/gl/ffe/run.sh
# The bench runs on the netlists of the five parts of dk_ffe (ffe_filt,
# ffe_grad, ffe_lms, ffe_coef, ffe_adjoint), joined by the RTL of dk_ffe,
# when the routed netlist of each part exists in PNR_DIR or GL_PARTS=1 is
# set. A part without a routed netlist then takes its synthesized one at the
# layout size from SYN_ROOT/<part>_layout (SYN_ROOT defaults to dk_syn in the
# temporary folder). Otherwise GL_NETLIST names the netlist of the whole
# unit, else the routed one of syn/pnr.sh, else the synthesized one of
# syn/run_unit.sh at the layout size (in SYN_DIR). The cells become logic
# through the functions of the typical-corner Liberty files, each netlist
# is wrapped in the RTL port list of its module, and tb_gl_ffe runs at the
# layout size of syn/pnr/config.mk. GL_CYCLES sets the run length.

set -euo pipefail

repo=$(cd "$(dirname "${BASH_SOURCE[0]}")/../../.." && pwd)
source "$repo/dv/gl/gl_unit_lib.sh"

tmp=${TMPDIR:-/tmp}
parts=(ffe_filt ffe_grad ffe_lms ffe_coef ffe_adjoint)
build=$repo/${BUILD_DIR:-build}/gl/ffe

# layout parameters, for example "ApBuild 0 Taps 8"
gl_size ffe
unit_size=$size
read -r -a words <<< "$unit_size"
if (( ${#words[@]} % 2 != 0 )); then
  echo "gl-unit: odd layout size of dk_ffe in syn/pnr/config.mk" >&2
  exit 1
fi
params=()
taps=""
for ((i = 0; i < ${#words[@]}; i += 2)); do
  params+=("-G${words[i]}=${words[i+1]}")
  [[ ${words[i]} == Taps ]] && taps=${words[i+1]}
done

# ============================================================================
# Netlists
# ============================================================================

use_parts=${GL_PARTS:-0}
if [[ $use_parts != 1 ]]; then
  use_parts=1
  for part in "${parts[@]}"; do
    [[ -f ${PNR_DIR:-$tmp/dk_pnr}/$part/results/asap7/dk_$part/base/6_final.v ]] || use_parts=0
  done
fi

sources=()
if [[ $use_parts == 1 ]]; then
  for part in "${parts[@]}"; do
    # each part must have the tap count of the unit it joins
    gl_size "$part"
    if [[ " $size " != *" Taps $taps "* ]]; then
      echo "gl-unit: dk_$part is laid out at $size, not at Taps $taps" >&2
      exit 1
    fi
    GL_NETLIST="" SYN_DIR=${SYN_ROOT:-$tmp/dk_syn}/${part}_layout gl_netlist "$part"
    echo "gl-unit: dk_$part from $netlist at $size"
    gl_logic "$part" "$repo/rtl/rx/dk_$part.sv" "$build"
    sources+=("$build/dk_$part.sv" "$build/dk_${part}_gl.v")
  done
  sources+=("$repo/rtl/rx/dk_ffe.sv")
  echo "gl-unit: dk_ffe from the RTL of dk_ffe and its five part netlists at $unit_size"
else
  gl_netlist ffe
  echo "gl-unit: dk_ffe from $netlist at $unit_size"
  gl_logic ffe "$repo/rtl/rx/dk_ffe.sv" "$build"
  sources+=("$build/dk_ffe.sv" "$build/dk_ffe_gl.v")
fi

# ============================================================================
# Build and run
# ============================================================================

# The model compiles without optimization, because at -O1 each of its
# hundred files of cell logic takes the compiler minutes.
verilator --binary --timing -j "${GL_JOBS:-2}" -Wno-fatal -Wno-lint -Wno-style \
  +incdir+"$repo/rtl/pkg" --top-module tb_gl_ffe "${params[@]}" -GCycles="${GL_CYCLES:-20000}" \
  -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 --Mdir "$build/obj" -o Vtb \
  "$repo/rtl/pkg/dk_pkg.sv" "${sources[@]}" "$repo/dv/unit/dk_tb_pkg.sv" "$repo/dv/gl/ffe/tb_gl_ffe.sv" \
  > "$build/verilator.log" 2>&1 || { tail -20 "$build/verilator.log" >&2; exit 1; }
"$build/obj/Vtb" | tee "$build/run.log"

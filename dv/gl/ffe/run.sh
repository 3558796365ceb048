#!/usr/bin/env bash
# ============================================================================
# run.sh : dk_ffe bench on its netlist at the layout size
# ============================================================================
#
# Usage: dv/gl/ffe/run.sh
# GL_NETLIST names the netlist. Without it the routed netlist of syn/pnr.sh
# (in PNR_DIR) is taken, else the synthesized one of syn/run_unit.sh at the
# layout size (in SYN_DIR), each at its script's default. The cells become
# logic through the functions of the typical-corner Liberty files, the
# netlist is wrapped in the RTL port list of dk_ffe, and tb_gl_ffe runs at
# the layout size of syn/pnr/config.mk. GL_CYCLES sets the run length.

set -euo pipefail

repo=$(cd "$(dirname "${BASH_SOURCE[0]}")/../../.." && pwd)
source "$repo/dv/gl/gl_unit_lib.sh"

gl_netlist ffe

# layout parameters, for example "ApBuild 0 Taps 8"
gl_size ffe
read -r -a words <<< "$size"
if (( ${#words[@]} % 2 != 0 )); then
  echo "gl-unit: odd layout size of dk_ffe in syn/pnr/config.mk" >&2
  exit 1
fi
params=()
for ((i = 0; i < ${#words[@]}; i += 2)); do
  params+=("-G${words[i]}=${words[i+1]}")
done

build=$repo/${BUILD_DIR:-build}/gl/ffe
echo "gl-unit: dk_ffe from $netlist at $size"
gl_logic ffe "$repo/rtl/rx/dk_ffe.sv" "$build"

# The model compiles without optimization, because at -O1 each of its
# hundred files of cell logic takes the compiler minutes.
verilator --binary --timing -j "${GL_JOBS:-2}" -Wno-fatal -Wno-lint -Wno-style \
  +incdir+"$repo/rtl/pkg" --top-module tb_gl_ffe "${params[@]}" -GCycles="${GL_CYCLES:-20000}" \
  -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 --Mdir "$build/obj" -o Vtb \
  "$repo/rtl/pkg/dk_pkg.sv" \
  "$build/dk_ffe.sv" "$build/dk_ffe_gl.v" "$repo/dv/unit/dk_tb_pkg.sv" "$repo/dv/gl/ffe/tb_gl_ffe.sv" \
  > "$build/verilator.log" 2>&1 || { tail -20 "$build/verilator.log" >&2; exit 1; }
"$build/obj/Vtb" | tee "$build/run.log"

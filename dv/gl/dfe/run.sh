#!/usr/bin/env bash
# ============================================================================
# run.sh : gate-level bench of dk_dfe at its layout size
# ============================================================================
#
# Usage: dv/gl/dfe/run.sh
# GL_NETLIST names the netlist. Without it the routed netlist of syn/pnr.sh
# (in PNR_DIR) is taken, else the synthesized one of syn/run_unit.sh at the
# layout size (in SYN_DIR), each at its script's default. The netlist cells
# become logic through the TT Liberty functions, the netlist is wrapped in
# the RTL port list and tb_gl_dfe.sv runs on it at the size_dfe parameters
# of syn/pnr/config.mk. No netlist, a build error or a failed check fails.

set -euo pipefail

repo=$(cd "$(dirname "${BASH_SOURCE[0]}")/../../.." && pwd)
source "$repo/dv/gl/gl_unit_lib.sh"

gl_netlist dfe

# layout parameters, for example "ApBuild 0 Taps 8"
gl_size dfe
read -r -a words <<< "$size"
if (( ${#words[@]} % 2 != 0 )); then
  echo "gl-unit: odd layout size of dk_dfe in syn/pnr/config.mk" >&2
  exit 1
fi
params=()
for (( i = 0; i < ${#words[@]}; i += 2 )); do
  params+=("-G${words[i]}=${words[i+1]}")
done

build=$repo/${BUILD_DIR:-build}/gl/unit_dfe
echo "gl-unit: dk_dfe from $netlist at $size"
gl_logic dfe "$repo/rtl/rx/dk_dfe.sv" "$build"

# bench
OBJCACHE=$(command -v ccache || true) \
verilator --binary --timing -j 2 -Wno-fatal -Wno-lint -Wno-style \
  +incdir+"$repo/rtl/pkg" --top-module tb_gl_dfe "${params[@]}" \
  -MAKEFLAGS OPT_FAST=-O1 --Mdir "$build/obj" -o Vtb_gl_dfe \
  "$repo/rtl/pkg/dk_pkg.sv" "$build/dk_dfe.sv" "$build/dk_dfe_gl.v" \
  "$repo/dv/unit/dk_tb_pkg.sv" "$repo/dv/gl/dfe/tb_gl_dfe.sv" > "$build/build.log" 2>&1 ||
  { tail -20 "$build/build.log" >&2; exit 1; }
"$build/obj/Vtb_gl_dfe" | tee "$build/sim.log"

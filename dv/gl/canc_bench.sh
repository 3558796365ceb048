#!/usr/bin/env bash
# ============================================================================
# canc_bench.sh : canceller netlist built into its gate-level bench
# ============================================================================
#
# Usage: dv/gl/canc_bench.sh <unit> <bench top> <bench file ...>
# GL_NETLIST names the netlist. Without it the routed netlist of syn/pnr.sh
# (in PNR_DIR) is taken, else the synthesized one of syn/run_unit.sh at the
# layout size (in SYN_DIR). The cells become logic through the functions of
# the TT Liberty files, gl_wrap.py gives the netlist the RTL port list, and
# the bench is built in Verilator and run. No netlist or a build error fails.

set -euo pipefail

repo=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
unit=${1:?usage: canc_bench.sh <unit> <bench top> <bench file ...>}
top=${2:?usage: canc_bench.sh <unit> <bench top> <bench file ...>}
shift 2
benches=("$@")
source "$repo/dv/gl/gl_unit_lib.sh"

gl_netlist "$unit"
echo "gl-unit: dk_$unit from $netlist"

build=$repo/${BUILD_DIR:-build}/gl/unit_$unit
gl_logic "$unit" "$repo/rtl/canc/dk_$unit.sv" "$build"

# bench
OBJCACHE=$(command -v ccache || true) \
verilator --binary --timing -j "${TB_VJOBS:-3}" -Wno-fatal -Wno-lint -Wno-style \
  +incdir+"$repo/rtl/pkg" +incdir+"$repo/dv/gl" --top-module "$top" -MAKEFLAGS OPT_FAST=-O1 \
  --Mdir "$build/obj" -o "V$top" "$repo/rtl/pkg/dk_pkg.sv" "$build/dk_$unit.sv" \
  "$build/dk_${unit}_gl.v" "$repo/dv/unit/dk_tb_pkg.sv" "${benches[@]}" \
  > "$build/verilator.log" 2>&1 ||
  { tail -30 "$build/verilator.log" >&2; exit 1; }
"$build/obj/V$top"

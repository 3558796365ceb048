#!/usr/bin/env bash
# ============================================================================
# run.sh : gate-level precoder pair test at its layout size
# ============================================================================
#
# Usage: dv/gl/thp_pair/run.sh
# GL_NETLIST names the netlist. Without it the routed netlist of syn/pnr.sh
# (in PNR_DIR) is taken, else the synthesized one of syn/run_unit.sh at the
# layout size (in SYN_DIR). The full-size netlist has other port widths and
# is never taken. No netlist, a build error or a failed check fails the run.

set -euo pipefail

repo=$(cd "$(dirname "${BASH_SOURCE[0]}")/../../.." && pwd)
here=$repo/dv/gl/thp_pair
source "$repo/dv/gl/gl_unit_lib.sh"

gl_netlist thp_pair

# layout size
gl_size thp_pair
lanes=$(sed -n 's/.*Lanes \([0-9]*\).*/\1/p' <<< "$size")
taps=$(sed -n 's/.*Taps \([0-9]*\).*/\1/p' <<< "$size")
if [[ -z $lanes || -z $taps ]]; then
  echo "gl-unit: no layout size of dk_thp_pair in syn/pnr/config.mk" >&2
  exit 1
fi
echo "gl-unit: dk_thp_pair (Lanes $lanes, Taps $taps) from $netlist"

build=$repo/${BUILD_DIR:-build}/gl/thp_pair
gl_logic thp_pair "$repo/rtl/thp/dk_thp_pair.sv" "$build"

# bench
OBJCACHE=$(command -v ccache || true) verilator --cc --exe --build -j "${TB_VJOBS:-3}" \
  --top-module dk_thp_pair "-GLanes=$lanes" "-GTaps=$taps" \
  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
  -CFLAGS "-O1 -std=c++17 -I$repo/dv/model -DTB_LANES=$lanes -DTB_TAPS=$taps" \
  --Mdir "$build/obj" "$repo/rtl/pkg/dk_pkg.sv" "$build/dk_thp_pair.sv" \
  "$build/dk_thp_pair_gl.v" "$here/tb_thp_pair.cpp" "$repo/dv/model/thp_model.cpp" \
  > "$build/verilator.log" 2>&1 || { tail -n 40 "$build/verilator.log" >&2; exit 1; }

"$build/obj/Vdk_thp_pair" "$@"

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
tmp=${TMPDIR:-/tmp}
pnr=${PNR_DIR:-$tmp/dk_pnr}/thp_pair/results/asap7/dk_thp_pair/base/6_final.v
layout=${SYN_DIR:-$tmp/dk_syn/thp_pair_layout}/results/asap7/dk_thp_pair/base/1_2_yosys.v

netlist=${GL_NETLIST:-}
if [[ -z $netlist ]]; then
  for candidate in "$pnr" "$layout"; do
    if [[ -f $candidate ]]; then
      netlist=$candidate
      break
    fi
  done
fi
if [[ -n ${GL_NETLIST:-} && ! -f $GL_NETLIST ]]; then
  echo "gl-unit: no netlist $GL_NETLIST" >&2
  exit 1
fi
if [[ -z $netlist ]]; then
  echo "gl-unit: no netlist of dk_thp_pair (looked for $pnr and $layout)" >&2
  exit 1
fi

# layout size
size=$(sed -n 's/^size_thp_pair *:= *//p' "$repo/syn/pnr/config.mk")
lanes=$(sed -n 's/.*Lanes \([0-9]*\).*/\1/p' <<< "$size")
taps=$(sed -n 's/.*Taps \([0-9]*\).*/\1/p' <<< "$size")
if [[ -z $lanes || -z $taps ]]; then
  echo "gl-unit: no layout size of dk_thp_pair in syn/pnr/config.mk" >&2
  exit 1
fi
echo "gl-unit: dk_thp_pair (Lanes $lanes, Taps $taps) from $netlist"

build=$repo/${BUILD_DIR:-build}/gl/thp_pair
mkdir -p "$build/cells"

# cell functions, typical corner
lib=$FLOW_HOME/platforms/asap7/lib/NLDM
read_cells=""
for name in AO_RVT_TT_nldm_211120 INVBUF_RVT_TT_nldm_220122 OA_RVT_TT_nldm_211120 \
            SIMPLE_RVT_TT_nldm_211120; do
  [[ -f $build/cells/$name.lib ]] || zcat "$lib/asap7sc7p5t_$name.lib.gz" > "$build/cells/$name.lib"
  read_cells+="read_liberty -ignore_miss_func $build/cells/$name.lib; "
done
read_cells+="read_liberty -ignore_miss_func $lib/asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib; "

# netlist to logic in the RTL port list
yosys -q -l "$build/yosys.log" -p "$read_cells read_verilog $netlist; \
  hierarchy -top dk_thp_pair; flatten; opt_clean -purge; rename dk_thp_pair dk_thp_pair_gl; \
  write_verilog -noattr $build/dk_thp_pair_gl.v"
python3 "$repo/dv/gl/gl_wrap.py" "$repo/rtl/thp/dk_thp_pair.sv" thp_pair dk_thp_pair_gl \
  "$build/dk_thp_pair.sv"

# bench
OBJCACHE=$(command -v ccache || true) verilator --cc --exe --build -j "${TB_VJOBS:-3}" \
  --top-module dk_thp_pair "-GLanes=$lanes" "-GTaps=$taps" \
  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
  -CFLAGS "-O1 -std=c++17 -I$repo/dv/model -DTB_LANES=$lanes -DTB_TAPS=$taps" \
  --Mdir "$build/obj" "$repo/rtl/pkg/dk_pkg.sv" "$build/dk_thp_pair.sv" \
  "$build/dk_thp_pair_gl.v" "$here/tb_thp_pair.cpp" "$repo/dv/model/thp_model.cpp" \
  > "$build/verilator.log" 2>&1 || { tail -n 40 "$build/verilator.log" >&2; exit 1; }

"$build/obj/Vdk_thp_pair" "$@"

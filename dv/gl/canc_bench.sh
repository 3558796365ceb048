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
tmp=${TMPDIR:-/tmp}

# netlist at the layout size
pnr=${PNR_DIR:-$tmp/dk_pnr}/$unit/results/asap7/dk_$unit/base/6_final.v
layout=${SYN_DIR:-$tmp/dk_syn/${unit}_layout}/results/asap7/dk_$unit/base/1_2_yosys.v
netlist=${GL_NETLIST:-}
if [[ -z $netlist ]]; then
  for candidate in "$pnr" "$layout"; do
    if [[ -f $candidate ]]; then
      netlist=$candidate
      break
    fi
  done
fi
if [[ -n ${GL_NETLIST:-} && ! -f $netlist ]]; then
  echo "gl-unit: no netlist $netlist" >&2
  exit 1
fi
if [[ -z $netlist ]]; then
  echo "gl-unit: no netlist of dk_$unit (looked for $pnr and $layout)" >&2
  exit 1
fi
echo "gl-unit: dk_$unit from $netlist"

build=$repo/${BUILD_DIR:-build}/gl/unit_$unit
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
  hierarchy -top dk_$unit; flatten; opt_clean -purge; rename dk_$unit dk_${unit}_gl; \
  write_verilog -noattr $build/dk_${unit}_gl.v"
python3 "$repo/dv/gl/gl_wrap.py" "$repo/rtl/canc/dk_$unit.sv" "$unit" "dk_${unit}_gl" \
  "$build/dk_$unit.sv"

# bench
OBJCACHE=$(command -v ccache || true) \
verilator --binary --timing -j "${TB_VJOBS:-3}" -Wno-fatal -Wno-lint -Wno-style \
  +incdir+"$repo/rtl/pkg" --top-module "$top" -MAKEFLAGS OPT_FAST=-O1 \
  --Mdir "$build/obj" -o "V$top" "$repo/rtl/pkg/dk_pkg.sv" "$build/dk_$unit.sv" \
  "$build/dk_${unit}_gl.v" "${benches[@]}" > "$build/verilator.log" 2>&1 ||
  { tail -30 "$build/verilator.log" >&2; exit 1; }
"$build/obj/V$top"

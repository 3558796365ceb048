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
tmp=${TMPDIR:-/tmp}
pnr=${PNR_DIR:-$tmp/dk_pnr}/dfe/results/asap7/dk_dfe/base/6_final.v
layout=${SYN_DIR:-$tmp/dk_syn/dfe_layout}/results/asap7/dk_dfe/base/1_2_yosys.v

netlist=${GL_NETLIST:-}
if [[ -z $netlist ]]; then
  for candidate in "$pnr" "$layout"; do
    if [[ -f $candidate ]]; then
      netlist=$candidate
      break
    fi
  done
fi
if [[ -z $netlist || ! -f $netlist ]]; then
  echo "gl-unit: no netlist of dk_dfe (looked for $pnr and $layout)" >&2
  exit 1
fi

# layout parameters, for example "ApBuild 0 Taps 22"
size=$(sed -n 's/^size_dfe *:= *//p' "$repo/syn/pnr/config.mk")
read -r -a words <<< "$size"
if (( ${#words[@]} == 0 || ${#words[@]} % 2 != 0 )); then
  echo "gl-unit: no layout size of dk_dfe in syn/pnr/config.mk" >&2
  exit 1
fi
params=()
for (( i = 0; i < ${#words[@]}; i += 2 )); do
  params+=("-G${words[i]}=${words[i+1]}")
done

build=$repo/${BUILD_DIR:-build}/gl/unit_dfe
mkdir -p "$build/cells"

# cell functions, typical corner
lib=$FLOW_HOME/platforms/asap7/lib/NLDM
liberty=()
for name in AO_RVT_TT_nldm_211120 INVBUF_RVT_TT_nldm_220122 OA_RVT_TT_nldm_211120 \
            SIMPLE_RVT_TT_nldm_211120; do
  [[ -f $build/cells/$name.lib ]] || zcat "$lib/asap7sc7p5t_$name.lib.gz" > "$build/cells/$name.lib"
  liberty+=("$build/cells/$name.lib")
done
liberty+=("$lib/asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib")
read_cells=""
for file in "${liberty[@]}"; do
  read_cells+="read_liberty -ignore_miss_func $file; "
done

# netlist to logic and its wrapper
echo "gl-unit: dk_dfe from $netlist at $size"
yosys -q -l "$build/yosys.log" -p "$read_cells read_verilog $netlist; \
  hierarchy -top dk_dfe; flatten; opt_clean -purge; rename dk_dfe dk_dfe_gl; \
  write_verilog -noattr $build/dk_dfe_gl.v"
python3 "$repo/dv/gl/gl_wrap.py" "$repo/rtl/rx/dk_dfe.sv" dfe dk_dfe_gl "$build/dk_dfe.sv"

# bench
OBJCACHE=$(command -v ccache || true) \
verilator --binary --timing -j 2 -Wno-fatal -Wno-lint -Wno-style \
  +incdir+"$repo/rtl/pkg" --top-module tb_gl_dfe "${params[@]}" \
  -MAKEFLAGS OPT_FAST=-O1 --Mdir "$build/obj" -o Vtb_gl_dfe \
  "$repo/rtl/pkg/dk_pkg.sv" "$build/dk_dfe.sv" "$build/dk_dfe_gl.v" \
  "$repo/dv/gl/dfe/tb_gl_dfe.sv" > "$build/build.log" 2>&1 ||
  { tail -20 "$build/build.log" >&2; exit 1; }
"$build/obj/Vtb_gl_dfe" | tee "$build/sim.log"

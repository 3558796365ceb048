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
tmp=${TMPDIR:-/tmp}
pnr=${PNR_DIR:-$tmp/dk_pnr}/ffe/results/asap7/dk_ffe/base/6_final.v
layout=${SYN_DIR:-$tmp/dk_syn/ffe_layout}/results/asap7/dk_ffe/base/1_2_yosys.v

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
  echo "gl-unit: no netlist of dk_ffe (looked for $pnr and $layout)" >&2
  exit 1
fi

# layout size, for example "ApBuild 0 Taps 8"
size=$(sed -n 's/^size_ffe *:= *//p' "$repo/syn/pnr/config.mk")
read -ra words <<< "$size"
if (( ${#words[@]} == 0 || ${#words[@]} % 2 != 0 )); then
  echo "gl-unit: no layout size of dk_ffe in syn/pnr/config.mk" >&2
  exit 1
fi
params=()
for ((i = 0; i < ${#words[@]}; i += 2)); do
  params+=("-G${words[i]}=${words[i+1]}")
done

build=$repo/${BUILD_DIR:-build}/gl/ffe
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

# netlist to logic and its wrapper
echo "gl-unit: dk_ffe from $netlist at ${params[*]}"
yosys -q -l "$build/yosys.log" -p "$read_cells read_verilog $netlist; \
  hierarchy -top dk_ffe; flatten; opt_clean -purge; rename dk_ffe dk_ffe_gl; \
  write_verilog -noattr $build/dk_ffe_gl.v"
python3 "$repo/dv/gl/gl_wrap.py" "$repo/rtl/rx/dk_ffe.sv" ffe dk_ffe_gl "$build/dk_ffe.sv"

# The model compiles without optimization, because at -O1 each of its
# hundred files of cell logic takes the compiler minutes.
verilator --binary --timing -j "${GL_JOBS:-2}" -Wno-fatal -Wno-lint -Wno-style \
  +incdir+"$repo/rtl/pkg" --top-module tb_gl_ffe "${params[@]}" -GCycles="${GL_CYCLES:-20000}" \
  -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 --Mdir "$build/obj" -o Vtb \
  "$repo/rtl/pkg/dk_pkg.sv" \
  "$build/dk_ffe.sv" "$build/dk_ffe_gl.v" "$repo/dv/gl/ffe/tb_gl_ffe.sv" \
  > "$build/verilator.log" 2>&1 || { tail -20 "$build/verilator.log" >&2; exit 1; }
"$build/obj/Vtb" | tee "$build/run.log"

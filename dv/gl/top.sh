#!/usr/bin/env bash
# ============================================================================
# top.sh : top-level test with unit netlists in place of their RTL
# ============================================================================
#
# Usage: dv/gl/top.sh [test ...]
# Takes the routed netlist of each unit of GL_UNITS from syn/pnr.sh (in
# PNR_DIR), or else its synthesized netlist from syn/run_unit.sh (in
# SYN_ROOT/<unit>), turns its ASAP7 cells into logic with the cell functions of the
# Liberty files, wraps it in the RTL port list of the unit and builds the
# full-build harness with these units as netlists and the rest as RTL. Then
# it runs the given tests (default GL_TESTS), each compared with the model as
# in make test. A missing netlist, a build error or a failed test fails it.

set -euo pipefail

repo=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
tmp=${TMPDIR:-/tmp}
units=(${GL_UNITS:-regs super ckpt diag timing rxcond slicer})
tests=("$@")
(( ${#tests[@]} == 0 )) && tests=(${GL_TESTS:-data_30m_10g ffe_divergence})

build=$repo/${BUILD_DIR:-build}/gl/top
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

# netlists to logic, wrappers and the file list
cp "$repo/rtl/dk_dsp.f" "$build/dk_dsp.f"
for unit in "${units[@]}"; do
  pnr=${PNR_DIR:-$tmp/dk_pnr}/$unit/results/asap7/dk_$unit/base/6_final.v
  syn=${SYN_ROOT:-$tmp/dk_syn}/$unit/results/asap7/dk_${unit}_ap0/base/1_2_yosys.v
  netlist=""
  for candidate in "$pnr" "$syn"; do
    if [[ -f $candidate ]]; then
      netlist=$candidate
      break
    fi
  done
  if [[ -z $netlist ]]; then
    echo "gl-top: no netlist of dk_$unit (looked for $pnr and $syn)" >&2
    exit 1
  fi
  echo "gl-top: dk_$unit from $netlist"

  # the checkpoint macros keep their simulation model
  macros=""
  [[ $unit == ckpt ]] && macros="read_verilog -lib $repo/dv/gl/fakeram7_2048x39.v; "
  yosys -q -l "$build/$unit.log" -p "$read_cells $macros read_verilog $netlist; \
    hierarchy -top dk_$unit; flatten; opt_clean -purge; rename dk_$unit dk_${unit}_gl; \
    write_verilog -noattr $build/dk_${unit}_gl.v"

  rtl=$(grep -E "/dk_$unit\.sv$" "$repo/rtl/dk_dsp.f")
  python3 "$repo/dv/gl/gl_wrap.py" "$repo/$rtl" "$unit" "dk_${unit}_gl" "$build/dk_$unit.sv"
  extra="$build/dk_${unit}_gl.v"
  [[ $unit == ckpt ]] && extra+=$'\n'"$repo/dv/gl/fakeram7_2048x39.v"
  python3 - "$build/dk_dsp.f" "$rtl" "$build/dk_$unit.sv"$'\n'"$extra" <<'PY'
import sys
path, old, new = sys.argv[1:4]
lines = open(path).read().splitlines()
if old not in lines:
    raise SystemExit(f"gl-top: {old} is not in the file list")
open(path, "w").write("\n".join(new if line == old else line for line in lines) + "\n")
PY
done

# harness with the netlists, full build
make --no-print-directory -f "$repo/dv/tb/tb.mk" COVERAGE=0 "TB_FLIST=$build/dk_dsp.f" \
  "BUILD_DIR=$build" "$build/top_full/Vtb"
python3 "$repo/dv/tests/run_tests.py" --build-dir "$build" --jobs "${GL_JOBS:-2}" \
  --target gl-top --only "${tests[@]}"

#!/usr/bin/env bash
# ============================================================================
# gl_unit_lib.sh : netlist lookup and cell logic for the unit benches
# ============================================================================
#
# Sourced by the gate-level unit benches. gl_netlist sets netlist to
# GL_NETLIST, else the routed netlist of syn/pnr.sh (in PNR_DIR), else the
# synthesized one of syn/run_unit.sh at the layout size (in SYN_DIR), and
# fails when none exists. gl_logic turns the cells into logic through the
# functions of the typical-corner Liberty files and wraps the netlist in the
# RTL port list. gl_size sets size to the layout parameters of the unit.

gl_repo=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)

gl_netlist() {
  local unit=$1 tmp=${TMPDIR:-/tmp} pnr layout candidate
  pnr=${PNR_DIR:-$tmp/dk_pnr}/$unit/results/asap7/dk_$unit/base/6_final.v
  layout=${SYN_DIR:-$tmp/dk_syn/${unit}_layout}/results/asap7/dk_$unit/base/1_2_yosys.v
  netlist=${GL_NETLIST:-}
  if [[ -n $netlist && ! -f $netlist ]]; then
    echo "gl-unit: no netlist $netlist" >&2
    return 1
  fi
  if [[ -z $netlist ]]; then
    for candidate in "$pnr" "$layout"; do
      if [[ -f $candidate ]]; then
        netlist=$candidate
        break
      fi
    done
  fi
  if [[ -z $netlist ]]; then
    echo "gl-unit: no netlist of dk_$unit (looked for $pnr and $layout)" >&2
    return 1
  fi
}

gl_size() {
  local unit=$1
  size=$(sed -n "s/^size_$unit *:= *//p" "$gl_repo/syn/pnr/config.mk")
  if [[ -z $size ]]; then
    echo "gl-unit: no layout size of dk_$unit in syn/pnr/config.mk" >&2
    return 1
  fi
}

# usage: gl_logic <unit> <RTL file> <build folder>
gl_logic() {
  local unit=$1 rtl=$2 build=$3 lib name read_cells=""
  lib=$FLOW_HOME/platforms/asap7/lib/NLDM
  mkdir -p "$build/cells"
  for name in AO_RVT_TT_nldm_211120 INVBUF_RVT_TT_nldm_220122 OA_RVT_TT_nldm_211120 \
              SIMPLE_RVT_TT_nldm_211120; do
    [[ -f $build/cells/$name.lib ]] || zcat "$lib/asap7sc7p5t_$name.lib.gz" > "$build/cells/$name.lib"
    read_cells+="read_liberty -ignore_miss_func $build/cells/$name.lib; "
  done
  read_cells+="read_liberty -ignore_miss_func $lib/asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib; "

  yosys -q -l "$build/yosys.log" -p "$read_cells read_verilog $netlist; \
    hierarchy -top dk_$unit; flatten; opt_clean -purge; rename dk_$unit dk_${unit}_gl; \
    write_verilog -noattr $build/dk_${unit}_gl.v"
  python3 "$gl_repo/dv/gl/gl_wrap.py" "$rtl" "$unit" "dk_${unit}_gl" "$build/dk_$unit.sv"
}

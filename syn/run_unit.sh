#!/usr/bin/env bash
# ============================================================================
# run_unit.sh : synthesize and time one unit at the slow corner
# ============================================================================
#
# Usage: syn/run_unit.sh [unit] [build folder]
# Units: thp (default), rxcond, echo, next, ffe, dfe, slicer, timing, super,
# regs, ckpt, diag and canc_fir.
# THP_TOP and THP_AP select the precoder top and build, UNIT_AP the build of
# the other units and UNIT_TAPS the tap count of canc_fir. UNIT_LAYOUT=1
# takes the unit at its layout size from syn/pnr/config.mk instead, which
# also knows thp_pair. NUM_CORES defaults to the core count of the machine.

set -euo pipefail

repo=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)

units=(thp rxcond echo next ffe dfe slicer timing super regs ckpt diag canc_fir)

unit=thp
if [[ $# -gt 0 && $1 != */* ]]; then
  unit=${1#dk_}
  shift
fi
layout=${UNIT_LAYOUT:-0}
if [[ $layout != 1 && " ${units[*]} " != *" $unit "* ]]; then
  echo "run_unit.sh: unknown unit $unit (known: ${units[*]})" >&2
  exit 1
fi

# per-unit settings
cores=${NUM_CORES:-$(nproc)}
if [[ $layout == 1 ]]; then
  default_work=${TMPDIR:-/tmp}/dk_syn/${unit}_layout
  top=dk_$unit
  config=$repo/syn/pnr/config.mk
  vars=("UNIT=$unit" "PNR_SRC=$repo")
elif [[ $unit == thp ]]; then
  default_work=${TMPDIR:-/tmp}/dk_syn/thp
  top=${THP_TOP:-dk_thp_pair}
  config=$repo/syn/thp/config.mk
  vars=("THP_TOP=$top" "THP_AP=${THP_AP:-0}")
else
  default_work=${TMPDIR:-/tmp}/dk_syn/$unit
  top=dk_$unit
  config=$repo/syn/config.mk
  vars=("UNIT=$unit" "UNIT_AP=${UNIT_AP:-0}" "UNIT_TAPS=${UNIT_TAPS:-16}")
fi

work=$(realpath -m "${1:-${SYN_DIR:-$default_work}}")
case $work in
  "$repo" | "$repo"/*)
    echo "run_unit.sh: the build folder must lie outside the repository" >&2
    exit 1
    ;;
esac

mkdir -p "$work"
cd "$work"

flow=(make -f "$FLOW_HOME/Makefile" "DESIGN_CONFIG=$config"
      "WORK_HOME=$work" "NUM_CORES=$cores" "${vars[@]}")

# synthesis
"${flow[@]}" synth

value() {
  "${flow[@]}" --no-print-directory "print-$1" | sed -n "s/^$1: //p"
}

results=$(value RESULTS_DIR)
reports=$(value REPORTS_DIR)
libs=$(value WC_LIB_FILES)

grep -E "Chip area|cells$" "$reports/synth_stat.txt" | tail -n 2

# static timing at the slow corner
sta -no_init -exit /dev/stdin <<STA | tee "$reports/sta_wc.txt"
foreach lib {$libs} {
  read_liberty \$lib
}
read_verilog $results/1_2_yosys.v
link_design $top
read_sdc $results/1_synth.sdc
report_worst_slack -max -digits 1
report_tns -digits 1
report_checks -path_delay max -group_path_count 1 -fields {fanout} -digits 1
puts "worst endpoints:"
report_checks -path_delay max -group_path_count 20 -format end -digits 1
set loop [get_cells -quiet {x_q* x_next* idx_q* idx_next*}]
if {[string match thp* "$unit"] && [llength \$loop] > 0} {
  puts "precoder loop (paths ending at the X and fold-index registers):"
  report_checks -path_delay max -to \$loop -format end -digits 1
}

# run gate of the reset synchronizer
set run [get_ports -quiet run_i]
if {[llength \$run] > 0} {
  puts "paths from run_i to outputs:"
  report_checks -path_delay max -from \$run -to [all_outputs] -group_path_count 10 -format end -digits 1
  puts "paths from run_i to registers:"
  report_checks -path_delay max -from \$run -to [all_registers -data_pins] -group_path_count 1 -format end -digits 1
  set stage [get_cells -quiet s1_*]
  if {[string match thp* "$unit"] && [llength \$stage] > 0} {
    puts "paths from run_i through the strobe to the stage-1 registers:"
    report_checks -path_delay max -from \$run -to \$stage -format end -digits 1
  }
}
STA

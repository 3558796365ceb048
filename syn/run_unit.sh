#!/usr/bin/env bash
# ============================================================================
# run_unit.sh : synthesize and time dk_thp at the slow corner
# ============================================================================
#
# Usage: syn/run_unit.sh [thp] [build folder]
# THP_TOP selects dk_thp_pair (default) or dk_thp, THP_AP the build (0 or 1).

set -euo pipefail

repo=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)

# the unit name may come first: syn/run_unit.sh thp [build folder]
if [[ ${1:-} == thp ]]; then
  shift
fi

work=$(realpath -m "${1:-${SYN_DIR:-/tmp/build_thp/syn}}")
case $work in
  "$repo" | "$repo"/*)
    echo "run_unit.sh: the build folder must lie outside the repository" >&2
    exit 1
    ;;
esac
top=${THP_TOP:-dk_thp_pair}
ap=${THP_AP:-0}

mkdir -p "$work"
cd "$work"

flow=(make -f "$FLOW_HOME/Makefile" "DESIGN_CONFIG=$repo/syn/thp/config.mk"
      "WORK_HOME=$work" "NUM_CORES=$(nproc)" "THP_TOP=$top" "THP_AP=$ap")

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
set loop [get_cells -quiet {x_q* x_next* idx_q* idx_next*}]
if {[llength \$loop] > 0} {
  puts "precoder loop (paths ending at the X and fold-index registers):"
  report_checks -path_delay max -to \$loop -format end -digits 1
}
STA

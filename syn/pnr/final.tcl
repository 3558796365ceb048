# ============================================================================
# final.tcl : per-corner slack and routing figures after the final report
# ============================================================================

set report [open $::env(REPORTS_DIR)/6_pnr.rpt w]

# cells and area, physical-only cells left out
set block [ord::get_db_block]
set cells 0
set area  0.0
set dbu   [[ord::get_db_tech] getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] ni {CORE BLOCK}} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
puts $report [format "cells     %d" $cells]
puts $report [format "area      %.1f" $area]

# worst slack per corner in ps, recovery and removal included
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    set slack [expr {[sta::worst_slack_scene $corner $min_max] * 1e12}]
    puts $report [format "%-5s %-3s %.1f" $check $corner $slack]
  }
}

# signal nets without a routed wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report [format "unrouted  %d" $unrouted]

close $report

# ============================================================================
# final.tcl : slack, routing and constraint figures after the final report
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

# constraints in force, read back from the timer
set sdc_file $::env(REPORTS_DIR)/6_pnr.sdc
write_sdc -no_timestamp $sdc_file
set uncertainty [dict create setup 0.0 hold 0.0]
set driven      [dict create]
set loaded      [dict create]
set sdc [open $sdc_file r]
while {[gets $sdc line] >= 0} {
  set ports {}
  if {[regexp {\[get_ports \{([^\}]*)\}\]} $line -> names]} {
    set ports $names
  }
  if {[regexp {^set_clock_uncertainty\s+(-setup\s+|-hold\s+)?([-0-9.e]+)} $line -> check value]} {
    set checks [string trim [string trimleft $check -]]
    if {$checks eq ""} {
      set checks {setup hold}
    }
    foreach check $checks {
      dict set uncertainty $check $value
    }
  } elseif {[string match "set_driving_cell *" $line]} {
    foreach name $ports {
      dict set driven $name 1
    }
  } elseif {[regexp {^set_load\s+(-pin_load\s+|-wire_load\s+)?([-0-9.e]+)} $line -> kind value]} {
    if {$value > 0} {
      foreach name $ports {
        dict set loaded $name 1
      }
    }
  }
}
close $sdc

set undriven 0
foreach port [all_inputs -no_clocks] {
  if {![dict exists $driven [get_full_name $port]]} {
    incr undriven
  }
}
set unloaded 0
foreach port [all_outputs] {
  if {![dict exists $loaded [get_full_name $port]]} {
    incr unloaded
  }
}
puts $report [format "uncertainty setup %.1f" [dict get $uncertainty setup]]
puts $report [format "uncertainty hold  %.1f" [dict get $uncertainty hold]]
puts $report [format "undriven  %d" $undriven]
puts $report [format "unloaded  %d" $unloaded]

close $report

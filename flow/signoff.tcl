# Sign-off figures of a finished unit, one "name value" line each, for flow/check_layout.py

set figures [open $::env(REPORTS_DIR)/6_signoff.txt w]
set block [ord::get_db_block]
set dbu [$block getDefUnits]

# Cells and area, fillers and taps left out
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [is_physical_only_master $master] } {
    continue
  }
  if { [$master isBlock] } {
    incr macros
  } else {
    incr cells
  }
  set area [expr { $area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
}
puts $figures "cells $cells"
puts $figures "macros $macros"
puts $figures [format "area %.1f" $area]

# Worst setup and hold slack at each corner, in ps. A corner without a timed path writes
# "none", which the check refuses.
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set ends [find_timing_paths -path_delay $delay -scenes $corner -sort_by_slack \
      -group_path_count 1]
    if { [llength $ends] == 0 } {
      puts $figures "${check}_slack_$corner none"
      continue
    }
    set worst [get_property [lindex $ends 0] slack]
    foreach end $ends {
      set worst [expr { min($worst, [get_property $end slack]) }]
    }
    puts $figures [format "%s_slack_%s %.1f" $check $corner $worst]
  }
}

# Signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $figures "unrouted_nets $unrouted"

puts $figures "max_slew_violations [sta::max_slew_violation_count]"
puts $figures "max_capacitance_violations [sta::max_capacitance_violation_count]"
close $figures

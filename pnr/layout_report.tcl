set block [ord::get_db_block]
set report [open $::env(REPORTS_DIR)/6_layout.rpt w]

# CELLS AND AREA
# Fillers and taps are left out, as in the cell counts of synthesis.
set cells 0
set cell_area 0.0
set microns [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] in {CORE_SPACER CORE_WELLTAP ENDCAP}} {
    continue
  }
  incr cells
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / $microns / $microns}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $microns / $microns}]
puts $report "cells $cells"
puts $report [format "area %.1f" $cell_area]
puts $report [format "utilization %.1f" [expr {100.0 * $cell_area / $core_area}]]

# ROUTING
# A signal net with two or more pins and no wire is unrouted.
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted $unrouted"

# SLACK BY CORNER
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1]
    if {[llength $paths] == 0} {
      puts $report "$check $corner none"
      continue
    }
    set slack [get_property [lindex $paths 0] slack]
    foreach path $paths {
      set slack [expr {min($slack, [get_property $path slack])}]
    }
    puts $report [format "%s %s %.1f" $check $corner $slack]
  }
}
close $report

# Figures of the routed unit for the results table, in picoseconds and square microns.
set report [open $::env(REPORTS_DIR)/6_unit.rpt w]
set block [ord::get_db_block]

# CELLS AND AREA
# Fill, decap and tap cells are left out of the cell count, and fill and decap of the area.
set cells 0
set macros 0
set area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {$type eq "CORE_SPACER"} {
    continue
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
  } elseif {$type ne "CORE_WELLTAP" && ![string match ENDCAP* $type]} {
    incr cells
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts $report "cells $cells"
puts $report "macros $macros"
puts $report [format "area %.1f" $area]
puts $report [format "utilization %.1f" [expr {100.0 * $area / $core_area}]]

# SLACK PER CORNER
foreach corner $::env(CORNERS) {
  puts $report [format "setup %s %.1f" $corner [worst_slack -max -corner $corner]]
  puts $report [format "hold %s %.1f" $corner [worst_slack -min -corner $corner]]
}

# UNROUTED NETS
# A signal net with two or more pins and no wire is unrouted.
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted $unrouted"
close $report

# WORST PATHS PER CORNER
set paths $::env(REPORTS_DIR)/6_unit_paths.rpt
file delete $paths
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -format full_clock_expanded >> $paths
  report_checks -path_delay min -corner $corner -format full_clock_expanded >> $paths
}

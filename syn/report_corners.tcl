# ============================================================================
# report_corners.tcl: routed figures and slack per corner
# ============================================================================
# Runs in the flow's final report step, after extraction, so the slacks below
# are those of the routed wires at each corner of CORNERS. A latch that
# borrows time reports a slack of exactly zero at its input.

set report_file $::env(REPORTS_DIR)/6_corners.rpt
set paths_file  $::env(REPORTS_DIR)/6_corner_paths.rpt
set block       [ord::get_db_block]
set micron      [$block getDbUnitsPerMicron]

# ----------------------------------------------------------------------------
# Cells and area
# ----------------------------------------------------------------------------
# Fill, tap and end cells are left out of the count and the area.
set cell_count 0
set cell_area  0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] ne "CORE"} {
    continue
  }
  incr cell_count
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / ($micron * $micron)}]
}

set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($micron * $micron)}]

# ----------------------------------------------------------------------------
# Unrouted nets
# ----------------------------------------------------------------------------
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

# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
set handle [open $report_file w]
puts $handle "section design"
puts $handle [format "cells %d" $cell_count]
puts $handle [format "cell_area_um2 %.3f" $cell_area]
puts $handle [format "core_area_um2 %.3f" $core_area]
puts $handle [format "utilization_percent %.2f" [expr {100.0 * $cell_area / $core_area}]]
puts $handle [format "unrouted_nets %d" $unrouted]

foreach corner $::env(CORNERS) {
  puts $handle "section corner $corner"
  puts $handle [format "setup_slack_ps %.2f" [worst_slack -max -corner $corner]]
  puts $handle [format "setup_tns_ps %.2f" [total_negative_slack -max -corner $corner]]
  puts $handle [format "hold_slack_ps %.2f" [worst_slack -min -corner $corner]]
  puts $handle [format "hold_tns_ps %.2f" [total_negative_slack -min -corner $corner]]
}
puts $handle "end"
close $handle

# worst paths of each corner, for the designers of the failing units
file delete $paths_file
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -group_path_count 5 \
    -format full_clock_expanded -digits 1 >> $paths_file
  report_checks -path_delay min -corner $corner -group_path_count 5 \
    -format full_clock_expanded -digits 1 >> $paths_file
}

# The latches that borrow time hide the other paths at zero slack, so the
# worst paths with a positive slack follow, in short form.
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -group_path_count 5 \
    -slack_min 0.01 -format end -digits 1 >> $paths_file
}

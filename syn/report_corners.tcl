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

# ----------------------------------------------------------------------------
# Clock crossings
# ----------------------------------------------------------------------------
# Path end methods give seconds, properties picoseconds.
proc ps {seconds} {
  return [expr {$seconds * 1e12}]
}

proc cells {pattern} {
  return [get_cells -hierarchical $pattern]
}

proc path_ends {corner kind args} {
  return [find_timing_paths {*}$args -path_delay $kind -corner $corner \
            -group_path_count 100000 -endpoint_path_count 1]
}

# worst slack and path count of one group
proc group_figures {handle name corner args} {
  set ends [path_ends $corner max {*}$args]
  set worst 0.0
  if {[llength $ends] > 0} {
    set worst [tcl::mathfunc::min {*}[lmap end $ends {get_property $end slack}]]
  }
  puts $handle [format "%s_paths %d" $name [llength $ends]]
  puts $handle [format "%s_slack_ps %.2f" $name $worst]
}

# clock tree delay at a register, from a path ending at its data pin
proc clock_latency {corner clock inst} {
  set ends [find_timing_paths -from [get_clocks $clock] -to $inst -path_delay max \
              -corner $corner -group_path_count 1 -endpoint_path_count 1]
  if {[llength $ends] == 0} {
    error "no $clock path to [get_full_name $inst]"
  }
  return [ps [[lindex $ends 0] target_clk_delay]]
}

# Each crossing endpoint belongs to one group, named by its capturing cell.
set crossing_groups {
  gray     {*u_gray_sync.stage_r*}
  snapshot {*u_tfollow.time_r*}
  entry    {*u_tsq_mailbox.u_entry.*}
  settings {*u_rxcfg.u_cfg.* *u_rxcfg.u_cfg_deep.*}
  sync     {*_sync.stage_r*}
}

proc crossing_group {groups inst} {
  set name [get_full_name $inst]
  foreach {group patterns} $groups {
    foreach pattern $patterns {
      if {[string match $pattern $name]} {
        return $group
      }
    }
  }
  return ""
}

set gray_from [cells *res_gray_r*]
set gray_to   [cells *u_gray_sync.stage_r*]
set rx_clocks [lsearch -all -inline [lmap clock [all_clocks] {get_name $clock}] rx_clk*]

foreach corner $::env(CORNERS) {
  puts $handle "section crossing $corner"

  # Gray bus, bit by bit
  set bits {}
  foreach end [path_ends $corner max -from $gray_from -to $gray_to] {
    dict set bits [get_full_name [get_property $end endpoint]] \
      [list [get_property $end startpoint] $end]
  }
  set slack_max {}
  set slack_min {}
  set arrival_max {}
  set arrival_min {}
  set core_latency {}
  set rx_latency {}
  set residual_min {}
  set residual_max {}
  foreach end [path_ends $corner min -from $gray_from -to $gray_to] {
    set pin [get_full_name [get_property $end endpoint]]
    lassign [dict get $bits $pin] start late
    set launch [get_property $start instance]
    set capture [get_property [get_property $end endpoint] instance]
    set core [clock_latency $corner core_clk $launch]
    set rx_clock [get_name [get_property $late endpoint_clock]]
    set rx [clock_latency $corner $rx_clock $capture]
    lappend slack_max [get_property $late slack]
    lappend slack_min [get_property $end slack]
    lappend arrival_max [get_property $late arrival]
    lappend arrival_min [get_property $end arrival]
    lappend core_latency $core
    lappend rx_latency $rx
    lappend residual_min [expr {[get_property $end arrival] + $core - $rx}]
    lappend residual_max [expr {[get_property $late arrival] + $core - $rx}]
  }
  if {[llength $arrival_min] == 0 || [llength $arrival_min] != [dict size $bits]} {
    error "Gray bus paths at $corner: [dict size $bits] late, [llength $arrival_min] early"
  }
  set min tcl::mathfunc::min
  set max tcl::mathfunc::max
  puts $handle [format "gray_bits %d" [llength $arrival_min]]
  puts $handle [format "gray_slack_ps %.2f" [$min {*}$slack_max]]
  puts $handle [format "gray_hold_slack_ps %.2f" [$min {*}$slack_min]]
  puts $handle [format "gray_arrival_min_ps %.2f" [$min {*}$arrival_min]]
  puts $handle [format "gray_arrival_max_ps %.2f" [$max {*}$arrival_max]]
  puts $handle [format "gray_skew_ps %.2f" [expr {[$max {*}$arrival_max] - [$min {*}$arrival_min]}]]
  puts $handle [format "core_latency_min_ps %.2f" [$min {*}$core_latency]]
  puts $handle [format "core_latency_max_ps %.2f" [$max {*}$core_latency]]
  puts $handle [format "rx_latency_min_ps %.2f" [$min {*}$rx_latency]]
  puts $handle [format "rx_latency_max_ps %.2f" [$max {*}$rx_latency]]
  puts $handle [format "residual_min_ps %.2f" [$min {*}$residual_min]]
  puts $handle [format "residual_max_ps %.2f" [$max {*}$residual_max]]

  # held data and synchronizer first stages
  set core_clk [get_clocks core_clk]
  set rx_clk   [get_clocks $rx_clocks]
  group_figures $handle snapshot $corner -from [cells *u_snap_bank.*] -to $rx_clk
  group_figures $handle entry $corner -from $rx_clk -to [cells *u_tsq_mailbox.u_entry.*]
  group_figures $handle settings $corner -from $core_clk \
    -to [cells {*u_rxcfg.u_cfg.* *u_rxcfg.u_cfg_deep.*}]
  set sync_ends {}
  foreach {from to} [list $core_clk $rx_clk $rx_clk $core_clk] {
    foreach end [path_ends $corner max -from $from -to $to] {
      set inst [get_property [get_property $end endpoint] instance]
      if {[crossing_group $crossing_groups $inst] eq "sync"} {
        lappend sync_ends [get_property $end slack]
      }
    }
  }
  puts $handle [format "sync_paths %d" [llength $sync_ends]]
  puts $handle [format "sync_slack_ps %.2f" [expr {[llength $sync_ends] ? [$min {*}$sync_ends] : 0.0}]]
  group_figures $handle event $corner -from [get_ports i_event*]

  # every crossing endpoint in a group, and its hold check met
  set unlisted 0
  set hold {}
  foreach {from to} [list $core_clk $rx_clk $rx_clk $core_clk] {
    foreach end [path_ends $corner max -from $from -to $to] {
      if {[crossing_group $crossing_groups [get_property [get_property $end endpoint] instance]] eq ""} {
        incr unlisted
      }
    }
    foreach end [path_ends $corner min -from $from -to $to] {
      lappend hold [get_property $end slack]
    }
  }
  puts $handle [format "unlisted_endpoints %d" $unlisted]
  puts $handle [format "crossing_hold_slack_ps %.2f" [$min {*}$hold]]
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

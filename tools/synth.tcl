# ============================================================================
# synth.tcl: synthesis of one build with block reports
# ============================================================================
# Words: key=value, with list values separated by spaces.
#   top list sdc out libs dont_use keep params threads stages

# ----------------------------------------------------------------------------
# Arguments
# ----------------------------------------------------------------------------
set options [dict create dont_use {} keep {} params {} threads 1 stages {}]
foreach word $argv {
  set split [string first = $word]
  if {$split < 1} {
    error "synth.tcl: expected key=value, got '$word'"
  }
  dict set options [string range $word 0 [expr {$split - 1}]] \
    [string range $word [expr {$split + 1}] end]
}
foreach key {top list sdc out libs} {
  if {![dict exists $options $key] || [dict get $options $key] eq ""} {
    error "synth.tcl: missing $key="
  }
}
set top [dict get $options top]
set out [dict get $options out]
file mkdir $out

# ----------------------------------------------------------------------------
# File list
# ----------------------------------------------------------------------------
# Paths count from the current folder, as for the simulators' -f.
proc read_file_list {path} {
  set sources {}
  set includes {}
  set handle [open $path r]
  foreach line [split [read $handle] \n] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    foreach word $line {
      if {[string match +incdir+* $word]} {
        foreach folder [split [string range $word 8 end] +] {
          if {$folder ne ""} {
            lappend includes $folder
          }
        }
      } elseif {[string match -* $word] || [string match +* $word]} {
        error "synth.tcl: option '$word' in $path is not handled"
      } else {
        lappend sources $word
      }
    }
  }
  close $handle
  return [list $sources $includes]
}

lassign [read_file_list [dict get $options list]] sources includes

# ----------------------------------------------------------------------------
# Libraries and design
# ----------------------------------------------------------------------------
set_thread_count [dict get $options threads]
foreach lib [dict get $options libs] {
  read_liberty $lib
}
foreach pattern [dict get $options dont_use] {
  set_dont_use $pattern
}

set read_args [list -top $top]
foreach folder $includes {
  lappend read_args -include $folder
}
foreach param [dict get $options params] {
  lappend read_args -parameter $param
}
read_rtl {*}$read_args {*}$sources

# Blocks stay apart so that cells and flip-flops can be reported per block.
foreach block [dict get $options keep] {
  set_keep_hierarchy $block*
}
set_design_rules -same_polarity

link_design $top
read_sdc [dict get $options sdc]

# ----------------------------------------------------------------------------
# Build and reports
# ----------------------------------------------------------------------------
# The inner stages guide the equivalence checker, where asked for.
if {[dict get $options stages] ne ""} {
  synthesize -stages [dict get $options stages]
} else {
  synthesize
}

write_netlist $out/$top.v
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_checks -path_count 5 > $out/timing.txt
report_checks -path_count 400 -format end > $out/endpoints.txt
report_check_types -violators > $out/checks.txt

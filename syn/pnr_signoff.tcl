# Layout sign-off figures

set signoff_path $::env(REPORTS_DIR)/6_signoff.rpt
set paths_path $::env(REPORTS_DIR)/6_signoff_paths.rpt
set signoff [open $signoff_path w]

# Worst setup and hold slack at each corner
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts $signoff [format "corner %s setup %.4f hold %.4f" $corner $setup $hold]
}

# Worst recovery and removal slack of the asynchronous clear and preset pins at each
# corner. These checks are part of the setup and hold figures above, and are given apart
# so that the check can tell that the reset release was timed.
set async_pins [all_registers -async_pins]
foreach corner $::env(CORNERS) {
  set figures {}
  foreach side {max min} {
    set ends [find_timing_paths -to $async_pins -path_delay $side -corner $corner \
      -group_path_count 1 -sort_by_slack]
    if {[llength $ends] == 0} {
      lappend figures none
    } else {
      lappend figures [format "%.4f" [get_property [lindex $ends 0] slack]]
    }
  }
  puts $signoff [format "corner %s recovery %s removal %s pins %d" $corner \
    [lindex $figures 0] [lindex $figures 1] [llength $async_pins]]
}

# Count signal nets that have pins to join but no wire
set block [ord::get_db_block]
set routed 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    puts $signoff "unrouted [$net getName]"
  } else {
    incr routed
  }
}
puts $signoff "nets routed $routed unrouted $unrouted"

# Name the integrated clock-gate cells of the libraries
set gate_masters {}
foreach lib_cell [get_lib_cells */*] {
  if {[get_property $lib_cell is_clock_gate]} {
    lappend gate_masters [get_name $lib_cell]
  }
}

# Count logic and tie cells, leaving out fill and tap cells
set logic_cells 0
set macros 0
set gates {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master getType] in {CORE CORE_TIEHIGH CORE_TIELOW}} {
    incr logic_cells
  }
  if {[$master getName] in $gate_masters} {
    lappend gates [list [$inst getName] [$master getName]]
  }
}
set die [$block getDieArea]
set units [$block getDbUnitsPerMicron]
puts $signoff [format "cells %d macros %d" $logic_cells $macros]
puts $signoff [format "die %.3f %.3f" \
  [expr {double([$die dx]) / $units}] [expr {double([$die dy]) / $units}]]

# Registers behind each clock gate, and the worst enable slack over the corners
foreach gate $gates {
  lassign $gate name master
  set sinks [get_fanout -from [get_pins $name/GCLK] -endpoints_only]
  set enable [get_pins $name/ENA]
  puts $signoff [format "clock gate %s cell %s registers %d enable setup %.4f hold %.4f" \
    $name $master [llength $sinks] \
    [get_property $enable slack_max] [get_property $enable slack_min]]
}
close $signoff

# Keep the worst paths of each corner for review
set paths [open $paths_path w]
close $paths
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -format full_clock_expanded >> $paths_path
  report_checks -path_delay min -corner $corner -format full_clock_expanded >> $paths_path
  report_checks -to $async_pins -path_delay min_max -corner $corner \
    -format full_clock_expanded >> $paths_path
}

# Show the clock of a register behind each gate through the tree and the gate
foreach gate $gates {
  set name [lindex $gate 0]
  set enable [get_pins $name/ENA]
  set sink [lindex [get_fanout -from [get_pins $name/GCLK] -endpoints_only -only_cells] 0]
  foreach corner $::env(CORNERS) {
    report_checks -to $enable -path_delay min_max -corner $corner \
      -format full_clock_expanded >> $paths_path
    report_checks -to $sink -path_delay max -corner $corner \
      -format full_clock_expanded >> $paths_path
  }
}
puts "pnr_signoff: wrote $signoff_path"

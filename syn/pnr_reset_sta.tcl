# Reset release of a routed unit

set design $::env(CB_DESIGN)
set results $::env(RESET_STA_RESULTS)
set corners $::env(RESET_STA_CORNERS)
file mkdir $::env(RESET_STA_OUT)
set summary_path $::env(RESET_STA_OUT)/reset_sta.rpt
set paths_path $::env(RESET_STA_OUT)/reset_sta_paths.rpt
set findings {}

proc note {line} {
  global summary
  puts $summary $line
  puts "reset_sta: $line"
}

proc slack_text {slack} {
  if {[string is double -strict $slack]} {
    return [format %.2f $slack]
  }
  return $slack
}

# Read the libraries of each corner, then the routed design
define_corners {*}$corners
foreach corner $corners {
  foreach library $::env(RESET_STA_LIBS_$corner) {
    read_liberty -corner $corner $library
  }
}
read_verilog $results/6_final.v
link_design $design
read_spef $results/6_final.spef
read_sdc $::env(RESET_STA_SDC)
set_propagated_clock [all_clocks]
set summary [open $summary_path w]
note "design $design sdc $::env(RESET_STA_SDC)"

# Fail on drivers without parasitics, except those whose net has no load
sta::redirect_string_begin
report_parasitic_annotation -report_unannotated
set annotation [sta::redirect_string_end]
set loadless 0
foreach line [split $annotation "\n"] {
  if {![regexp {^\s+(\S+)$} $line -> name]} {
    continue
  }
  set net [get_nets -quiet -of_objects [get_pins -quiet $name]]

  # Count a driver pin that the netlist leaves out (the unused CON of a full adder) as one
  # without load. Its net is the null object, which no other lookup takes.
  if {$net eq "NULL"} {
    incr loadless
  } elseif {$net ne "" && [llength [get_pins -of_objects $net]] == 1 && [get_ports -quiet -of_objects $net] eq ""} {
    incr loadless
  } else {
    lappend findings "no parasitics on the driver $name"
  }
}
note "drivers without parasitics [regexp -all -line {^\s+\S+$} $annotation], $loadless of them without load"

# Take the port delays of rst_ni from its worst paths
set reset_port [get_ports rst_ni]
foreach side {max min} {
  set path_end [find_timing_paths -from $reset_port -path_delay $side]
  if {$path_end eq ""} {
    note "rst_ni $side no timed path"
    lappend findings "rst_ni has no $side path"
  } else {
    set first [lindex [get_property $path_end points] 0]
    note [format "rst_ni %s input delay %.2f" $side [get_property $first arrival]]
  }
}

# Worst slack of all paths and of the asynchronous pins at each corner
set async_pins [all_registers -async_pins]
foreach corner $corners {
  set figures [list [sta::worst_slack -max -corner $corner] [sta::worst_slack -min -corner $corner]]
  foreach side {max min} {
    set path_end [find_timing_paths -to $async_pins -path_delay $side -corner $corner]
    lappend figures [expr {$path_end eq "" ? "none" : [get_property $path_end slack]}]
  }
  foreach figure $figures name {setup hold recovery removal} {
    if {![string is double -strict $figure] || $figure > 1e20} {
      lappend findings "$corner has no $name check"
    } elseif {$figure < 0} {
      set side [expr {$name in {setup recovery} ? "max" : "min"}]
      set to [expr {$name in {recovery removal} ? [list -to $async_pins] : {}}]
      set failing [find_timing_paths {*}$to -path_delay $side -corner $corner -slack_max 0 \
        -group_path_count 100000 -endpoint_path_count 1]
      lappend findings [format "%s %s slack %.2f on %d endpoints" $corner $name $figure [llength $failing]]
    }
  }
  note [format "corner %s setup %s hold %s recovery %s removal %s pins %d" $corner \
    {*}[lmap figure $figures {slack_text $figure}] [llength $async_pins]]
}

# Count the asynchronous pins that miss a recovery or removal check, by their drivers
set unconstrained 0
set tie_drivers {}
foreach pin $async_pins {
  if {[get_property $pin slack_max] ne "INF" && [get_property $pin slack_min] ne "INF"} {
    continue
  }
  incr unconstrained
  set driver [get_pins -quiet -of_objects [get_nets -quiet -of_objects $pin] -filter "direction==output"]
  set cell [expr {$driver eq "" ? "undriven" : [get_property [get_cells -of_objects $driver] ref_name]}]
  dict incr tie_drivers $cell
}
note "async pins [llength $async_pins] unconstrained $unconstrained drivers [join $tie_drivers { }]"
dict for {cell count} $tie_drivers {
  if {![string match TIEHI* $cell]} {
    lappend findings "$count unconstrained async pins driven by $cell"
  }
}

# Trace the asynchronous pins back to their sources and the cells in between
foreach pin $async_pins {
  set is_async([get_full_name $pin]) 1
  set is_register([get_full_name [get_cells -of_objects $pin]]) 1
}
set sources {}
foreach pin [get_fanin -to $async_pins -startpoints_only -flat] {
  if {![info exists is_async([get_full_name $pin])]} {
    lappend sources [get_full_name $pin]
  }
}
note "reset sources [join $sources { }]"
if {$sources ne "rst_ni"} {
  lappend findings "async pins driven from [join $sources { }]"
}
set tree_cells {}
foreach cell [get_fanin -to $async_pins -flat -only_cells] {
  set master [get_property $cell ref_name]
  if {$master eq $design || [info exists is_register([get_full_name $cell])]} {
    continue
  }
  dict incr tree_cells $master
  if {![regexp {^(BUF|HB|INV)} $master]} {
    lappend findings "reset tree holds [get_full_name $cell] ($master)"
  }
}
note "reset tree [join $tree_cells { }]"

# Keep the worst paths, and the worst recovery and removal paths with the reset tree
set paths [open $paths_path w]
close $paths
foreach corner $corners {
  report_checks -path_delay min_max -corner $corner \
    -format full_clock_expanded -fields {fanout net} >> $paths_path
  report_checks -to $async_pins -path_delay min_max -corner $corner \
    -format full_clock_expanded -fields {fanout net} >> $paths_path
}

# Report the findings
foreach finding $findings {
  note "FAILED $finding"
}
if {$findings eq ""} {
  note "pass"
}
close $summary
exit [expr {$findings eq "" ? 0 : 1}]

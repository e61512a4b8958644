# Synthesis of one unit, driven by SYN_* variables from tools.mk

proc need {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts stderr "synth.tcl: $name is not set"
    exit 1
  }
  return $::env($name)
}

# Read a file list, with paths taken from the list's own folder
proc read_file_list {list_path} {
  set base [file dirname [file normalize $list_path]]
  set files {}
  set includes {}
  set handle [open $list_path r]
  foreach line [split [read $handle] "\n"] {
    set line [string trim [regsub {//.*$} $line ""]]
    if {$line eq ""} {
      continue
    }
    if {[regexp {^\+incdir\+(.*)$} $line -> dirs]} {
      foreach dir [split [string trimright $dirs +] +] {
        lappend includes [file join $base $dir]
      }
    } elseif {[regexp {^-F\s+(\S+)$} $line -> nested]} {
      lassign [read_file_list [file join $base $nested]] more_files more_includes
      lappend files {*}$more_files
      lappend includes {*}$more_includes
    } else {
      lappend files [file join $base $line]
    }
  }
  close $handle
  return [list $files $includes]
}

set top [need SYN_TOP]
set out_dir [need SYN_OUT]
set sdc [need SYN_SDC]
file mkdir $out_dir
puts "synth.tcl: synthesizing $top into $out_dir"

# Share the machine
if {[info exists ::env(SYN_THREADS)] && $::env(SYN_THREADS) ne ""} {
  set_thread_count $::env(SYN_THREADS)
}

# Load cell and macro libraries
foreach lib [need SYN_LIBS] {
  read_liberty $lib
}
foreach pattern [need SYN_DONT_USE] {
  set_dont_use -quiet $pattern
}

# Keep register polarity so equivalence can pair registers
set_design_rules -same_polarity

# Read the design
lassign [read_file_list [need SYN_FILELIST]] files includes
set options {}
foreach dir $includes {
  lappend options -include $dir
}
if {[info exists ::env(SYN_PARAMS)]} {
  foreach assignment $::env(SYN_PARAMS) {
    lappend options -parameter $assignment
  }
}
read_rtl -top $top {*}$options {*}$files

# Keep the named modules in place with the ports of the text, so that each can be
# checked for equivalence apart from the rest of the unit
if {[info exists ::env(SYN_KEEP)] && [string trim $::env(SYN_KEEP)] ne ""} {
  puts "synth.tcl: keeping $::env(SYN_KEEP) in place"
  set_keep_hierarchy -in_place {*}$::env(SYN_KEEP)
}
link_design $top
read_sdc $sdc

# Keep the inner stages for the equivalence checker when asked
set synth_options {}
if {[info exists ::env(SYN_STAGES)] && $::env(SYN_STAGES) ne ""} {
  lappend synth_options -stages $::env(SYN_STAGES)
}

# Build and report
synthesize -effort [need SYN_EFFORT] {*}$synth_options
write_verilog $out_dir/$top.v
report_design_area
report_worst_slack -max
report_worst_slack -min
report_checks -path_count 5 -format full

# Report register-to-register and port paths apart
set registers [all_registers]
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
puts "synth.tcl: register to register"
report_checks -from $registers -to $registers -path_count 20 -format end
report_checks -from $registers -to $registers -path_count 1 -format full
puts "synth.tcl: input to register"
report_checks -from $inputs -to $registers -path_count 10 -format end
puts "synth.tcl: register to output"
report_checks -from $registers -to $outputs -path_count 10 -format end
puts "synth.tcl: input to output"
report_checks -from $inputs -to $outputs -path_count 5 -format end
puts "synth.tcl: done"

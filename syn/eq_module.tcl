# Sequential miter of one module, RTL against netlist

proc need {name} {
  if {![info exists ::env($name)] || [string trim $::env($name)] eq ""} {
    puts stderr "eq_module: $name is not set"
    exit 1
  }
  return $::env($name)
}

set module [need EQ_MODULE]
set netlist [need EQ_NETLIST]
set output [need EQ_MITER]

# Read the RTL of the module alone, with the checks of the text left out
set includes {}
foreach dir [need EQ_INCLUDES] {
  lappend includes -I $dir
}
yosys read_slang -D YOSYS {*}$includes --top $module {*}[need EQ_SOURCES]
yosys hierarchy -top $module
yosys proc
yosys flatten
yosys opt_clean
yosys techmap
yosys opt -fast
yosys rename $module gold
yosys stat
yosys setundef -init -zero
yosys design -stash gold

# Read the netlist with the function of each cell from the libraries
foreach lib [need EQ_LIBS] {
  yosys read_liberty -ignore_miss_func $lib
}
yosys read_verilog $netlist
yosys hierarchy -top $module
yosys flatten
yosys opt_clean
yosys techmap
yosys opt -fast
yosys rename $module gate
yosys stat

# Start the netlist's registers at zero as well. The flip-flops of the ASAP7
# libraries store the complement of their data (state IQN), so each starts at 1.
yosys setundef -init -one
yosys design -stash gate

# Build the miter. The asynchronous resets are turned into resets at the clock, with the output
# forced while the reset is low, so that both designs are changed alike.
yosys design -copy-from gold -as gold gold
yosys design -copy-from gate -as gate gate
yosys miter -equiv -flatten gold gate miter
yosys hierarchy -top miter
yosys delete t:\$scopeinfo
yosys async2sync
yosys techmap
yosys opt -fast
yosys stat

# Lower to plain flip-flops and AND gates for the AIGER file. Undriven bits become
# inputs, so that they can take any value.
yosys dffunmap
yosys aigmap
yosys setundef -undriven -expose
yosys opt_clean
yosys stat
yosys write_aiger -zinit $output
puts "eq_module: wrote $output"

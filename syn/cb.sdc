# Castlebar-SCL timing constraints

# Clock at 384 MHz, ASAP7 times in ps
set clock_port clk_i
set clock_period 2604
create_clock -name core_clk -period $clock_period [get_ports $clock_port]
set_clock_uncertainty 50 [get_clocks core_clk]

# Port budgets
set input_delay_max [expr {0.2 * $clock_period}]
set input_delay_min 30
set output_delay_max [expr {0.2 * $clock_period}]
set output_delay_min 0

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports $clock_port]]
set_input_delay -max $input_delay_max -clock core_clk $data_inputs
set_input_delay -min $input_delay_min -clock core_clk $data_inputs
set_output_delay -max $output_delay_max -clock core_clk [all_outputs]
set_output_delay -min $output_delay_min -clock core_clk [all_outputs]

# Reset. At cb_top, rst_ni feeds only cb_reset_sync, which clears at once and releases
# on the clock, so the pin is not timed there. In every other design rst_ni is the
# synchronized reset on the asynchronous clear of the control registers, so it keeps the
# port delays above and its release is timed by the recovery and removal checks.
if {![info exists ::env(CB_DESIGN)] || $::env(CB_DESIGN) eq ""} {
  error "cb.sdc: CB_DESIGN is not set, so the reset cannot be constrained"
}
if {$::env(CB_DESIGN) eq "cb_top"} {
  set_false_path -from [get_ports rst_ni]
}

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

# rst_ni feeds only reset synchronizers, which assert it at once and release it
# on the clock, so the pin itself is not timed.
set_false_path -from [get_ports rst_ni]

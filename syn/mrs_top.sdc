# Motueka-RSP timing constraints (ASAP7 time unit: ps)

set clock_period 1666
create_clock -name clk -period $clock_period [get_ports clk]
# Setup keeps margin for jitter; hold sees only skew between nearby flops
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# Read the port budget by its path from the repository root, because the layout
# flow reads a copy of this file from its own results folder
source syn/port_delay.tcl

# Apply the budget to every port but clk
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max $port_delay_max $inputs
set_input_delay -clock clk -min $port_delay_min $inputs
set_output_delay -clock clk -max $port_delay_max [all_outputs]
set_output_delay -clock clk -min $port_delay_min [all_outputs]

set_load 2 [all_outputs]

# Motueka-RSP timing constraints (ASAP7 time unit: ps)

set clock_period 1666
create_clock -name clk -period $clock_period [get_ports clk]
# Setup keeps margin for jitter; hold sees only skew between nearby flops
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# Board-level budget on every port: 40% of the cycle outside the block
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max 660 $inputs
set_input_delay -clock clk -min 50 $inputs
set_output_delay -clock clk -max 660 [all_outputs]
set_output_delay -clock clk -min 50 [all_outputs]

set_load 2 [all_outputs]

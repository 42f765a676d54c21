# Port delay budget (ps)

# Board-level budget on every port but clk: 40% of the cycle outside the block
set port_delay_max 660
set port_delay_min 50

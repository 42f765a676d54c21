# Port delays from the clock tree

# A unit's ports meet registers of its neighbours, which the same clock tree
# drives. The port delays of syn/mrs_top.sdc are therefore set again from the
# clock pin of one register of the unit, so that after the tree they hold from
# the clock as the registers see it, at each corner. Timed from the clock port,
# a tree of 300 to 600 ps made every input a hold fault and every output late.

# Read the budget again, because the flow loads its own rewrite of the SDC,
# which keeps the values but drops the variables
source [file join [file dirname [info script]] .. port_delay.tcl]

# Take the first flip-flop by name as the reference
set names {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  set name [get_full_name $pin]
  if {![string match *u_macro* $name]} {
    lappend names $name
  }
}
set reference [lindex [lsort $names] 0]
if {$reference eq ""} {
  error "port_clock: the unit has no register to time its ports from"
}

# Set the port delays again against that register's clock pin
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -reference_pin [get_pins $reference] -max $port_delay_max $inputs
set_input_delay -clock clk -reference_pin [get_pins $reference] -min $port_delay_min $inputs
set_output_delay -clock clk -reference_pin [get_pins $reference] -max $port_delay_max [all_outputs]
set_output_delay -clock clk -reference_pin [get_pins $reference] -min $port_delay_min [all_outputs]
puts "port_clock: port delays from $reference"

# Futtsu-ACL timing constraints

# Times in ps and loads in fF, the units of the ASAP7 cell libraries
set clock_period   1739.0
set input_max      520.0
# Hold between units is timed only by these budgets, so the minimum input delay
# is what a driving unit holds its outputs to (hold_margin less output_min).
set input_min      25.0
set output_max     520.0
set output_min     -15.0
set setup_margin   40.0
set hold_margin    10.0

# Define the 575 MHz clock
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty -setup $setup_margin [get_clocks clk]
set_clock_uncertainty -hold $hold_margin [get_clocks clk]

# Pick the clock pin of one register as the port reference, the first by name.
# The tree balances the register clock pins, so any of them stands for a
# neighbour's.
set reference_pin {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {$reference_pin eq "" || [get_full_name $pin] < [get_full_name $reference_pin]} {
    set reference_pin $pin
  }
}

# Collect the data ports of whichever top is read
set reset_ports [get_ports rst_ni]
set data_inputs {}
foreach port [all_inputs] {
  set name [get_name $port]
  if {$name ne "clk_i" && $name ne "rst_ni"} {
    lappend data_inputs $port
  }
}

# Count the port delays from the clock's arrival at a register of the design,
# as a neighbour on the same tree launches and captures the data. Behind the
# clock tree each corner then times the ports against its own insertion delay,
# and before the tree against the ideal clock. A virtual port clock would take
# one latency for both corners and pad every input for hold. The minimum delays
# time hold against the fastest path outside and the maximum delays setup
# against the slowest, so they stay separate.
set port_clock [list -clock clk -reference_pin $reference_pin]

# Constrain inputs
if {[llength $data_inputs] > 0} {
  set_input_delay -max $input_max {*}$port_clock $data_inputs
  set_input_delay -min $input_min {*}$port_clock $data_inputs
}
set_input_delay -max $input_max {*}$port_clock $reset_ports
set_input_delay -min $input_min {*}$port_clock $reset_ports

# Constrain outputs
set_output_delay -max $output_max {*}$port_clock [all_outputs]
set_output_delay -min $output_min {*}$port_clock [all_outputs]

# Model the ports' surroundings
set_load 2.0 [all_outputs]

# Leave rst_ni untimed here. At the top and in the synchronizer it is the
# asynchronous chip reset, which asserts every reset at once and is released
# through the two-flop synchronizer, so no path from it has an edge to meet. Its
# one combinational path holds apb_pready_o low during reset. In the other units
# rst_ni is the synchronized reset, released on the clock edge but not buffered
# before placement. The layout takes this exception back for them after the
# floorplan and times their recovery and removal from placement on.
set_false_path -from $reset_ports

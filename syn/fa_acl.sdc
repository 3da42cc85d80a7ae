# Futtsu-ACL timing constraints

# Times in ps and loads in fF, the units of the ASAP7 cell libraries
set clock_period   1739.0
set input_max      520.0
set input_min      40.0
set output_max     520.0
set output_min     -15.0
set setup_margin   40.0
set hold_margin    10.0

# Define the 575 MHz clock
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty -setup $setup_margin [get_clocks clk]
set_clock_uncertainty -hold $hold_margin [get_clocks clk]

# Time the ports against a virtual copy of the clock, which has no insertion
# delay, so the budgets outside the block are not stretched by the clock tree
create_clock -name port_clk -period $clock_period
set_clock_uncertainty -setup $setup_margin [get_clocks port_clk]
set_clock_uncertainty -hold $hold_margin [get_clocks port_clk]

# Collect the data ports of whichever top is read
set reset_ports [get_ports rst_ni]
set data_inputs {}
foreach port [all_inputs] {
  set name [get_name $port]
  if {$name ne "clk_i" && $name ne "rst_ni"} {
    lappend data_inputs $port
  }
}

# Constrain inputs
set_input_delay -max $input_max -clock port_clk $data_inputs
set_input_delay -min $input_min -clock port_clk $data_inputs
set_input_delay -max $input_max -clock port_clk $reset_ports
set_input_delay -min $input_min -clock port_clk $reset_ports

# Constrain outputs
set_output_delay -max $output_max -clock port_clk [all_outputs]
set_output_delay -min $output_min -clock port_clk [all_outputs]

# Model the ports' surroundings
set_load 2.0 [all_outputs]

# rst_ni is asynchronous to clk_i. It asserts every reset at once and is
# released through the two-flop synchronizer, so no path from it has an edge
# to meet. Its one combinational path holds apb_pready_o low during reset.
set_false_path -from $reset_ports

# Uppsala-DTE timing constraints

# Set clock and port budget (ps)
set clk_period 2560
set input_max [expr {0.30 * $clk_period}]
set input_min [expr {0.05 * $clk_period}]
set output_max [expr {0.30 * $clk_period}]
set output_min [expr {0.05 * $clk_period}]

# Find clock and reset ports, named clk and rst_n at the top and clk_i and rst_ni on a unit
set clock_port [get_ports -quiet clk]
set reset_port [get_ports -quiet rst_n]
if {[llength $clock_port] == 0} {
  set clock_port [get_ports clk_i]
  set reset_port [get_ports rst_ni]
}

# Create clock
create_clock -name clk -period $clk_period $clock_port

# Constrain inputs, the reset included
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs

# Constrain outputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# The reset is asserted asynchronously and released in step with clk, because
# its release is synchronized upstream. In the layout flow (UD_RESET_TREE set
# by config.mk) the release is timed like any input, by the recovery and removal
# checks of every flop, through the reset tree that repair_design builds after
# placement. Synthesis runs have no reset tree, so there the path is cut.
if {![info exists ::env(UD_RESET_TREE)] || !$::env(UD_RESET_TREE)} {
  set_false_path -from $reset_port
}

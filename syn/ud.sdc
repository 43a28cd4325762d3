# Uppsala-DTE timing constraints

# Set clock and port budget (ps)
set clk_period 2560
set input_max [expr {0.30 * $clk_period}]
set input_min [expr {0.05 * $clk_period}]
set output_max [expr {0.30 * $clk_period}]

# Every unit is hold-fixed on the assumption that its inputs hold until input_min
# after the edge, so every output must hold that long too. A negative minimum
# output delay makes the hold check at an output require exactly that.
# The top's outputs take the same budget, which is what the top assumes of the
# outside at its inputs. They are ports of ud_egress and ud_regs with no cell of
# the top between, so the layouts of those units meet it, and sta.tcl fails a
# linked top whose own cells drive an output.
set output_min [expr {-$input_min}]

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

# An input that a flop of the sending unit drives with no logic between takes
# that flop's clock-to-output and a wire allowance as its maximum input delay,
# because nothing but the wire can be added to it in the whole top. Inverters and
# buffers count as part of the flop, since the reset flops of the library have
# only an inverted output. The clock-to-output covers the flop driving every load
# of the pin unbuffered, as the linked top times it. The whole-top run fails
# unless every such pin is driven by exactly one flop of the sending unit in this
# way, or by a constant, and arrives within the clock-to-output. The minimum
# delay is left as it is.
set registered_clk_to_output 400
set registered_wire 100
set registered_max [expr {$registered_clk_to_output + $registered_wire}]

# Receiving unit, its inputs, sending unit and the RTL flops that drive them
set registered_links {
  {ud_sched {ing_i} ud_ingress {ing_q lane_valid_q frame_valid_q}}
  {ud_sched {tenant_cfg_i} ud_regs
    {enable_q fault_q part_q model_valid_q model_slot_q weight_q out_weight_q
     bucket_rate_q bucket_depth_q}}
  {ud_sched {desc_i} ud_regs {desc_q}}
}

set registered_inputs {}
foreach link $registered_links {
  lassign $link unit inputs
  if {$unit eq [current_design]} {
    foreach input $inputs {
      lappend registered_inputs {*}[get_ports $input]
    }
  }
}
if {[llength $registered_inputs] > 0} {
  set_input_delay -clock clk -max $registered_max $registered_inputs
}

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

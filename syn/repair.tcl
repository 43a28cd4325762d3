# Uppsala-DTE electrical repair before placement
set top $::env(TOP)
set out $::env(OUT)
set platform $::env(FLOW_HOME)/platforms/asap7

# Read the cells and macros at the slow corner
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro {fakeram_32x46 fakeram_512x8 fakeregfile_32x46} {
  read_lef $platform/lef/$macro.lef
}
foreach lib [concat $::env(WC_LIBS) $::env(MACRO_LIBS)] {
  read_liberty $lib
}

# Read the netlist and those of its children, and link them flat
read_verilog $out/netlist.v
foreach netlist $::env(LINK_NETLISTS) {
  read_verilog $netlist
}
link_design $top
puts "repair: linked [sta::network_leaf_instance_count] cells"
source $platform/setRC.tcl
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Resize and buffer against the Liberty slew, capacitance and fanout limits.
# Only the clock is read, because this repair needs no arrival times, and the
# input delays of a wide unit make the search slow (see sta.tcl).
set clock_port [get_ports -quiet clk]
if {[llength $clock_port] == 0} {
  set clock_port [get_ports clk_i]
}
create_clock -name clk -period 2560 $clock_port
puts "repair: electrical repair, wires count as zero length before placement"
repair_design

# Resize and buffer setup paths on request
if {[info exists ::env(REPAIR_TIMING)] && $::env(REPAIR_TIMING)} {
  puts "repair: setup repair against the full constraints"
  read_sdc $::env(SYN_DIR)/ud.sdc
  repair_timing -setup -skip_pin_swap
}

write_verilog $out/netlist_repaired.v
puts "repair: wrote $out/netlist_repaired.v"

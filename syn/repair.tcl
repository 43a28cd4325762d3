# Uppsala-DTE timing after electrical repair, before placement
set top $::env(TOP)
set out $::env(OUT)
set platform $::env(FLOW_HOME)/platforms/asap7

# Read the cells, macros and corners
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro {fakeram_32x46 fakeram_512x8 fakeregfile_32x46} {
  read_lef $platform/lef/$macro.lef
}
define_corners wc bc
foreach lib [concat $::env(WC_LIBS) $::env(MACRO_LIBS)] {
  read_liberty -corner wc $lib
}
foreach lib [concat $::env(BC_LIBS) $::env(MACRO_LIBS)] {
  read_liberty -corner bc $lib
}

# Read netlist and constraints
read_verilog $out/netlist.v
link_design $top
read_sdc $::env(SYN_DIR)/ud.sdc
source $platform/setRC.tcl

# Buffer high fanout and slew; wires count as zero length before placement
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
repair_design

# Resize and buffer setup paths on request
if {[info exists ::env(REPAIR_TIMING)] && $::env(REPAIR_TIMING)} {
  repair_timing -setup -skip_pin_swap
}

# Report setup at the slow corner
puts "repair: setup at the slow corner"
report_checks -path_delay max -scenes wc -group_path_count 1 -fields {fanout} -digits 1
puts "repair: worst setup slack (wc)"
report_checks -path_delay max -scenes wc -format slack_only -digits 1
report_tns -max -digits 1
puts "repair: worst setup endpoints"
report_checks -path_delay max -scenes wc -group_path_count 30 -endpoint_path_count 1 \
  -unique_paths_to_endpoint -format end -digits 1

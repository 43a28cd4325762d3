# Uppsala-DTE static timing of the synthesized netlist
set top $::env(TOP)
set out $::env(OUT)

# Read both corners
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

# Report setup at the slow corner
puts "sta: setup at the slow corner"
report_checks -path_delay max -scenes wc -group_path_count 1 -fields {fanout} -digits 1
puts "sta: worst setup slack (wc)"
report_checks -path_delay max -scenes wc -format slack_only -digits 1
report_tns -max -digits 1

# Report hold at the fast corner
puts "sta: hold at the fast corner"
report_checks -path_delay min -scenes bc -group_path_count 1 -digits 1
puts "sta: worst hold slack (bc)"
report_checks -path_delay min -scenes bc -format slack_only -digits 1

# Report the worst endpoints
puts "sta: worst setup endpoints"
report_checks -path_delay max -scenes wc -group_path_count 20 -endpoint_path_count 1 \
  -unique_paths_to_endpoint -format end -digits 1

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
read_verilog $::env(NETLIST)
link_design $top
source $::env(SYN_DIR)/ud.sdc

# Split the input ports into groups of at most 1,000. OpenSTA makes one tag per
# input delay and its search slows down with the square of their number, so a
# unit with thousands of input ports (ud_cmp_bank has 20,780) does not finish.
# The ports are therefore timed one group at a time. Every input path is timed
# with its full delay in exactly one group, and register and output paths in
# every group, so the worst slack over the groups is the worst slack of the design.
set group_size 1000
set grouped [all_inputs -no_clocks]
unset_input_delay -clock clk $grouped
set groups {}
for {set first 0} {$first < [llength $grouped]} {incr first $group_size} {
  lappend groups [lrange $grouped $first [expr {$first + $group_size - 1}]]
}
puts "sta: [llength $grouped] input ports in [llength $groups] groups"

proc apply_group {ports} {
  global input_max input_min
  set_input_delay -clock clk -max $input_max $ports
  set_input_delay -clock clk -min $input_min $ports
}

# Find the worst group for setup and for hold
set worst_setup 1e30
set worst_hold 1e30
set setup_group 0
set hold_group 0
for {set index 0} {$index < [llength $groups]} {incr index} {
  set ports [lindex $groups $index]
  apply_group $ports
  set setup [worst_slack -max -scene wc]
  set hold [worst_slack -min -scene bc]
  puts [format "sta: group %d of %d, setup slack %.1f ps (wc), hold slack %.1f ps (bc)" \
    [expr {$index + 1}] [llength $groups] $setup $hold]
  if {$setup < $worst_setup} {
    set worst_setup $setup
    set setup_group $index
  }
  if {$hold < $worst_hold} {
    set worst_hold $hold
    set hold_group $index
  }
  unset_input_delay -clock clk $ports
}

# Report setup at the slow corner
apply_group [lindex $groups $setup_group]
puts "sta: setup at the slow corner"
report_checks -path_delay max -scenes wc -group_path_count 1 -fields {fanout} -digits 1
puts "sta: worst setup endpoints"
report_checks -path_delay max -scenes wc -group_path_count 20 -endpoint_path_count 1 \
  -unique_paths_to_endpoint -format end -digits 1
unset_input_delay -clock clk [lindex $groups $setup_group]

# Report hold at the fast corner
apply_group [lindex $groups $hold_group]
puts "sta: hold at the fast corner"
report_checks -path_delay min -scenes bc -group_path_count 1 -digits 1

# Summarize over the groups
puts "sta: worst setup slack (wc)"
puts [format "clk %.1f" $worst_setup]
puts "sta: worst hold slack (bc)"
puts [format "clk %.1f" $worst_hold]

# Uppsala-DTE static timing of the synthesized netlist
set top $::env(TOP)
set out $::env(OUT)

# Read the corners, both unless CORNERS names one
set corners [expr {[info exists ::env(CORNERS)] ? $::env(CORNERS) : "wc bc"}]
define_corners {*}$corners
foreach corner $corners {
  set libs [expr {$corner eq "wc" ? $::env(WC_LIBS) : $::env(BC_LIBS)}]
  foreach lib [concat $libs $::env(MACRO_LIBS)] {
    read_liberty -corner $corner $lib
  }
}

# Read the netlists and constraints
foreach netlist $::env(NETLISTS) {
  read_verilog $netlist
}
link_design $top
puts "sta: cells [sta::network_leaf_instance_count]"
source $::env(SYN_DIR)/ud.sdc

# Move the loads of every data input onto one new port, so that OpenSTA sees a
# single input delay. It makes one tag per input delay and its search slows down
# with the square of their number (ud_cmp_bank has 20,780 inputs). Inputs are
# ideal drivers without wire load, so every load keeps its arrival and slew. This
# holds only while the constraints set no driving cell or input transition.
set file [open $::env(SYN_DIR)/ud.sdc]
if {[regexp {set_driving_cell|set_drive|set_input_transition} [read $file]]} {
  error "sta: ud.sdc drives the inputs, which the merged input port would drop"
}
close $file
set merged [lsearch -all -inline -not -exact [all_inputs -no_clocks] $reset_port]
unset_input_delay -clock clk $merged
make_port data_inputs input
make_net data_inputs
connect_pin data_inputs [get_ports data_inputs]
set merged_nets {}
set load_port {}
foreach port $merged {
  set net [get_nets -quiet [get_full_name $port]]
  if {$net eq ""} {
    continue
  }
  dict set merged_nets $net 1
  foreach load [get_pins -quiet -of_objects $net] {
    dict set load_port [get_full_name $load] [get_full_name $port]
    disconnect_pin $net $load
    connect_pin data_inputs $load
  }
}
set_input_delay -clock clk -max $input_max [get_ports data_inputs]
set_input_delay -clock clk -min $input_min [get_ports data_inputs]
puts "sta: [llength $merged] data inputs on one port, [dict size $load_port] loads moved"

# Stop where an output port shares a net with an input, because that path would be lost
foreach port [all_outputs] {
  set net [get_nets -quiet [get_full_name $port]]
  if {$net ne "" && [dict exists $merged_nets $net]} {
    error "sta: output [get_full_name $port] is wired to an input"
  }
}

# Name the input port that starts the worst path of a check
proc report_input {min_max scene} {
  set path_end [lindex [find_timing_paths -path_delay $min_max -scenes $scene -group_path_count 1] 0]
  if {$path_end eq ""} {
    return
  }
  foreach pin [[$path_end path] pins] {
    set name [get_full_name $pin]
    if {[dict exists $::load_port $name]} {
      puts "sta: the worst $min_max path starts at input [dict get $::load_port $name]"
      return
    }
  }
}

# Count the failing endpoints in every unit of a linked top, and name the worst
# path into each. Listing paths into each unit instead runs out of memory.
proc report_units {min_max scene} {
  if {[llength [get_cells -quiet -filter "is_hierarchical == 1" *]] == 0} {
    return
  }
  set worst {}
  set count {}
  foreach path_end [find_timing_paths -path_delay $min_max -scenes $scene -slack_max 0 \
    -group_path_count 100000 -endpoint_path_count 1 -unique_paths_to_endpoint] {
    set pins [[$path_end path] pins]
    set unit [lindex [split [get_full_name [lindex $pins 0]] /] 0]
    dict incr count $unit
    if {![dict exists $worst $unit]} {
      set start [get_full_name [lindex $pins end-1]]
      if {[dict exists $::load_port $start]} {
        set start "input [dict get $::load_port $start]"
      }
      dict set worst $unit "worst slack [sta::format_time [$path_end slack] 1] ps, from $start"
    }
  }
  puts "sta: [dict size $worst] units or ports with failing $min_max endpoints"
  dict for {unit text} $worst {
    puts "sta: failing $min_max endpoints in $unit: [dict get $count $unit], $text"
  }
}

# Report setup at the slow corner
if {"wc" in $corners} {
  set worst_setup [worst_slack -max -scene wc]
  puts "sta: setup at the slow corner"
  report_input max wc
  report_units max wc
  report_checks -path_delay max -scenes wc -group_path_count 1 -fields {fanout} -digits 1
  puts "sta: worst setup endpoints"
  report_checks -path_delay max -scenes wc -group_path_count 20 -endpoint_path_count 1 \
    -unique_paths_to_endpoint -format end -digits 1
  puts "sta: worst setup slack (wc)"
  puts [format "clk %.1f" $worst_setup]
}

# Report hold at the fast corner
if {"bc" in $corners} {
  set worst_hold [worst_slack -min -scene bc]
  puts "sta: hold at the fast corner"
  report_input min bc
  report_units min bc
  report_checks -path_delay min -scenes bc -group_path_count 1 -digits 1
  puts "sta: worst hold slack (bc)"
  puts [format "clk %.1f" $worst_hold]
}

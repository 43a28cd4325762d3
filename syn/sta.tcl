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

# Move the loads of every data input onto one new port per input delay, the
# registered inputs on their own. OpenSTA makes one tag per input delay and its
# search slows down with the square of their number (ud_cmp_bank has 20,780
# inputs). Inputs are
# ideal drivers without wire load, so every load keeps its arrival and slew. This
# holds only while the constraints set no driving cell or input transition.
set file [open $::env(SYN_DIR)/ud.sdc]
if {[regexp {set_driving_cell|set_drive|set_input_transition} [read $file]]} {
  error "sta: ud.sdc drives the inputs, which the merged input port would drop"
}
close $file
set merged [lsearch -all -inline -not -exact [all_inputs -no_clocks] $reset_port]
unset_input_delay -clock clk $merged
set registered_names {}
foreach port $registered_inputs {
  dict set registered_names [get_full_name $port] 1
}
set merged_nets {}
set load_port {}
foreach group {data_inputs registered_inputs} {
  make_port $group input
  make_net $group
  connect_pin $group [get_ports $group]
}
foreach port $merged {
  set net [get_nets -quiet [get_full_name $port]]
  if {$net eq ""} {
    continue
  }
  set group data_inputs
  if {[dict exists $registered_names [get_full_name $port]]} {
    set group registered_inputs
  }
  dict set merged_nets $net 1
  foreach load [get_pins -quiet -of_objects $net] {
    dict set load_port [get_full_name $load] [get_full_name $port]
    disconnect_pin $net $load
    connect_pin $group $load
  }
}
set_input_delay -clock clk -max $input_max [get_ports data_inputs]
set_input_delay -clock clk -min $input_min [get_ports data_inputs]
set_input_delay -clock clk -max $registered_max [get_ports registered_inputs]
set_input_delay -clock clk -min $input_min [get_ports registered_inputs]
puts "sta: [llength $merged] data inputs on two ports, [llength $registered_inputs] of them registered,\
  [dict size $load_port] loads moved"

# Stop where an output port shares a net with an input, because that path would be lost
foreach port [all_outputs] {
  set net [get_nets -quiet [get_full_name $port]]
  if {$net ne "" && [dict exists $merged_nets $net]} {
    error "sta: output [get_full_name $port] is wired to an input"
  }
}

# Name the input port that starts a worst path
proc report_input {min_max path_end} {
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
    if {$min_max eq "min" && [$path_end is_output_delay]} {
      continue
    }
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

# Follow a pin back to the leaf that drives it, through inverters and buffers,
# and name it as a flop, a constant or logic
proc trace_driver {pin} {
  set drivers [sta::net_driver_pins [get_nets -of_objects $pin]]
  for {set step 0} {$step < 8} {incr step} {
    if {[llength $drivers] != 1} {
      return [list logic "[llength $drivers] drivers"]
    }
    set driver [lindex $drivers 0]
    set cell [$driver instance]
    set lib_cell [get_lib_cells -of_objects $cell]
    set inputs [get_pins -of_objects $cell -filter "direction == input"]
    if {[llength $inputs] == 0 && [regexp {^TIE} [get_name $lib_cell]]} {
      return [list constant [get_full_name $cell]]
    }
    foreach input $inputs {
      if {[get_property $input is_register_clock]} {
        return [list flop [get_full_name $cell]]
      }
    }
    if {[llength $inputs] != 1 || !([get_property $lib_cell is_buffer]
      || [get_property $lib_cell is_inverter])} {
      return [list logic [get_full_name $cell]]
    }
    set drivers [sta::net_driver_pins [get_nets -of_objects [lindex $inputs 0]]]
  }
  return [list logic "a chain of more than 8 inverters and buffers"]
}

# In a linked top, check every input given the registered budget against the
# rule in ud.sdc, and fail the run on any pin that breaks it
proc check_registered_inputs {} {
  if {[llength [get_cells -quiet -filter "is_hierarchical == 1" *]] == 0} {
    return
  }
  set failed 0
  foreach link $::registered_links {
    lassign $link unit inputs sender
    set receivers [get_cells -quiet -hierarchical -filter "ref_name == $unit"]
    set senders [get_cells -quiet -hierarchical -filter "ref_name == $sender"]
    if {[llength $receivers] == 0 || [llength $senders] != 1} {
      puts "sta: registered inputs of $unit from $sender:\
        [llength $receivers] and [llength $senders] instances found, FAILED"
      set failed 1
      continue
    }
    set prefix "[get_full_name $senders]/"
    foreach receiver $receivers {
      set count [dict create flop 0 constant 0 logic 0]
      set worst 0.0
      set latest ""
      foreach pin [get_pins -of_objects $receiver -filter "direction == input"] {
        regsub {\[[0-9]+\]$} [get_property $pin lib_pin_name] "" base
        if {$base ni $inputs} {
          continue
        }
        lassign [trace_driver $pin] kind cell
        if {$kind ne "logic" && [string first $prefix $cell] != 0} {
          set kind logic
        }
        if {$kind eq "flop"} {
          set driver [lindex [sta::net_driver_pins [get_nets -of_objects $pin]] 0]
          foreach edge {rise fall} {
            set arrival [get_property $driver arrival_max_$edge]
            if {[string is double -strict $arrival] && $arrival > $worst} {
              set worst $arrival
              set latest [get_full_name $pin]
            }
          }
        }
        if {$kind eq "logic" && [dict get $count logic] < 10} {
          puts "sta: registered input [get_full_name $pin] is driven by logic ($cell)"
        }
        dict incr count $kind
      }
      set late [expr {$worst > $::registered_clk_to_output}]
      set verdict [expr {([dict get $count logic] == 0 && !$late) ? "passed" : "FAILED"}]
      puts "sta: registered inputs of [get_full_name $receiver] from $sender:\
        [dict get $count flop] flops, [dict get $count constant] constants,\
        [dict get $count logic] logic, latest $latest at [format %.1f $worst] ps\
        against $::registered_clk_to_output ps, $verdict"
      if {$verdict ne "passed"} {
        set failed 1
      }
    }
  }
  puts "sta: registered inputs [expr {$failed ? "FAILED" : "passed"}]"
}

# In a linked top, fail on an output driven by the top's own cells, because only
# the outputs of a unit are held by its layout
proc check_top_outputs {} {
  if {[llength [get_cells -quiet -filter "is_hierarchical == 1" *]] == 0} {
    return
  }
  set own 0
  foreach port [all_outputs] {
    set net [get_nets -quiet [get_full_name $port]]
    foreach driver [expr {$net eq "" ? {} : [sta::net_driver_pins $net]}] {
      if {[string first / [get_full_name [$driver instance]]] < 0} {
        puts "sta: output [get_full_name $port] is driven by [get_full_name $driver] of the top"
        incr own
      }
    }
  }
  puts "sta: outputs driven from units [expr {$own ? "FAILED" : "passed"}]"
}

# Report setup at the slow corner
if {"wc" in $corners} {
  set worst_setup [worst_slack -max -scene wc]
  puts "sta: setup at the slow corner"
  report_input max [lindex [find_timing_paths -path_delay max -scenes wc -group_path_count 1] 0]
  report_units max wc
  report_checks -path_delay max -scenes wc -group_path_count 1 -fields {fanout} -digits 1
  puts "sta: worst setup endpoints"
  report_checks -path_delay max -scenes wc -group_path_count 20 -endpoint_path_count 1 \
    -unique_paths_to_endpoint -format end -digits 1
  puts "sta: worst setup slack (wc)"
  puts [format "clk %.1f" $worst_setup]
  check_registered_inputs
}

# Report hold at the fast corner for paths to flops and macros, and apart from
# them for paths to outputs. Only the first fails the run, because the layout
# flow repairs output hold after clock tree synthesis and make pnr checks it.
if {"bc" in $corners} {
  group_path -name outputs -to [all_outputs]
  set worst_hold [dict create flops "" outputs ""]
  set flop_path ""
  foreach path_end [find_timing_paths -path_delay min -scenes bc -group_path_count 1] {
    set kind [expr {[$path_end is_output_delay] ? "outputs" : "flops"}]
    set slack [$path_end slack]
    if {[dict get $worst_hold $kind] eq "" || $slack < [dict get $worst_hold $kind]} {
      dict set worst_hold $kind $slack
      if {$kind eq "flops"} {
        set flop_path $path_end
      }
    }
  }
  puts "sta: hold at the fast corner"
  report_input min $flop_path
  report_units min bc
  check_top_outputs
  report_checks -path_delay min -scenes bc -group_path_count 1 -digits 1
  dict for {kind slack} $worst_hold {
    if {$kind eq "flops"} {
      puts "sta: worst hold slack (bc)"
    } else {
      puts "sta: worst hold slack at outputs (bc), minimum output delay\
        [format %.1f $output_min] ps, not failing this run"
    }
    puts "clk [expr {$slack eq "" ? "none" : [sta::format_time $slack 1]}]"
  }
}

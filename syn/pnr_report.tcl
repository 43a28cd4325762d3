# Uppsala-DTE layout figures for the report check

set path $::env(REPORTS_DIR)/ud_pnr.rpt
set report [open $path w]
puts "ud_pnr: writing $path"

# Report slack and TNS at each corner
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup -max hold -min} {
    set slack [sta::worst_slack $min_max -scene $corner]
    set tns [sta::total_negative_slack $min_max -scene $corner]
    puts $report [format "%s %s worst slack %.1f ps tns %.1f ps" $corner $check $slack $tns]
  }
}

# Count unrouted nets, signal nets with two or more pins and no wire
set block [ord::get_db_block]
set unrouted 0
set routed 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
puts $report "nets routed $routed unrouted $unrouted"

# Sum cells and macros, leaving out fill and tap cells
set dbu [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_WELLTAP CORE_SPACER ENDCAP}} {
    continue
  }
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts $report [format "cells %d area %.1f um2" $cells $cell_area]
puts $report [format "macros %d area %.1f um2" $macros $macro_area]
puts $report [format "core area %.1f um2 utilization %.1f %%" $core_area \
  [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]
close $report

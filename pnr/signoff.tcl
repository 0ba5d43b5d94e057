# figures of the routed design, one per line, for pnr/check_reports.py
set block [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]
set report [open $::env(REPORTS_DIR)/signoff.rpt w]

# slack by corner, in ps
foreach corner $::env(CORNERS) {
  foreach {check side} {setup -max hold -min} {
    puts $report [format "slack %s %s worst %.1f total %.1f" $corner $check \
      [worst_slack -corner $corner $side] [total_negative_slack -corner $corner $side]]
  }
}
puts $report "violations setup [sta::endpoint_violation_count max]"
puts $report "violations hold [sta::endpoint_violation_count min]"
puts $report "violations max_slew [sta::max_slew_violation_count]"
puts $report "violations max_capacitance [sta::max_capacitance_violation_count]"
puts $report "violations max_fanout [sta::max_fanout_violation_count]"

# cells and area; fill and tap cells are counted apart
set cells 0
set macros 0
set physical 0
set cell_area 0.0
set macro_area 0.0
set physical_masters [find_physical_only_masters]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $micron / $micron}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {[lsearch -exact $physical_masters [$master getName]] >= 0} {
    incr physical
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $micron / $micron}]
set die [$block getDieArea]
puts $report "cells $cells"
puts $report "macros $macros"
puts $report "physical_cells $physical"
puts $report [format "area cells %.1f macros %.1f core %.1f die %.1f x %.1f" $cell_area $macro_area \
  $core_area [expr {double([$die dx]) / $micron}] [expr {double([$die dy]) / $micron}]]
puts $report [format "utilization %.1f" [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]

# every signal net with two or more pins has wires
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "nets $nets unrouted $unrouted"
close $report

set report_file $::env(REPORTS_DIR)/6_signoff.rpt
set channel [open $report_file w]

# worst slack at each corner
foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -max -corner $corner]
  set hold [sta::worst_slack -min -corner $corner]
  puts $channel [format "corner %s setup_ps %.1f hold_ps %.1f" $corner $setup $hold]
}

# signal nets of two pins or more that have no wire
set block [ord::get_db_block]
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $channel "nets $nets unrouted $unrouted"

# cells, physical-only cells left out
set cells 0
set area 0.0
set physical {}
foreach name [find_physical_only_masters] {
  dict set physical $name 1
}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[dict exists $physical [$master getName]]} {
    continue
  }
  incr cells
  set area [expr {$area + [ord::dbu_to_microns [$master getWidth]] * [ord::dbu_to_microns [$master getHeight]]}]
}
puts $channel [format "cells %d area_um2 %.1f" $cells $area]
close $channel

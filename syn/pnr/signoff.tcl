# Sign-off figures of the routed unit, one line each

set signoff_file $::env(REPORTS_DIR)/6_signoff.rpt
set channel [open $signoff_file w]

set block [ord::get_db_block]
set core_area [ord::get_db_core]
set cells 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP" || [$master isEndCap]} {
    continue
  }
  incr cells
  set cell_area [expr {$cell_area + [ord::dbu_to_microns [$master getWidth]] * [ord::dbu_to_microns [$master getHeight]]}]
}
set core_um2 [expr {[ord::dbu_to_microns [$core_area dx]] * [ord::dbu_to_microns [$core_area dy]]}]
puts $channel [format "cells %d" $cells]
puts $channel [format "area %.1f" $cell_area]
puts $channel [format "utilization %.1f" [expr {100.0 * $cell_area / $core_um2}]]

# Worst slack per corner
foreach corner $::env(CORNERS) {
  puts $channel [format "setup %s %.1f" $corner [sta::worst_slack -max -corner $corner]]
  puts $channel [format "hold %s %.1f" $corner [sta::worst_slack -min -corner $corner]]
}

# Signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $channel "unrouted $unrouted"
close $channel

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
# Setup and hold are the worst of every check, and recovery and removal the
# worst at the asynchronous pins alone. A check with no timed path is written
# as none, which the report reads as a missing figure.
puts $channel "recovery_removal_checks $::sta_recovery_removal_checks_enabled"

proc slack_text {slack} {
  if {$slack eq "" || $slack >= 1e29} {
    return none
  }
  return [format %.1f $slack]
}

proc async_slack {delay corner} {
  set ends [find_timing_paths -path_group asynchronous -path_delay $delay \
    -corner $corner -group_path_count 1 -sort_by_slack]
  if {[llength $ends] == 0} {
    return ""
  }
  return [get_property [lindex $ends 0] slack]
}

foreach corner $::env(CORNERS) {
  puts $channel "setup $corner [slack_text [sta::worst_slack -max -corner $corner]]"
  puts $channel "hold $corner [slack_text [sta::worst_slack -min -corner $corner]]"
  puts $channel "recovery $corner [slack_text [async_slack max $corner]]"
  puts $channel "removal $corner [slack_text [async_slack min $corner]]"
}

# Worst paths at the asynchronous pins
set async_file $::env(REPORTS_DIR)/6_async.rpt
close [open $async_file w]
foreach corner $::env(CORNERS) {
  report_checks -path_group asynchronous -path_delay min_max -corner $corner \
    -group_path_count 5 -format end >> $async_file
  report_checks -path_group asynchronous -path_delay min -corner $corner \
    >> $async_file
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

# Slow-corner synthesis and the summary of make synth

if {[llength $argv] < 5} {
  puts stderr "usage: gatesyn tools/synth.tcl TOP FILELISTS SDC BUILD_DIR LIB_DIR \[THREADS \[EFFORT\]\]"
  exit 2
}
lassign $argv top file_lists sdc_file build_dir lib_dir threads effort
if {$threads eq ""} {
  set threads 4
}
if {$effort eq ""} {
  set effort medium
}
file mkdir $build_dir

# File lists
# Paths in a list count from the folder of that list, as with -F.
set sources {}
set include_dirs {}

proc read_file_list {path} {
  global sources include_dirs
  set base [file dirname $path]
  set channel [open $path r]
  set text [read $channel]
  close $channel
  set words {}
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    lappend words {*}$line
  }
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {$word eq "-F" || $word eq "-f"} {
      incr i
      set nested [lindex $words $i]
      if {$word eq "-F"} {
        set nested [file join $base $nested]
      }
      read_file_list $nested
    } elseif {[string match "+incdir+*" $word]} {
      foreach dir [split [string range $word 8 end] "+"] {
        if {$dir ne ""} {
          lappend include_dirs [file normalize [file join $base $dir]]
        }
      }
    } elseif {[string match "-*" $word] || [string match "+*" $word]} {
      puts stderr "synth: option $word in $path is not understood"
      exit 2
    } else {
      lappend sources [file normalize [file join $base $word]]
    }
  }
}

# FILELISTS is one word with one or more lists, as for a unit alone
foreach list $file_lists {
  read_file_list $list
}
set sources [lsort -unique $sources]
set include_dirs [lsort -unique $include_dirs]

# Blocks kept apart for the per-block figures
# These are the modules that the top instantiates by name.
set top_text ""
foreach source $sources {
  set channel [open $source r]
  set text [read $channel]
  close $channel
  if {[regexp "\\mmodule\\s+${top}\\M" $text]} {
    set top_text $text
  }
}
if {$top_text eq ""} {
  puts stderr "synth: no source declares module $top"
  exit 2
}
set blocks {}
foreach {match name} [regexp -all -inline {\m(mbt_\w+)\s*(?:#\s*\([^;]*?\)\s*)?u_\w+\s*\(} $top_text] {
  if {$name ni $blocks} {
    lappend blocks $name
  }
}

# Libraries
# The standard cells come first because the first library sets the time unit
# (ps). The RAM macros are characterised in ns and are read last.
set cell_libraries {}
foreach group {AO INVBUF OA SEQ SIMPLE} {
  set found [glob -nocomplain -directory $lib_dir "asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*"]
  if {[llength $found] != 1} {
    puts stderr "synth: expected one $group library at the slow corner, found [llength $found]"
    exit 2
  }
  lappend cell_libraries [lindex $found 0]
}
set macro_libraries [lsort [glob -nocomplain -directory $lib_dir fakeram*.lib fakeregfile*.lib]]
if {[llength $macro_libraries] == 0} {
  puts stderr "synth: no RAM macro libraries in the library folder"
  exit 2
}
read_liberty {*}$cell_libraries
read_liberty {*}$macro_libraries

# Cells the layout flow does not place
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

set_thread_count $threads

# Design
set read_options [list -top $top -define MBT_RAM_MACROS]
foreach dir $include_dirs {
  lappend read_options -include $dir
}
read_rtl {*}$read_options {*}$sources

# Arrays over 4,096 bits must be macros by now, so a larger one is an error.
# Registers store the source value, never its complement, so that the
# equivalence check can pair them.
set_memory_limit 4096
set_design_rules -same_polarity -no_loops
# SYN_KEEP_PORTS keeps the blocks' ports as written, for the gate-level
# bench, which reads them by name
if {[llength $blocks] > 0} {
  if {[info exists ::env(SYN_KEEP_PORTS)] && $::env(SYN_KEEP_PORTS) ne ""} {
    set_keep_hierarchy -ports {*}$blocks
  } else {
    set_keep_hierarchy {*}$blocks
  }
}

# Constraints
# The reset tree is not buffered before placement, so the constraints time
# data pins only while this variable is set.
set time_data_pins_only 1
read_sdc $sdc_file

# The inner stages guide the equivalence check of a layout (SYN_STAGES)
set synthesize_options [list -effort $effort]
if {[info exists ::env(SYN_STAGES)] && $::env(SYN_STAGES) ne ""} {
  lappend synthesize_options -stages $::env(SYN_STAGES)
}
synthesize {*}$synthesize_options

# Reports
# Every figure of the summary is read back from a report or a query. One that
# cannot be read stops the run with exit code 2, so a missing section never
# reads as zero.
set prefix [file join $build_dir $top]
report_results > $prefix.results.rpt
report_estimate > $prefix.estimate.rpt
report_checks -path_count 10 > $prefix.paths.rpt
report_checks -path_count 100 -format end > $prefix.ends.rpt
report_checks -path_count 10 -from [all_registers -clock_pins] > $prefix.internal.rpt
# Enough register endpoints to list every one inside the 40 ps margin
report_checks -path_count 3000 -from [all_registers -clock_pins] -format end > $prefix.internal_ends.rpt
report_cell_usage > $prefix.cells.rpt
report_memories > $prefix.memories.rpt
write_netlist $prefix.v

proc missing {what} {
  puts stderr "synth: $what could not be read"
  exit 2
}

proc read_text {path} {
  if {![file exists $path]} {
    missing $path
  }
  set channel [open $path r]
  set text [read $channel]
  close $channel
  return $text
}

set summary {}
proc say {line} {
  global summary
  lappend summary $line
}
set failures {}

say "Synthesis of $top at the slow corner (ASAP7 RVT, SS)"
say ""

# Setup slack of the netlist
set results [read_text $prefix.results.rpt]
if {![regexp -line {^cells (\d+)$} $results -> total_cells]} {
  missing "the cell count of report_results"
}
if {![regexp -line {^registers (\d+)$} $results -> total_registers]} {
  missing "the register count of report_results"
}
if {![regexp -line {^area ([0-9.]+)$} $results -> total_area]} {
  missing "the area of report_results"
}
set worst [worst_slack]
set total_negative [total_negative_slack]
if {$worst >= 1e29} {
  missing "a timed path (nothing is timed)"
}
set period [get_property [get_clocks clk] period]

say "Timing (clk, [format %.0f $period] ps, ideal clock, wires by fan-out, before layout repair)"
say [format "  worst setup slack      %9.1f ps" $worst]
say [format "  total negative slack   %9.1f ps" $total_negative]
say ""
if {$worst < 0} {
  lappend failures "setup slack [format %.1f $worst] ps"
}

# Cells and area by block
# Cells of a kept block are named after its instance, as in u_decim/_123_.
set block_cells [dict create]
set block_area [dict create]
set summed_area 0.0
set all_cells [get_cells *]
foreach cell $all_cells {
  set name [get_full_name $cell]
  set slash [string first / $name]
  if {$slash > 0} {
    set block [string range $name 0 [expr {$slash - 1}]]
  } else {
    set block "(top level)"
  }
  set area [get_property $cell area]
  dict incr block_cells $block
  if {![dict exists $block_area $block]} {
    dict set block_area $block 0.0
  }
  dict set block_area $block [expr {[dict get $block_area $block] + $area}]
  set summed_area [expr {$summed_area + $area}]
}
if {[llength $all_cells] != $total_cells} {
  missing "the cell list (query [llength $all_cells], report $total_cells)"
}
if {abs($summed_area - $total_area) > 0.01 * $total_area} {
  missing "the cell areas (query $summed_area, report $total_area)"
}

say "Cells and area (um2)"
say [format "  %-28s %9s %11s" block cells area]
foreach block [lsort [dict keys $block_cells]] {
  say [format "  %-28s %9d %11.1f" $block [dict get $block_cells $block] [dict get $block_area $block]]
}
say [format "  %-28s %9d %11.1f" total $total_cells $total_area]
say [format "  %-28s %9d" registers $total_registers]
say ""

# Ten worst endpoints, of all paths and of paths between registers
# A unit synthesized alone has its inputs late by the port budget, so its
# port paths can hide the register paths, which the second list shows.
proc list_ends {title path} {
  set lines [regexp -all -inline -line {^Endpoint .*$} [read_text $path]]
  if {[llength $lines] == 0} {
    missing "the endpoints of [file tail $path]"
  }
  say $title
  foreach line [lrange $lines 0 9] {
    if {![regexp {^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)} $line -> end_pin slack start_pin]} {
      missing "the endpoint line '$line'"
    }
    say [format "  %8.1f  %s -> %s" $slack $start_pin $end_pin]
  }
  say ""
}

list_ends "Ten worst endpoints (paths in $top.paths.rpt)" $prefix.ends.rpt
list_ends "Ten worst endpoints between registers (paths in $top.internal.rpt)" $prefix.internal_ends.rpt

# Register endpoints inside the margin that the design keeps against
# run-to-run scatter
set margin_ps 40.0
set inside 0
foreach line [regexp -all -inline -line {^Endpoint .*$} [read_text $prefix.internal_ends.rpt]] {
  if {![regexp {, slack (-?[0-9.]+),} $line -> slack]} {
    missing "the endpoint line '$line'"
  }
  if {$slack < $margin_ps} {
    incr inside
  }
}
say [format "Register endpoints under %.0f ps of slack: %d" $margin_ps $inside]
say ""

# RAM macros
# An array over the memory limit that did not become a macro stops the run
# before this point, so what is left in flops is at most 4,096 bits each.
set macros [get_cells -filter "is_macro == true" *]
say "RAM macros: [llength $macros]"
foreach macro $macros {
  say "  [get_property $macro ref_name]  [get_full_name $macro]"
}
set memories [regexp -all -inline -line {^[^#].*$} [read_text $prefix.memories.rpt]]
say "Memories left in flops: [llength $memories]"
foreach line $memories {
  say "  $line"
}
say ""

# Latches
set edge_registers [llength [all_registers -edge_triggered -cells]]
set latches [all_registers -level_sensitive -cells]
if {$edge_registers == 0} {
  missing "the register list"
}
say "Latches: [llength $latches]"
foreach latch $latches {
  say "  [get_full_name $latch]"
}
if {[llength $latches] > 0} {
  lappend failures "[llength $latches] latches"
}
say ""

if {[llength $failures] == 0} {
  say "Result: met, no latch"
} else {
  say "Result: FAILED ([join $failures {, }])"
}

set channel [open $prefix.summary.rpt w]
puts $channel [join $summary "\n"]
close $channel
puts [join $summary "\n"]

if {[llength $failures] > 0} {
  exit 1
}

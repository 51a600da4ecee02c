# ============================================================================
# syn_hier_timing.tcl
# Slow-corner timing of the linked hierarchical netlist
# ============================================================================

# OpenSTA links the netlists as written, with each unit module defined once
# and instantiated wherever the top uses it, so the top is timed with the
# wiring between the units and without flattening.

foreach library $::env(SYN_LIBS) {
  read_liberty $library
}
foreach netlist $::env(SYN_NETLISTS) {
  read_verilog $netlist
}
link_design $::env(SYN_TOP)
read_sdc $::env(SYN_SDC)

set sta_recovery_removal_checks_enabled 0

# ----------------------------------------------------------------------------
# Counts
# ----------------------------------------------------------------------------

# A module that is missing from the netlists is linked as an empty black box,
# so every leaf must resolve to a liberty cell for the counts to hold.
set cell_count [dict create]
foreach cell [get_cells -hierarchical *] {
  if {![get_property $cell is_hierarchical]} {
    dict incr cell_count [get_property $cell ref_name]
  }
}

set leaf_cells  0
set macro_cells 0
set unlinked    0
set area        0.0
dict for {reference count} $cell_count {
  set library_cell [lindex [get_lib_cells -quiet */$reference] 0]
  if {$library_cell eq ""} {
    puts "unlinked_cell $reference $count"
    incr unlinked $count
    continue
  }
  incr leaf_cells $count
  if {[string match fake* $reference]} {
    incr macro_cells $count
  }
  set area [expr {$area + $count * [get_property $library_cell area]}]
}
puts "cells $leaf_cells"
puts "macros $macro_cells"
puts "area [format %.1f $area]"
puts "unlinked $unlinked"

# ----------------------------------------------------------------------------
# Setup
# ----------------------------------------------------------------------------

puts "worst_slack [sta::format_time [sta::worst_slack_cmd max] 2]"
puts "paths_begin"
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -format summary
puts "paths_end"

puts "details_begin"
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 \
  -format full
puts "details_end"

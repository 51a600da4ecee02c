# ============================================================================
# syn_hier_timing.tcl
# Slow-corner timing of a hierarchical top-level netlist
# ============================================================================

# OpenSTA links the netlist as written, with each unit module defined once
# and instantiated wherever the top uses it, so the top is timed with the
# wiring between the units and without flattening.

foreach library $::env(SYN_LIBS) {
  read_liberty $library
}
read_verilog $::env(SYN_NETLIST)
link_design $::env(SYN_TOP)
read_sdc $::env(SYN_SDC)

set sta_recovery_removal_checks_enabled 0

# ----------------------------------------------------------------------------
# Counts
# ----------------------------------------------------------------------------

set leaf_cells  0
set macro_cells 0
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  incr leaf_cells
  if {[string match fake* [get_property $cell ref_name]]} {
    incr macro_cells
  }
}
puts "cells $leaf_cells"
puts "macros $macro_cells"

# ----------------------------------------------------------------------------
# Setup
# ----------------------------------------------------------------------------

puts "worst_slack [sta::format_time [sta::worst_slack_cmd max] 2]"
puts "paths_begin"
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -format summary
puts "paths_end"

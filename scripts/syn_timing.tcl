# ============================================================================
# syn_timing.tcl
# OpenSTA slow-corner timing of the synthesized netlist
# ============================================================================

foreach library $::env(SYN_LIBS) {
  read_liberty $library
}
read_verilog $::env(SYN_NETLIST)
link_design $::env(SYN_TOP)
read_sdc $::env(SYN_SDC)

# Resets are not buffered before placement, so recovery and removal checks on
# asynchronous pins are left to the layout flow.
set sta_recovery_removal_checks_enabled 0

# ----------------------------------------------------------------------------
# Counts
# ----------------------------------------------------------------------------

set leaf_cells 0
foreach cell [get_cells -hierarchical *] {
  if {![get_property $cell is_hierarchical]} {
    incr leaf_cells
  }
}
set macro_cells [get_cells -hierarchical -filter "ref_name =~ fake*" *]
puts "cells $leaf_cells"
puts "macros [llength $macro_cells]"

# ----------------------------------------------------------------------------
# Setup
# ----------------------------------------------------------------------------

puts "worst_slack [sta::format_time [sta::worst_slack_cmd max] 2]"
puts "paths_begin"
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -format summary
puts "paths_end"

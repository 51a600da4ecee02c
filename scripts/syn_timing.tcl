# ============================================================================
# syn_timing.tcl
# Slow-corner timing of the synthesized netlist
# ============================================================================

foreach library $::env(SYN_LIBS) {
  read_liberty $library
}
read_db $::env(SYN_DB)
read_sdc $::env(SYN_SDC)

# The reset tree is built with placement, so recovery and removal checks on
# the asynchronous pins are left to the layout flow.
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
# Buffering
# ----------------------------------------------------------------------------

# ABC sizes and buffers only the logic it maps, so a net that fans out to the
# address pins of a row of macros is left on one small gate and shows up as a
# slow path near a nanosecond. Such nets are buffered here as the layout flow
# would, without placement and without changing any logic.
repair_design -pre_placement

# ----------------------------------------------------------------------------
# Setup
# ----------------------------------------------------------------------------

puts "worst_slack [sta::format_time [sta::worst_slack_cmd max] 2]"
puts "paths_begin"
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -format summary
puts "paths_end"

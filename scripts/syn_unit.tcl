# ============================================================================
# syn_unit.tcl
# Buffering, timing and netlist of one synthesized unit
# ============================================================================

foreach library $::env(SYN_LIBS) {
  read_liberty $library
}
read_db $::env(SYN_DB)
read_sdc $::env(SYN_SDC)

set sta_recovery_removal_checks_enabled 0

# ----------------------------------------------------------------------------
# Buffering
# ----------------------------------------------------------------------------

# ABC leaves a net that fans out to a row of macro pins on one small gate, so
# each unit is buffered here as in synth, before it is linked under the top.
# Nets between units are left as the upper levels drive them.
repair_design -pre_placement

# ----------------------------------------------------------------------------
# Unit report
# ----------------------------------------------------------------------------

# The port budgets of the SDC stand in for the neighbours, so these figures
# locate a slow path and do not replace the timing of the linked top.
set leaf_cells 0
foreach cell [get_cells -hierarchical *] {
  if {![get_property $cell is_hierarchical]} {
    incr leaf_cells
  }
}
puts "cells $leaf_cells"
puts "macros [llength [get_cells -hierarchical -filter "ref_name =~ fake*" *]]"
puts "worst_slack [sta::format_time [sta::worst_slack_cmd max] 2]"
puts "paths_begin"
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -format summary
puts "paths_end"
report_checks -path_delay max -format full -fields {fanout}

write_verilog $::env(SYN_NETLIST_OUT)

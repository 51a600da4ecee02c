# ============================================================================
# signoff.tcl
# Per-corner timing, routing and size figures of a finished block
# ============================================================================

# The flow optimizes over both corners at once and reports their union, so the
# figures of each corner are taken here from the routed database and the
# extracted parasitics.

set results $::env(KD_RESULTS)

define_corners WC BC
foreach corner {WC BC} {
  foreach library $::env(KD_${corner}_LIBS) {
    read_liberty -corner $corner $library
  }
}
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
read_spef $results/6_final.spef
set_propagated_clock [all_clocks]

# Minimum port delays against the midway sink of the routed tree
source [file join [file dirname [info script]] cts_reference.tcl]
kd_reference_ports 0

# ----------------------------------------------------------------------------
# Size
# ----------------------------------------------------------------------------

set block       [ord::get_db_block]
set std_cells   0
set macro_cells 0
set cell_area   0.0
set dbu         [[ord::get_db_tech] getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type   [$master getType]
  if {$type eq "BLOCK"} {
    incr macro_cells
  } elseif {$type eq "CORE"} {
    incr std_cells
  } else {
    continue
  }
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set die [$block getDieArea]
set die_area [expr {double([$die dx]) * [$die dy] / $dbu / $dbu}]

puts "cells $std_cells"
puts "macros $macro_cells"
puts [format "cell_area %.1f" $cell_area]
puts [format "die_area %.1f" $die_area]

# ----------------------------------------------------------------------------
# Routing
# ----------------------------------------------------------------------------

# A signal net with two or more pins and no wire is unrouted
set signal_nets 0
set unrouted    0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "signal_nets $signal_nets"
puts "unrouted_nets $unrouted"

# ----------------------------------------------------------------------------
# Timing
# ----------------------------------------------------------------------------

# Slack in picoseconds, every path group included (recovery and removal too)
foreach corner {WC BC} {
  set setup [expr {[sta::worst_slack_scene $corner max] * 1e12}]
  set hold  [expr {[sta::worst_slack_scene $corner min] * 1e12}]
  puts [format "setup_slack_%s %.2f" $corner $setup]
  puts [format "hold_slack_%s %.2f" $corner $hold]
}

# Clock insertion delay, earliest and latest sink of the rising edge, which
# the block SDC takes as the latency of its virtual clock
foreach corner {WC BC} {
  sta::redirect_string_begin
  report_clock_latency -scenes $corner -clocks core_clock -digits 2
  set text [sta::redirect_string_end]
  if {![regexp {rise -> rise.*?\n\s*(-?[\d.]+)\s+(-?[\d.]+) latency} $text -> earliest latest]} {
    error "signoff: no clock latency at $corner"
  }
  puts "insertion_$corner $earliest $latest"
}

foreach corner {WC BC} {
  foreach delay {max min} {
    puts "paths_begin $corner $delay"
    report_checks -scenes $corner -path_delay $delay -group_path_count 3 \
      -endpoint_path_count 1 -fields {fanout} -format full
    puts "paths_end $corner $delay"
  }
}

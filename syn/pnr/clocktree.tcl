# ============================================================================
# clocktree.tcl
# Clock tree insertion delay, spread and depth per sink kind
# ============================================================================

# Reads one corner's libraries only, so every arrival below is of that corner.

set corner $::env(KD_CORNER)

foreach library $::env(KD_LIBS) {
  read_liberty $library
}
read_db  $::env(KD_ODB)
read_sdc $::env(KD_SDC)
source $::env(KD_RC_TCL)

# The estimate leaves out the nets of an ideal clock, so the clocks are
# propagated first.
set_propagated_clock [all_clocks]
if {[info exists ::env(KD_SPEF)] && $::env(KD_SPEF) ne ""} {
  read_spef $::env(KD_SPEF)
} else {
  estimate_parasitics -placement
}

set block [ord::get_db_block]
set dbu   [[ord::get_db_tech] getDbUnitsPerMicron]

# ----------------------------------------------------------------------------
# Tree walk
# ----------------------------------------------------------------------------

source [file join [file dirname [info script]] clock_sinks.tcl]

set sinks [kd_clock_sinks $block buffers]

set root_box [[$block findBTerm clk_i] getBBox]
set root_x   [expr {([$root_box xMin] + [$root_box xMax]) / 2.0 / $dbu}]
set root_y   [expr {([$root_box yMin] + [$root_box yMax]) / 2.0 / $dbu}]

# ----------------------------------------------------------------------------
# Arrivals
# ----------------------------------------------------------------------------

array set kind_count {}
array set kind_early {}
array set kind_late  {}
array set kind_low   {}
array set kind_high  {}
set rows {}

foreach item $sinks {
  lassign $item iterm level
  set inst [$iterm getInst]
  set kind [expr {[[$inst getMaster] getType] eq "BLOCK" ? "macro" : "flop"}]
  set pin  [kd_sink_pin $iterm]
  set name [get_full_name $pin]
  set arrival [get_property $pin arrival_max_rise]
  if {$arrival eq "" || ![string is double -strict $arrival]} {
    error "clocktree: no clock arrival at $name"
  }
  if {![info exists kind_count($kind)]} {
    set kind_count($kind) 0
    set kind_early($kind) $arrival
    set kind_late($kind)  $arrival
    set kind_low($kind)   $level
    set kind_high($kind)  $level
  }
  incr kind_count($kind)
  set kind_early($kind) [expr {min($kind_early($kind), $arrival)}]
  set kind_late($kind)  [expr {max($kind_late($kind), $arrival)}]
  set kind_low($kind)   [expr {min($kind_low($kind), $level)}]
  set kind_high($kind)  [expr {max($kind_high($kind), $level)}]

  lassign [$iterm getAvgXY] found x y
  set distance [expr {abs($x / double($dbu) - $root_x) + abs($y / double($dbu) - $root_y)}]
  lappend rows [list $arrival $level $distance $kind $name]
}

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------

set die [$block getDieArea]
puts [format "die %.1f %.1f" [expr {[$die dx] / double($dbu)}] [expr {[$die dy] / double($dbu)}]]
puts [format "clock_port %.1f %.1f" $root_x $root_y]
puts "tree_cells $buffers"

set all_early 1e9
set all_late  -1e9
foreach kind [lsort [array names kind_count]] {
  puts [format "sinks_%s_%s %d %.1f %.1f levels %d %d" $kind $corner $kind_count($kind) \
    $kind_early($kind) $kind_late($kind) $kind_low($kind) $kind_high($kind)]
  set all_early [expr {min($all_early, $kind_early($kind))}]
  set all_late  [expr {max($all_late, $kind_late($kind))}]
}
puts [format "insertion_%s %.1f %.1f" $corner $all_early $all_late]

# Macro sinks one by one, then the latest flops
puts "macro_sinks_begin"
foreach row [lsort -real -index 0 $rows] {
  lassign $row arrival level distance kind name
  if {$kind eq "macro"} {
    puts [format "  %7.1f ps  level %2d  %6.1f um from clk_i  %s" $arrival $level $distance $name]
  }
}
puts "macro_sinks_end"
puts "latest_flops_begin"
set shown 0
foreach row [lsort -real -decreasing -index 0 $rows] {
  lassign $row arrival level distance kind name
  if {$kind eq "flop" && $shown < 10} {
    puts [format "  %7.1f ps  level %2d  %6.1f um from clk_i  %s" $arrival $level $distance $name]
    incr shown
  }
}
puts "latest_flops_end"

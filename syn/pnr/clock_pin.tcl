# ============================================================================
# clock_pin.tcl
# Clock port placed at the middle of the bottom edge
# ============================================================================

# Sourced by the floorplan step. The pin placer later leaves this pin where it
# is and places only the others.

set block [ord::get_db_block]
set die   [$block getDieArea]
set dbu   [[ord::get_db_tech] getDbUnitsPerMicron]
set x     [expr {([$die xMin] + [$die xMax]) / 2.0 / $dbu}]

place_pin -pin_name clk_i -layer M5 -location [list $x 0] -force_to_die_boundary

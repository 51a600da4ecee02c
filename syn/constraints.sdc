# ============================================================================
# constraints.sdc
# Clock and port timing for Kaduna-L2
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------

# 533 MHz, in picoseconds
set clock_period 1876
set clock_port   clk_i

create_clock -name core_clock -period $clock_period [get_ports $clock_port]

# ----------------------------------------------------------------------------
# Ports
# ----------------------------------------------------------------------------

# The neighbours are assumed to spend 30 % of the cycle on each side of a port
# at most and 5 % at least. The maximum budgets setup, and the separate minimum
# keeps hold checked against a neighbour with a short path to the port.
set io_max_fraction 0.30
set io_min_fraction 0.05
set io_max_delay    [expr {$clock_period * $io_max_fraction}]
set io_min_delay    [expr {$clock_period * $io_min_fraction}]

set data_inputs  [all_inputs -no_clocks]
set data_outputs [all_outputs]

set_input_delay  -clock core_clock -max $io_max_delay $data_inputs
set_input_delay  -clock core_clock -min $io_min_delay $data_inputs
set_output_delay -clock core_clock -max $io_max_delay $data_outputs
set_output_delay -clock core_clock -min $io_min_delay $data_outputs

# rst_ni is asynchronous. In the full design it reaches only the reset
# synchronizer, whose two flops retime its release, and in a unit run only
# the asynchronous reset pins. No data path starts there.
set reset_ports [get_ports -quiet rst_ni]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}

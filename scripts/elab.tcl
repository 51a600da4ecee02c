# ============================================================================
# elab.tcl
# Yosys elaboration check for latches, loops and drivers
# ============================================================================

set top $::env(ELAB_TOP)
set arguments [string trim $::env(ELAB_ARGS)]

# ----------------------------------------------------------------------------
# Read and elaborate
# ----------------------------------------------------------------------------

yosys read_slang -DSYNTHESIS {*}$arguments --top $top
yosys hierarchy -check -top $top
yosys proc
yosys flatten

# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------

# check -assert stops on a logic loop, a multiply driven net or a used net
# without a driver.
yosys check -assert
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
puts "elab $top: no latch, loop, undriven or multiply driven net"

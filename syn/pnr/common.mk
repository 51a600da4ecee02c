# ============================================================================
# common.mk
# Shared layout settings for the reduced-build blocks
# ============================================================================

# A block file sets KD_ROOT, DESIGN_NAME and its floorplan, then includes
# this file.

export VERILOG_DEFINES = -DKD_CFG_REDUCED

# ----------------------------------------------------------------------------
# Floorplan
# ----------------------------------------------------------------------------

# Blocks with many ports and little logic are sized by their pin count, so a
# square die of KD_DIE_SIDE um replaces the utilization target. The core is
# inset by four rows' worth of sites.
ifneq ($(KD_DIE_SIDE),)
KD_CORE_INSET := 1.08
KD_CORE_SIDE  := $(shell awk 'BEGIN { print $(KD_DIE_SIDE) - $(KD_CORE_INSET) }')
export CORE_UTILIZATION =
export DIE_AREA         = 0 0 $(KD_DIE_SIDE) $(KD_DIE_SIDE)
export CORE_AREA        = $(KD_CORE_INSET) $(KD_CORE_INSET) $(KD_CORE_SIDE) $(KD_CORE_SIDE)

# The pin placer does not see the clock pin placed below, and put two pins of
# kd_l2rspq on its track, so 3 um on either side of it are kept free
KD_CLOCK_GAP := $(shell awk 'BEGIN { printf "%.2f-%.2f", $(KD_DIE_SIDE) / 2 - 3, $(KD_DIE_SIDE) / 2 + 3 }')
export PLACE_PINS_ARGS = -exclude bottom:$(KD_CLOCK_GAP)
endif

include $(KD_ROOT)/syn/config.mk

# Clock entry. Left to the pin placer, clk_i of kd_l2data went 39 um from a
# die corner, so it is placed at the middle of the bottom edge first.
export IO_CONSTRAINTS = $(KD_ROOT)/syn/pnr/clock_pin.tcl

# ----------------------------------------------------------------------------
# Constraints
# ----------------------------------------------------------------------------

KD_BLOCK ?= $(DESIGN_NAME)

export SDC_FILE      = $(KD_ROOT)/syn/pnr/$(KD_BLOCK).sdc
export KD_BUDGET_TCL = $(KD_ROOT)/syn/pnr/budget.tcl

# ----------------------------------------------------------------------------
# Timing repair
# ----------------------------------------------------------------------------

# Hold is repaired on parasitics estimated before detailed routing, and the
# extracted ones moved the fast-corner hold of a macro address path by a few
# picoseconds, so hold is repaired to a margin of 20 ps.
export HOLD_SLACK_MARGIN ?= 20

# Setup is repaired to a margin of 20 ps as well, to cover the shift from the
# estimated to the extracted parasitics
export SETUP_SLACK_MARGIN ?= 20

# Both minimum port delays move onto the built clock tree before its timing
# repair
export PRE_CTS_TCL = $(KD_ROOT)/syn/pnr/cts_reference.tcl

# ----------------------------------------------------------------------------
# Clock tree
# ----------------------------------------------------------------------------

# The macro clock pins get a tree of their own. By default it puts up to four
# macros 168 um apart on one leaf buffer, and the 25 fF pin of a fakeram then
# saw a slew of about 780 ps on the unbuffered leaf wire. A cluster diameter
# of 40 um keeps macros that far apart in separate clusters. The list repeats
# the default options of the flow, which CTS_ARGS replaces.
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -macro_clustering_max_diameter 40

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
endif

include $(KD_ROOT)/syn/config.mk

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

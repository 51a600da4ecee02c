# ============================================================================
# part.mk
# Layout settings of one block cut from a unit
# ============================================================================

# A part file sets KD_ROOT, KD_UNIT and KD_PART, then includes this file. The
# netlist and the budgets of the cut ports come from split.tcl, which the pnr
# target runs in the unit's work folder beside this block's.

export DESIGN_NAME = $(KD_UNIT)_p$(KD_PART)

KD_SPLIT_DIR ?= $(abspath $(WORK_HOME)/../$(KD_UNIT)/split)
KD_BLOCK      = part

export SYNTH_NETLIST_FILES = $(KD_SPLIT_DIR)/$(DESIGN_NAME).v
export KD_UNIT_SDC         = $(KD_ROOT)/syn/pnr/$(KD_UNIT).sdc
export KD_CUT_SDC          = $(KD_SPLIT_DIR)/$(DESIGN_NAME).cut.sdc

include $(KD_ROOT)/syn/pnr/common.mk

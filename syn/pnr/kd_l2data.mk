# ============================================================================
# kd_l2data.mk
# Layout of kd_l2data in the reduced build
# ============================================================================

KD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export DESIGN_NAME = kd_l2data

# The twelve macros are 82 % of the cell area, so the default target of 40 %
# left a die of 278 um with the macros on its edges and a clock tree across
# all of it. At 60 % the die is 227 um, and the standard cells still fill only
# about a quarter of the space beside the macros.
export CORE_UTILIZATION = 60

include $(KD_ROOT)/syn/pnr/common.mk

# ============================================================================
# kd_epoch.mk
# Layout of kd_epoch in the reduced build
# ============================================================================

KD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export DESIGN_NAME = kd_epoch

# The pin placer found 2,462 places for the 2,480 pins on a die of 62.10 um,
# two tracks apart and clear of the clock gap
KD_DIE_SIDE = 64.26

include $(KD_ROOT)/syn/pnr/common.mk

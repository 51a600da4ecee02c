# ============================================================================
# kd_epoch.mk
# Layout of kd_epoch in the reduced build
# ============================================================================

KD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export DESIGN_NAME = kd_epoch

# 2,480 pins need a perimeter of at least 238 um
KD_DIE_SIDE = 62.10

include $(KD_ROOT)/syn/pnr/common.mk

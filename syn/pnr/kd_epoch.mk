# ============================================================================
# kd_epoch.mk
# Layout of kd_epoch in the reduced build
# ============================================================================

KD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export DESIGN_NAME = kd_epoch

KD_DIE_SIDE = 51.84

include $(KD_ROOT)/syn/pnr/common.mk

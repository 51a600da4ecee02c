# ============================================================================
# kd_scope.mk
# Layout of kd_scope in the reduced build
# ============================================================================

KD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export DESIGN_NAME = kd_scope

KD_DIE_SIDE = 69.12

include $(KD_ROOT)/syn/pnr/common.mk

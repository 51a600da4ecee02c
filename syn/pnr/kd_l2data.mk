# ============================================================================
# kd_l2data.mk
# Layout of kd_l2data in the reduced build
# ============================================================================

KD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export DESIGN_NAME = kd_l2data

include $(KD_ROOT)/syn/pnr/common.mk

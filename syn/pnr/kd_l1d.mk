# ============================================================================
# kd_l1d.mk
# Layout of kd_l1d in the reduced build
# ============================================================================

KD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export DESIGN_NAME = kd_l1d

include $(KD_ROOT)/syn/pnr/common.mk

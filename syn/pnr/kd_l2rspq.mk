# ============================================================================
# kd_l2rspq.mk
# Layout of kd_l2rspq in the reduced build
# ============================================================================

KD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export DESIGN_NAME = kd_l2rspq

# The die of 40 % utilization, fixed so that the clock pin has its gap
KD_DIE_SIDE = 67.77

include $(KD_ROOT)/syn/pnr/common.mk

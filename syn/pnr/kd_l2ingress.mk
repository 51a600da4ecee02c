# ============================================================================
# kd_l2ingress.mk
# Layout of kd_l2ingress in the reduced build
# ============================================================================

KD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export DESIGN_NAME = kd_l2ingress

# About 1,470 pins on the edges of a small die. Global routing overflowed
# at 30 % utilization, so the die is sized at 25 %.
export CORE_UTILIZATION = 25

include $(KD_ROOT)/syn/pnr/common.mk

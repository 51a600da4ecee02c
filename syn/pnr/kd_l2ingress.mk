# ============================================================================
# kd_l2ingress.mk
# Layout of kd_l2ingress in the reduced build
# ============================================================================

KD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export DESIGN_NAME = kd_l2ingress

include $(KD_ROOT)/syn/pnr/common.mk

# ============================================================================
# kd_l2rspq.mk
# Layout of kd_l2rspq in the reduced build
# ============================================================================

KD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export DESIGN_NAME = kd_l2rspq

include $(KD_ROOT)/syn/pnr/common.mk

# ============================================================================
# kd_l2tag.mk
# Layout of kd_l2tag in the reduced build
# ============================================================================

KD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export DESIGN_NAME = kd_l2tag

include $(KD_ROOT)/syn/pnr/common.mk

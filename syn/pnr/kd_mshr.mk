# ============================================================================
# kd_mshr.mk
# Layout of kd_mshr in the reduced build
# ============================================================================

KD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export DESIGN_NAME = kd_mshr

include $(KD_ROOT)/syn/pnr/common.mk

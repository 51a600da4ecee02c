# ============================================================================
# kd_evict.mk
# Layout of kd_evict in the reduced build
# ============================================================================

KD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export DESIGN_NAME = kd_evict

include $(KD_ROOT)/syn/pnr/common.mk

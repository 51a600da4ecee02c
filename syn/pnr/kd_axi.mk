# ============================================================================
# kd_axi.mk
# Layout of kd_axi in the reduced build
# ============================================================================

KD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export DESIGN_NAME = kd_axi

include $(KD_ROOT)/syn/pnr/common.mk

# ============================================================================
# kd_mshr.mk
# Layout of kd_mshr in the reduced build
# ============================================================================

KD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export DESIGN_NAME = kd_mshr

include $(KD_ROOT)/syn/pnr/common.mk

# Laid out at 8 of its 48 entries. Every entry is the same logic, and the
# 48-entry unit is past one layout block.
export VERILOG_DEFINES += -DKD_LAYOUT_MSHRS=8

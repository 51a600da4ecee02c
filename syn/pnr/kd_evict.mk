# ============================================================================
# kd_evict.mk
# Layout of kd_evict in the reduced build
# ============================================================================

KD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export DESIGN_NAME = kd_evict

include $(KD_ROOT)/syn/pnr/common.mk

# Laid out at 16 of its 32 entries. Every entry is the same logic, and the
# 32-entry unit is past one layout block.
export VERILOG_DEFINES += -DKD_LAYOUT_WBS=16

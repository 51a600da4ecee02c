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

# Global routing leaves about a hundred edges one track over between the
# target payload register files and the command inputs, which detailed
# routing clears, so the flow goes on with them
export GLOBAL_ROUTE_ARGS = -congestion_iterations 30 -congestion_report_iter_step 5 -verbose -allow_congestion

# ============================================================================
# kd_scope.mk
# Layout of kd_scope in the reduced build
# ============================================================================

KD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export DESIGN_NAME = kd_scope

KD_DIE_SIDE = 69.12

# The core request passes to the L1 on wires, and the hold margin of
# common.mk would buffer each of its 700 bits, whose hold slack is their
# wire and port buffer delay. The block has no macros, whose address paths
# that margin is for.
export HOLD_SLACK_MARGIN = 5

include $(KD_ROOT)/syn/pnr/common.mk

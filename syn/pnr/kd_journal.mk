# ============================================================================
# kd_journal.mk
# Layout of kd_journal in the reduced build
# ============================================================================

KD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export DESIGN_NAME = kd_journal

include $(KD_ROOT)/syn/pnr/common.mk

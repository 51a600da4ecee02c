# ============================================================================
# kd_l2tag.mk
# Layout of kd_l2tag in the reduced build
# ============================================================================

KD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export DESIGN_NAME = kd_l2tag

# 8,646 pins need a perimeter of at least 830 um
KD_DIE_SIDE = 211.68

include $(KD_ROOT)/syn/pnr/common.mk

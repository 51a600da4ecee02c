# ============================================================================
# kd_l2tag.mk
# Layout of kd_l2tag in the reduced build
# ============================================================================

KD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export DESIGN_NAME = kd_l2tag

# 8,646 pins need a perimeter of at least 830 um. On a die of 211.68 um
# global routing overflowed on M6 at 28 % mean usage.
KD_DIE_SIDE = 240.30

include $(KD_ROOT)/syn/pnr/common.mk

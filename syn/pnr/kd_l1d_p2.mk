# ============================================================================
# kd_l1d_p2.mk
# Layout of part 2 of kd_l1d in the reduced build
# ============================================================================

KD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

KD_UNIT = kd_l1d
KD_PART = 2

include $(KD_ROOT)/syn/pnr/part.mk

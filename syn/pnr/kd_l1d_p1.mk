# ============================================================================
# kd_l1d_p1.mk
# Layout of part 1 of kd_l1d in the reduced build
# ============================================================================

KD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

KD_UNIT = kd_l1d
KD_PART = 1

include $(KD_ROOT)/syn/pnr/part.mk

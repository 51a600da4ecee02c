# ============================================================================
# kd_l2ingress_p0.mk
# Layout of part 0 of kd_l2ingress in the reduced build
# ============================================================================

KD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

KD_UNIT = kd_l2ingress
KD_PART = 0

include $(KD_ROOT)/syn/pnr/part.mk

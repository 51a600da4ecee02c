# ============================================================================
# kd_l2ingress_p1.mk
# Layout of part 1 of kd_l2ingress in the reduced build
# ============================================================================

KD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

KD_UNIT = kd_l2ingress
KD_PART = 1

include $(KD_ROOT)/syn/pnr/part.mk

# ============================================================================
# kd_l2ingress_p2.mk
# Layout of part 2 of kd_l2ingress in the reduced build
# ============================================================================

KD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

KD_UNIT = kd_l2ingress
KD_PART = 2

include $(KD_ROOT)/syn/pnr/part.mk

# ============================================================================
# kd_mshr.mk
# kd_mshr synthesis at its 48 reduced-build entries
# ============================================================================

KD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export DESIGN_NAME = kd_mshr

include $(KD_ROOT)/syn/pnr/common.mk

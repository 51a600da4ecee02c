# ============================================================================
# kd_evict.mk
# kd_evict synthesis at its 32 reduced-build entries
# ============================================================================

KD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export DESIGN_NAME = kd_evict

include $(KD_ROOT)/syn/pnr/common.mk

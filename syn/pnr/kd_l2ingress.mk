# ============================================================================
# kd_l2ingress.mk
# Layout of kd_l2ingress in the reduced build
# ============================================================================

KD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export DESIGN_NAME = kd_l2ingress

# The hold repair of the register-file write data adds about 1,400 buffers
# beside the macros, and at 40 % one of them found no legal site
export CORE_UTILIZATION = 30

# The request payload goes from the input ports straight into the register
# file, whose clock pins are the latest sinks, and hold repair to a margin of
# 20 ps reached the flow's buffer limit on those 686 bits
export HOLD_SLACK_MARGIN = 5

include $(KD_ROOT)/syn/pnr/common.mk

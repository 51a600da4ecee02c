# ============================================================================
# part.sdc
# Port budgets of one block cut from a unit
# ============================================================================

# The unit's own port budgets apply to the unit ports this block holds, and
# the ports between blocks take the budgets that split.tcl derived from the
# unit's timing.
set kd_partial 1
source $::env(KD_UNIT_SDC)
source $::env(KD_CUT_SDC)
set kd_partial 0
kd_check_ports

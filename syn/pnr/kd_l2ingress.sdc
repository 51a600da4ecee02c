# ============================================================================
# kd_l2ingress.sdc
# Port budgets of kd_l2ingress in the reduced slice
# ============================================================================

# Clock insertion delay, midway between the earliest and latest sink of the
# kd_l2ingress clock tree (make pnr-clock, 151.5 to 190.9 ps WC, 90.1 to
# 137.3 ps BC)
set kd_insertion_wc 171
set kd_insertion_bc 114

source $::env(KD_BUDGET_TCL)

# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------

# Reset from the synchronizer flop in kd_top
kd_input reg rst_ni

# Registered request of the crossbar
kd_input reg {req_valid_i req_i*}

# From kd_l2tag: the P0 grant and the P3 replay and pass, and the flags and
# slot from its registers. The grant and the replay end at the read address of
# the payload register file.
kd_input late {core_ready_i replay_i core_pass_i}
kd_input reg  {init_done_i core_pass_slot_i*}

# ----------------------------------------------------------------------------
# Outputs
# ----------------------------------------------------------------------------

# Into the P0 arbitration of kd_l2tag and the drain turn of kd_journal: the
# issue valid from its flop, and the entry at the issue pointer from its flops
# and the read register of the payload register file. The entry keeps the
# budget of the flop store, which leaves it time to spare.
kd_output reg    core_valid_o
kd_output lookup core_op_o*

# Credit pulse to the crossbar, a compare of the owed count
kd_output near req_credit_o

# Oldest entry and its atomic check, selected from flops and registered by the
# error events of the slice top behind the P3 pass
kd_output logic {pass_addr_o* pass_amo_bad_o}

kd_check_ports

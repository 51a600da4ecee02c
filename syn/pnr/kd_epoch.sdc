# ============================================================================
# kd_epoch.sdc
# Port budgets of kd_epoch in the reduced slice
# ============================================================================

source $::env(KD_BUDGET_TCL)

# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------

# Constant per instance, given a flop's budget
kd_input reg slice_id_i

# Reset from the synchronizer flop in kd_top, so recovery and removal are
# checked against it
kd_input reg rst_ni

# From kd_l2tag: the P3 acquire and credit take pass the replay decision, and
# the scrub handshake depends on the P1 arbitration and the stall
kd_input logic {acquire_valid_i writeback_take_i scrub_ready_i scrub_done_i}
kd_input reg   scrub_done_set_i

# From kd_l2data D2, gated by the D2 advance
kd_input logic writeback_alloc_i

# From kd_journal, which passes the invalidate pulse of kd_csr through
kd_input logic clear_current_i

# ----------------------------------------------------------------------------
# Outputs
# ----------------------------------------------------------------------------

# Into the P1 arbitration and the P3 replay decision of kd_l2tag, and the
# current-bit clears of kd_mshr and kd_evict
kd_output logic {acquire_ready_o epoch_o clear_current_o}
kd_output logic {scrub_valid_o scrub_urgent_o scrub_op_o*}

kd_check_ports

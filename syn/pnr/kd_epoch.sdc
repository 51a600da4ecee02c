# ============================================================================
# kd_epoch.sdc
# Port budgets of kd_epoch in the reduced slice
# ============================================================================

source $::env(KD_BUDGET_TCL)

# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------

# Reset from the synchronizer flop in kd_top, so recovery and removal are
# checked against it
kd_input reg rst_ni

# Constant per instance, given a flop's budget
kd_input reg slice_id_i*

# From kd_l2tag: the P3 acquire and credit take and the P1 and P4 scrub
# handshake, all gated by the stall of kd_l2data
kd_input late {acquire_valid_i writeback_take_i scrub_ready_i scrub_done_i}
kd_input reg  scrub_done_set_i*

# From kd_l2data D2, gated by the D2 advance
kd_input logic writeback_alloc_i

# From kd_journal, the invalidate pulse of kd_csr passed through
kd_input near clear_current_i

# ----------------------------------------------------------------------------
# Outputs
# ----------------------------------------------------------------------------

# Epoch register, guard state and scrub op, decoded from flops
kd_output reg  epoch_o*
kd_output near {acquire_ready_o scrub_valid_o scrub_urgent_o scrub_op_o*}

# Current-bit clear of kd_mshr and kd_evict, from the late acquire
kd_output last clear_current_o

kd_check_ports

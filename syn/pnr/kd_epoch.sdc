# ============================================================================
# kd_epoch.sdc
# Port budgets of kd_epoch in the reduced slice
# ============================================================================

# Clock insertion delay, midway between the earliest and latest sink of the
# kd_epoch clock tree (make pnr-clock, 99.7 to 107.6 ps WC, 66.2 to 74.6 ps BC)
set kd_insertion_wc 104
set kd_insertion_bc 70

source $::env(KD_BUDGET_TCL)

# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------

# Reset from the synchronizer flop in kd_top, so recovery and removal are
# checked against it
kd_input reg rst_ni

# Constant per instance, given a flop's budget
kd_input reg slice_id_i*

# From kd_l2tag: the P3 acquire, stamp, delayed pass and credit take, the P0
# grants and the P4 scrub done
kd_input late {acquire_valid_i stamp_i delayed_pass_i writeback_take_i}
kd_input late {delayed_ready_i scrub_ready_i scrub_done_i}
kd_input reg  {acquire_src_i* acquire_tag_i* scrub_done_set_i*}

# From kd_l2data D2, gated by the D2 advance
kd_input logic writeback_alloc_i

# From kd_journal, the invalidate pulse of kd_csr passed through
kd_input near clear_current_i

# Answer register of kd_l2rspq
kd_input reg ack_ready_i

# ----------------------------------------------------------------------------
# Outputs
# ----------------------------------------------------------------------------

# Epoch register, and the park, hold and scrub terms decoded from flops
kd_output reg  {epoch_o* delayed_op_o*}
kd_output near {acquire_park_o delayed_valid_o wb_hold_o}
kd_output near {scrub_valid_o scrub_urgent_o scrub_op_o*}

# Answer of a parked acquire: the valid also holds off the data responses of
# kd_l2data, the payload is only written
kd_output near ack_valid_o
kd_output late ack_o*

# Current-bit clear of kd_l2tag, kd_mshr and kd_evict and the advance count
# of kd_csr, registered one cycle after the acquire passes P3
kd_output reg {clear_current_o advance_o}

kd_check_ports

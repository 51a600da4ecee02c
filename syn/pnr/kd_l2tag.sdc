# ============================================================================
# kd_l2tag.sdc
# Port budgets of kd_l2tag with kd_l2action in the reduced slice
# ============================================================================

# Clock insertion delay, midway between the earliest and latest sink of the
# kd_l2tag clock tree before its timing repair (334.3 to 472.0 ps WC, 224.1
# to 334.6 ps BC, with clk_i at the middle of the bottom edge)
set kd_insertion_wc 403
set kd_insertion_bc 279

source $::env(KD_BUDGET_TCL)

# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------

# Reset from the synchronizer flop in kd_top
kd_input reg rst_ni

# Constant per instance, and the epoch register of kd_epoch
kd_input reg {slice_id_i* epoch_i*}

# Current-bit clear, registered in kd_epoch and read at P4
kd_input reg clear_current_i

# Op sources, each offered from a register with its set formed: kd_mshr
# fills, targets and far ops and kd_journal maintenance ops. The fill offer
# is the head of a two-place queue and the target valid a state decode. The
# ingress entry is picked by the issue pointer of kd_l2ingress, and the
# scrubber is decoded from flops. The maintenance valid takes its turn with
# the ingress valid in kd_journal.
kd_input reg    {target_op_i* far_valid_i far_op_i*}
kd_input near   {fill_valid_i fill_op_i* target_valid_i}
kd_input reg    maint_op_i*
kd_input lookup core_op_i*
kd_input near   {core_valid_i scrub_valid_i scrub_urgent_i scrub_op_i*}
kd_input mid    maint_valid_i

# Urgent flag of kd_journal, a flop, and its credit reservation, decoded from
# the head of its offer queue
kd_input reg  maint_urgent_i
kd_input near wb_reserve_i

# Delayed advance, park decision and write-back hold of kd_epoch, decoded
# from its flops
kd_input near {delayed_valid_i delayed_op_i* acquire_park_i wb_hold_i}

# Answers of the P1 lookups in kd_mshr, kd_evict and kd_l2data
kd_input answer {mshr_lookup_hit_i mshr_lookup_id_i* mshr_locked_i*}
kd_input answer {wb_lookup_hit_i wb_lookup_i* wb_pending_i}

# View of the P2 entry and the entry flags of kd_mshr, the current bits
# behind the invalidate select of the slice top
kd_input logic {mshr_info_i* mshr_current_i*}
kd_input near  mshr_free_i*

# Write-back credit counter of the slice
kd_input near wb_credit_avail_i

# Response credit returned from a flop of kd_l2rspq
kd_input reg rsp_credit_i

# ----------------------------------------------------------------------------
# Outputs
# ----------------------------------------------------------------------------

# Tag initialization flag
kd_output reg init_done_o

# P0 arbitration and P3 results
kd_output late {fill_ready_o target_ready_o far_ready_o maint_ready_o core_ready_o scrub_ready_o}
kd_output late {delayed_ready_o delayed_pass_o}

# Decoded in P2 and registered
kd_output reg stamp_o
kd_output late {acquire_valid_o replay_o core_pass_o wb_credit_take_o}

# P4 results decoded from the P4 registers
kd_output near {scrub_done_o mshr_cmd_valid_o journal_valid_o stat_hit_o stat_miss_o}
kd_output near scan_valid_o

# Fields from the P1 to P4 registers
kd_output reg {scrub_done_set_o* core_pass_slot_o* mshr_lookup_addr_o* wb_lookup_addr_o*}
kd_output reg {acquire_src_o* acquire_tag_o*}
kd_output reg {mshr_cmd_o* dop_valid_o dop_o* journal_set_o* journal_way_o*}

# Decoded from the pipeline registers, and the count of ops in P1 to P3,
# one adder after the valid flops
kd_output near {mshr_info_id_o* scan_ways_o* scan_set_o*}
kd_output reg  {ops_ahead_o* rsp_credits_o*}

kd_check_ports

# ============================================================================
# kd_journal.sdc
# Port budgets of kd_journal in the reduced slice
# ============================================================================

# Clock insertion delay, midway between the earliest and latest sink of the
# kd_journal clock tree (make pnr-clock, 105.2 to 213.5 ps WC, 77.0 to
# 151.8 ps BC)
set kd_insertion_wc 159
set kd_insertion_bc 114

source $::env(KD_BUDGET_TCL)

# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------

# Reset from the synchronizer flop in kd_top
kd_input reg rst_ni

# Constant per instance, given a flop's budget
kd_input reg slice_id_i*

# Registers and command pulses of kd_csr
kd_input reg {journal_limit_i* journal_watermark_i* flush_req_i inval_req_i}

# From kd_l2tag: P4 append and scan results and the P0 ready, and the count
# of ops in P1 to P3, one adder after its valid flops
kd_input late {append_valid_i scan_valid_i maint_ready_i}
kd_input reg  {append_set_i* append_way_i* ops_ahead_i*}
kd_input near {scan_set_i* scan_ways_i*}

# From kd_l2data D2, the valids gated by the end of a fill's hold
kd_input logic {release_valid_i maint_done_i}
kd_input reg   {release_src_i* release_tag_i*}

# Issue valid flop of kd_l2ingress, and the answer register of kd_l2rspq
kd_input reg  core_waiting_i
kd_input reg  ack_ready_i

# Write-back credit counter of the slice and kd_evict entry flags
kd_input reg  wb_credits_i*
kd_input near wb_busy_i*

# Write-back hold of kd_epoch, decoded from its flops
kd_input near wb_hold_i

# Write response of kd_axi that kd_evict passes on
kd_input mid {wb_done_valid_i wb_done_i*}

# ----------------------------------------------------------------------------
# Outputs
# ----------------------------------------------------------------------------

# Walk status to kd_csr through the slice port, and the invalidate pulse
# registered on its way to kd_epoch
kd_output near walk_busy_o
kd_output reg  mshr_clear_o

# Into the P0 arbitration of kd_l2tag: the op from the head register of the
# offer queue, and its valid from flops but for the turn taken with the
# ingress valid of kd_l2ingress, which has crossed one boundary already
kd_output reg  maint_op_o*
kd_output mid  maint_valid_o

# Credit reservation decoded from the offer queue head, and the urgent flag
kd_output near wb_reserve_o
kd_output reg  maint_urgent_o

# Acknowledgement into the output register select of kd_l2rspq
kd_output near ack_valid_o
kd_output late ack_o*

kd_check_ports

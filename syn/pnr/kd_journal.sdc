# ============================================================================
# kd_journal.sdc
# Port budgets of kd_journal in the reduced slice
# ============================================================================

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

# From kd_l2tag: the P4 append and scan results and the P1 arbitration
kd_input logic {append_valid_i append_set_i* append_way_i*}
kd_input logic {scan_valid_i scan_set_i* scan_ways_i* maint_ready_i}

# Sum of the kd_l2tag P1 to P3 valid flops
kd_input near ops_ahead_i*

# From kd_l2data D2, gated by the D2 advance
kd_input logic {release_valid_i release_src_i* release_tag_i* maint_done_i}

# Ingress pointer compare and response queue ready of the slice top
kd_input near  core_waiting_i
kd_input logic ack_ready_i

# Write-back credit counter of the slice, and the kd_evict entry flags and
# retirement, which kd_evict passes from the kd_axi response register
kd_input reg {wb_credits_i* wb_busy_i* wb_done_valid_i wb_done_i*}

# ----------------------------------------------------------------------------
# Outputs
# ----------------------------------------------------------------------------

# Walk status to kd_csr through the slice port, and the current-bit clear
# into kd_epoch
kd_output logic {walk_busy_o mshr_clear_o}

# Into the P1 arbitration of kd_l2tag
kd_output logic {maint_valid_o maint_op_o*}

# Into the response queue select of the slice top
kd_output logic {ack_valid_o ack_o*}

kd_check_ports

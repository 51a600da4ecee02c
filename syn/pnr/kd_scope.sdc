# ============================================================================
# kd_scope.sdc
# Port budgets of kd_scope in the core group
# ============================================================================

# Clock insertion delay, midway between the earliest and latest sink of the
# kd_scope clock tree (make pnr-clock, 116.1 to 127.4 ps WC, 72.5 to 82.9 ps BC)
set kd_insertion_wc 122
set kd_insertion_bc 78

source $::env(KD_BUDGET_TCL)

# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------

# Reset from the synchronizer flop in kd_top, so recovery and removal are
# checked against it
kd_input reg rst_ni

# From kd_top, the registered slice initialization flag and the invalidate
# pulse of kd_csr
kd_input reg {enable_i inval_all_i}

# Core request port of kd_top
kd_input ext {core_req_valid_i core_req_i*}

# From kd_l1d: the registered request ready
kd_input reg l1_req_ready_i

# From kd_l1d: clear, message, fence response and acknowledgement terms
# decoded from its flops
kd_input near {inval_ready_i msg_ready_i fence_rsp_ready_i ack_valid_i ack_err_i}

# From kd_l1d: registered copies of the core response
kd_input reg {rsp_valid_i rsp_kind_i* rsp_slice_i*}

# ----------------------------------------------------------------------------
# Outputs
# ----------------------------------------------------------------------------

# Core request ready of kd_top
kd_output ext core_req_ready_o

# The core request passed to kd_l1d, gated by the fence state
kd_output logic {l1_req_valid_o l1_req_o*}

# Clear, message and fence completion, decoded from the fence state
kd_output near {inval_valid_o msg_valid_o msg_o* fence_rsp_valid_o fence_rsp_id_o* fence_rsp_err_o}

# Release counters of kd_csr
kd_output reg {rel_done_o rel_cycles_o*}

kd_check_ports

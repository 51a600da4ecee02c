# ============================================================================
# kd_scope.sdc
# Port budgets of kd_scope in the core group
# ============================================================================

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

# From kd_l1d: ready terms of its request, clear, message and fence response
# stages, the message ready passing the crossbar ready through
kd_input logic {l1_req_ready_i inval_ready_i msg_ready_i fence_rsp_ready_i}

# From kd_l1d: the fence acknowledgement at the head of the response buffer
kd_input logic {ack_valid_i ack_err_i}

# From kd_l1d: registered copies of the core response
kd_input reg {rsp_valid_i rsp_kind_i* rsp_slice_i*}

# ----------------------------------------------------------------------------
# Outputs
# ----------------------------------------------------------------------------

# Core request ready of kd_top
kd_output ext core_req_ready_o

# Into the request, clear, message and fence response stages of kd_l1d
kd_output logic {l1_req_valid_o l1_req_o* inval_valid_o msg_valid_o msg_o*}
kd_output logic {fence_rsp_valid_o fence_rsp_id_o* fence_rsp_err_o}

# Into the release counters of kd_csr
kd_output logic {rel_done_o rel_cycles_o*}

kd_check_ports

# ============================================================================
# kd_l1d.sdc
# Port budgets of kd_l1d with kd_l1_mshr in the core group
# ============================================================================

source $::env(KD_BUDGET_TCL)

# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------

# Reset from the synchronizer flop in kd_top
kd_input reg rst_ni

# Request of kd_scope, the core request gated by its fence state
kd_input logic {req_valid_i req_i*}

# Clear, message and fence completion of kd_scope, decoded from its state
kd_input near {inval_valid_i msg_valid_i msg_i* fence_rsp_valid_i fence_rsp_id_i* fence_rsp_err_i}

# Crossbar: the input-buffer ready is logic, the response is registered
kd_input logic xreq_ready_i
kd_input reg   {xrsp_valid_i xrsp_i*}

# ----------------------------------------------------------------------------
# Outputs
# ----------------------------------------------------------------------------

# Into kd_scope: request ready, which it passes to the core port, and the
# ready and acknowledgement terms of its fence state
kd_output logic {req_ready_o inval_ready_o msg_ready_o ack_valid_o ack_err_o fence_rsp_ready_o}

# Copy of the answered slice into the kd_scope counters
kd_output logic rsp_slice_o*

# Core response port of kd_top
kd_output ext {core_rsp_valid_o core_rsp_o*}

# Into the crossbar input buffer and response credit counter
kd_output logic {xreq_valid_o xreq_o*}
kd_output near  xrsp_credit_o

kd_check_ports

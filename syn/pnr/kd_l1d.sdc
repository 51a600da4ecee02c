# ============================================================================
# kd_l1d.sdc
# Port budgets of kd_l1d and its units in the core group
# ============================================================================

# Clock insertion delay, midway between the earliest and latest sink of the
# kd_l1d clock tree (make pnr-clock, 258.5 to 512.9 ps WC, 201.7 to 370.7 ps
# BC, with clk_i at the middle of the bottom edge)
set kd_insertion_wc 386
set kd_insertion_bc 286

source $::env(KD_BUDGET_TCL)

# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------

# Reset from the synchronizer flop in kd_top
kd_input reg rst_ni

# Core request passed through kd_scope
kd_input logic {req_valid_i req_i*}

# Clear, message and fence completion of kd_scope, decoded from its state
kd_input near {inval_valid_i msg_valid_i msg_i* fence_rsp_valid_i fence_rsp_id_i* fence_rsp_err_i}

# Crossbar: the input-buffer ready is decoded from its count, the response
# is registered
kd_input near xreq_ready_i
kd_input reg  {xrsp_valid_i xrsp_i*}

# ----------------------------------------------------------------------------
# Outputs
# ----------------------------------------------------------------------------

# Into kd_scope: the registered request ready, and the other ready and
# acknowledgement terms decoded from flops
kd_output reg  req_ready_o
kd_output near {inval_ready_o msg_ready_o fence_rsp_ready_o ack_valid_o ack_err_o}

# Core response registers, to kd_top and kd_scope
kd_output reg {core_rsp_valid_o core_rsp_o* rsp_slice_o*}

# Into the crossbar input buffer and response credit counter, both from
# flops. The request register is loaded from the L1 queue or from a fence
# message of kd_scope.
kd_output reg {xreq_valid_o xreq_o* xrsp_credit_o}

kd_check_ports

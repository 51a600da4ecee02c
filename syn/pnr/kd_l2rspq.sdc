# ============================================================================
# kd_l2rspq.sdc
# Port budgets of kd_l2rspq in the reduced slice
# ============================================================================

# Clock insertion delay, midway between the earliest and latest sink of the
# routed kd_l2rspq clock tree (make pnr sign-off, 88.4 to 176.2 ps WC, 58.7 to
# 109.1 ps BC)
set kd_insertion_wc 132
set kd_insertion_bc 84

source $::env(KD_BUDGET_TCL)

# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------

# Reset from the synchronizer flop in kd_top
kd_input reg rst_ni

# Response of kd_l2data, written into the queue or passed to the output
# register
kd_input near {data_rsp_valid_i data_rsp_i*}

# Answers of kd_journal and kd_epoch: the valids decoded from flops, the
# payloads only registered here, in the answer or the output register
kd_input near {ack_valid_i acq_ack_valid_i}
kd_input late {ack_i* acq_ack_i*}

# Response credits held by kd_l2tag, read by the credit check alone
kd_input reg rsp_credits_i*

# Ready of the crossbar input buffer, decoded from its count
kd_input near rsp_ready_i

# ----------------------------------------------------------------------------
# Outputs
# ----------------------------------------------------------------------------

# Response credit to kd_l2tag and the answer readies, each a flop with at
# most an inverter after it
kd_output reg {rsp_credit_o ack_ready_o acq_ack_ready_o}

# Output register to the crossbar
kd_output reg {rsp_valid_o rsp_o*}

kd_check_ports

# ============================================================================
# kd_mshr.sdc
# Port budgets of kd_mshr with kd_far in the reduced slice
# ============================================================================

source $::env(KD_BUDGET_TCL)

# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------

# Reset from the synchronizer flop in kd_top
kd_input reg rst_ni

# Line of the op in the kd_l2tag P1 register and the entry viewed in P2
kd_input reg {lookup_addr_i* info_id_i*}

# Command of kd_l2tag, decided in P4
kd_input logic {cmd_valid_i cmd_i*}

# Merge mask from kd_l2data D2: the valid is gated by the D2 advance, the
# entry and mask come from the D2 registers
kd_input logic mask_valid_i
kd_input reg   {mask_id_i* mask_i*}

# Ready terms of the kd_l2tag P1 arbitration
kd_input logic {fill_ready_i target_ready_i far_ready_i}

# From kd_axi: the read ready and the head of the fill queue
kd_input logic {rd_req_ready_i mem_fill_valid_i mem_fill_i*}

# Answer of the kd_evict check of the line that this block picked
kd_input answer check_hit_i

# From kd_evict: the forward ready is logic, the forwarded line comes from
# its registers and register-file read
kd_input logic {fwd_req_ready_i fwd_rsp_valid_i fwd_rsp_i* fwd_rsp_ok_i}

# Far-atomic port of kd_top
kd_input ext {far_req_ready_i far_rsp_valid_i far_rsp_i*}

# From kd_epoch, an acquire advance or the journal's invalidate pulse
kd_input logic epoch_adv_i

# ----------------------------------------------------------------------------
# Outputs
# ----------------------------------------------------------------------------

# Answers of the kd_l2tag P1 lookup and P2 view, registered there
kd_output answer {lookup_hit_o lookup_id_o* lookup_locked_o* info_o*}

# Entry flags read by the kd_l2tag P3 action and P4
kd_output logic {free_o* current_o*}

# Into the kd_l2tag P1 arbitration
kd_output logic {fill_valid_o fill_op_o* target_valid_o target_op_o* far_valid_o far_op_o*}

# Into kd_axi: the read request from the send register, and the fill ready
# passed from kd_l2tag
kd_output logic {rd_req_valid_o rd_req_o* mem_fill_ready_o}

# Line of the picked entry, answered by kd_evict in the same cycle
kd_output lookup check_addr_o*

# Forward request into kd_evict
kd_output logic {fwd_req_valid_o fwd_req_o*}

# Far-atomic port of kd_top
kd_output ext {far_req_valid_o far_req_o* far_rsp_ready_o}

# Into the error events of the slice top
kd_output near {far_err_valid_o far_err_addr_o*}

kd_check_ports

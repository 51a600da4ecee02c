# ============================================================================
# kd_mshr.sdc
# Port budgets of kd_mshr with its list unit in the reduced slice
# ============================================================================

# Clock insertion delay, midway between the earliest and latest sink of the
# kd_mshr clock tree before its timing repair (287.0 to 381.2 ps WC,
# 194.2 to 253.3 ps BC, at 8 entries, with clk_i at the middle of the bottom
# edge)
set kd_insertion_wc 334
set kd_insertion_bc 224

source $::env(KD_BUDGET_TCL)

# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------

# Reset from the synchronizer flop in kd_top
kd_input reg rst_ni

# Line of the op in the kd_l2tag P1 register, and the entry viewed in P2
kd_input reg  lookup_addr_i*
kd_input near info_id_i*

# Command of kd_l2tag from its P4 registers
kd_input near cmd_valid_i
kd_input reg  cmd_i*

# Merge mask from kd_l2data D2: the valid is gated by the end of a hold, the
# entry and mask come from the D2 registers
kd_input logic mask_valid_i
kd_input reg   {mask_id_i* mask_i*}

# Ready terms of the kd_l2tag P0 arbitration, which move only the offers
kd_input late {fill_ready_i target_ready_i far_ready_i}

# From kd_axi: the read ready and the head of the fill queue
kd_input near {rd_req_ready_i mem_fill_valid_i mem_fill_i*}

# Answer of the kd_evict check of the line that this block picked
kd_input answer check_hit_i

# From kd_evict: the forward ready behind its victim compare, the forwarded
# valid from a flop, and the ok flag and line after gates and the
# register-file read
kd_input late fwd_req_ready_i
kd_input reg  fwd_rsp_valid_i
kd_input near {fwd_rsp_i* fwd_rsp_ok_i}

# Far-atomic port of kd_top
kd_input ext {far_req_ready_i far_rsp_valid_i far_rsp_i*}

# Current-bit clear, registered in kd_epoch
kd_input reg epoch_adv_i

# ----------------------------------------------------------------------------
# Outputs
# ----------------------------------------------------------------------------

# Answers of the kd_l2tag P1 lookup, registered there
kd_output answer {lookup_hit_o lookup_id_o* lookup_locked_o*}

# View of the entry that kd_l2tag names in P2, and the entry flags
kd_output logic info_o*
kd_output near  free_o*
kd_output reg   current_o*

# Into the kd_l2tag P0 arbitration, from the offer registers
kd_output near {target_valid_o fill_valid_o fill_op_o*}
kd_output reg  {target_op_o* far_valid_o far_op_o*}

# Into kd_axi: the read request from the send register, and the take of a
# fill whose list was read in the cycle before
kd_output reg  {rd_req_valid_o rd_req_o*}
kd_output near mem_fill_ready_o

# Read error event from the flops of kd_axi, and the line of that entry for
# the error event register of the slice top
kd_input  reg    {rd_err_valid_i rd_err_id_i*}
kd_output answer rd_err_addr_o*

# Line of the picked entry, answered by kd_evict in the same cycle
kd_output lookup check_addr_o*

# Forward request into kd_evict, from the send register
kd_output reg {fwd_req_valid_o fwd_req_o*}

# Far-atomic port of kd_top
kd_output ext {far_req_valid_o far_req_o* far_rsp_ready_o}

# Far error into the error events of the slice top, behind the far response
# of kd_top and the line picked by its id
kd_output logic {far_err_valid_o far_err_addr_o*}

kd_check_ports

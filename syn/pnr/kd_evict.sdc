# ============================================================================
# kd_evict.sdc
# Port budgets of kd_evict in the reduced slice
# ============================================================================

# Clock insertion delay, midway between the earliest and latest sink of the
# kd_evict clock tree before its timing repair (240.2 to 335.5 ps WC,
# 164.7 to 227.8 ps BC, at 16 entries)
set kd_insertion_wc 288
set kd_insertion_bc 196

source $::env(KD_BUDGET_TCL)

# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------

# Reset from the synchronizer flop in kd_top
kd_input reg rst_ni

# Victim from kd_l2data D2: the valid is gated by the D2 advance, the line
# comes from the D2 registers
kd_input logic alloc_valid_i
kd_input reg   alloc_i*

# Line of the op in the kd_l2tag P1 register
kd_input reg lookup_addr_i*

# Line of the entry that kd_mshr picked, selected from its 48 entries
kd_input lookup check_addr_i*

# From the send register of kd_mshr
kd_input reg {fwd_req_valid_i fwd_req_i*}

# Current-bit clear, registered in kd_epoch
kd_input reg epoch_adv_i

# From kd_axi: the queue ready is decoded from flops, the write response is
# registered
kd_input near wr_req_ready_i
kd_input reg  {wr_rsp_valid_i wr_rsp_i*}

# ----------------------------------------------------------------------------
# Outputs
# ----------------------------------------------------------------------------

# Credit return into the write-back credit counter of the slice
kd_output near alloc_credit_o

# Answers of the P1 lookup of kd_l2tag and the read-issue check of kd_mshr
kd_output answer {lookup_hit_o lookup_o* check_hit_o}

# Forward ready, from the allocation stage registers and the requested entry.
# It is kept at the late split that kd_mshr expects.
kd_output late fwd_req_ready_o

# Forwarded line: the valid from a flop, the data from the register-file
# read, and the ok flag masked by two other flags after its flop. The flag is
# listed with the data because the pattern fwd_rsp_o* matches it too.
kd_output reg  fwd_rsp_valid_o
kd_output near {fwd_rsp_o* fwd_rsp_ok_o}

# Head of the write queue into kd_axi
kd_output near {wr_req_valid_o wr_req_o*}

# Entry flags into kd_journal, widely loaded inside
kd_output near busy_o*

# The write response of kd_axi passed on to kd_journal, after one boundary
kd_output mid done_valid_o
kd_output mid done_o*

# Line of the retired entry, picked by its id. Only the slice error log reads
# it, into the address register of its pending write error after one select.
kd_output late done_addr_o*

kd_check_ports

# ============================================================================
# kd_evict.sdc
# Port budgets of kd_evict in the reduced slice
# ============================================================================

source $::env(KD_BUDGET_TCL)

# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------

# Reset from the synchronizer flop in kd_top
kd_input reg rst_ni

# Victim from kd_l2data D2: the line comes from the D2 registers, and its
# valid is gated by the D2 advance
kd_input logic alloc_valid_i
kd_input reg   alloc_i*

# Line of the op in the kd_l2tag P1 register
kd_input reg lookup_addr_i*

# Line of the entry that kd_mshr picked, selected from its 48 entries
kd_input lookup check_addr_i*

# From the send register of kd_mshr
kd_input reg {fwd_req_valid_i fwd_req_i*}

# From kd_epoch, an acquire advance or the journal's invalidate pulse
kd_input logic epoch_adv_i

# From kd_axi: the queue ready is logic, the write response is registered
kd_input logic wr_req_ready_i
kd_input reg   {wr_rsp_valid_i wr_rsp_i*}

# ----------------------------------------------------------------------------
# Outputs
# ----------------------------------------------------------------------------

# Credit return into the write-back credit counter of the slice
kd_output logic alloc_credit_o

# Answers of the P1 lookup of kd_l2tag and the read-issue check of kd_mshr
kd_output answer {lookup_hit_o lookup_o* check_hit_o}

# Into the forward handshake and fill selection of kd_mshr
kd_output logic {fwd_req_ready_o fwd_rsp_valid_o fwd_rsp_o* fwd_rsp_ok_o}

# Into the write queues of kd_axi
kd_output logic {wr_req_valid_o wr_req_o*}

# Into kd_journal, the slice error events and the write-back counter
kd_output logic {busy_o* done_valid_o done_o* done_addr_o*}

kd_check_ports

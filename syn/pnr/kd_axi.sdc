# ============================================================================
# kd_axi.sdc
# Port budgets of kd_axi in the reduced slice
# ============================================================================

# Clock insertion delay, midway between the earliest and latest sink of the
# routed kd_axi clock tree (make pnr sign-off, 177.1 to 237.9 ps WC, 105.2 to
# 171.9 ps BC)
set kd_insertion_wc 207
set kd_insertion_bc 138

source $::env(KD_BUDGET_TCL)

# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------

# Reset from the synchronizer flop in kd_top
kd_input reg rst_ni

# From the send register of kd_mshr
kd_input reg {rd_req_valid_i rd_req_i*}

# Room of the fill offer queue of kd_mshr
kd_input near fill_ready_i

# Head of the kd_evict write queue
kd_input near {wr_req_valid_i wr_req_i*}

# AXI4 master port of kd_top
kd_input ext {m_axi_aw_ready_i m_axi_w_ready_i m_axi_ar_ready_i}
kd_input ext {m_axi_b_valid_i m_axi_b_i* m_axi_r_valid_i m_axi_r_i*}

# ----------------------------------------------------------------------------
# Outputs
# ----------------------------------------------------------------------------

# Queue readies, decoded from flops
kd_output near {rd_req_ready_o wr_req_ready_o}

# Head register of the fill queue. kd_mshr keeps the near split for it.
kd_output near {fill_valid_o fill_o*}

# Registered write response into kd_evict
kd_output reg {wr_rsp_valid_o wr_rsp_o*}

# Read error event from flops. kd_mshr picks the entry line by its id.
kd_output reg {rd_err_valid_o rd_err_id_o*}

# AXI4 master port of kd_top
kd_output ext {m_axi_aw_valid_o m_axi_aw_o* m_axi_w_valid_o m_axi_w_o*}
kd_output ext {m_axi_ar_valid_o m_axi_ar_o* m_axi_b_ready_o m_axi_r_ready_o}

kd_check_ports

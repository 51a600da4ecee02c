# ============================================================================
# kd_l2data.sdc
# Port budgets of kd_l2data with kd_atomic in the reduced slice
# ============================================================================

# Clock insertion delay, midway between the earliest and latest sink of the
# kd_l2data clock tree before its timing repair (314.0 to 540.8 ps WC, 231.5
# to 405.6 ps BC, with clk_i at the middle of the bottom edge)
set kd_insertion_wc 427
set kd_insertion_bc 319

source $::env(KD_BUDGET_TCL)

# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------

# Reset from the synchronizer flop in kd_top
kd_input reg rst_ni

# Constant per instance, given a flop's budget
kd_input reg slice_id_i*

# Data op from the kd_l2tag P4 registers, and the P1 line for the probe
kd_input reg {dop_valid_i dop_i* probe_addr_i*}

# ----------------------------------------------------------------------------
# Outputs
# ----------------------------------------------------------------------------

# Answer of the kd_l2tag P1 probe, registered in P2
kd_output answer probe_hit_o

# Response into the queue select of kd_l2rspq
kd_output near {rsp_valid_o rsp_o*}

# D2 results at the end of a fill's hold, with their data from the D2 registers
kd_output logic {wb_valid_o mask_valid_o maint_done_o rel_valid_o}
kd_output reg   {wb_o* mask_id_o* mask_o* rel_src_o* rel_tag_o*}

kd_check_ports

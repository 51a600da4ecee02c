// ============================================================================
// kd_units.f
// Unit sources above the primitives
// ============================================================================

rtl/l1/kd_l1_mshr.sv
rtl/l1/kd_l1_rspbuf.sv
rtl/l1/kd_l1d.sv
rtl/l1/kd_scope.sv
rtl/xbar/kd_xbar_inbuf.sv
rtl/xbar/kd_xbar_switch.sv
rtl/xbar/kd_xbar.sv
-f rtl/kd_l2.f
rtl/top/kd_csr.sv
rtl/top/kd_core_group.sv
rtl/top/kd_top.sv

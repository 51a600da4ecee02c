// ============================================================================
// xbar_tb.f
// Crossbar unit testbench sources
// ============================================================================

-f rtl/kd_prim.f
-f rtl/kd_ram_sim.f
rtl/xbar/kd_xbar_inbuf.sv
rtl/xbar/kd_xbar_switch.sv
rtl/xbar/kd_xbar.sv
dv/unit/xbar/kd_xbar_tb.sv

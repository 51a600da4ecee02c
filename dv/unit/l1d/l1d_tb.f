// ============================================================================
// l1d_tb.f
// Sources of the kd_scope and kd_l1d testbench
// ============================================================================

+incdir+rtl
-f rtl/kd_prim.f
-f rtl/kd_ram_sim.f
rtl/l1/kd_l1_mshr.sv
rtl/l1/kd_l1_rspbuf.sv
rtl/l1/kd_l1d.sv
rtl/l1/kd_scope.sv
dv/unit/l1d/tb_l1d.sv

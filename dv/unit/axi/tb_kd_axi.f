// ============================================================================
// tb_kd_axi.f
// Sources of the kd_axi testbench
// ============================================================================

+incdir+rtl
-f rtl/kd_prim.f
-f rtl/kd_ram_sim.f
rtl/l2/kd_axi.sv
dv/unit/axi/tb_axi_pkg.sv
dv/unit/axi/tb_axi_mem.sv
dv/unit/axi/tb_kd_axi.sv

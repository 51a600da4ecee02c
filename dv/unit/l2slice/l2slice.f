// ============================================================================
// l2slice.f
// L2 slice sources for the bring-up bench
// ============================================================================

+incdir+rtl
-f rtl/kd_prim.f
-f rtl/kd_ram_sim.f
-f rtl/kd_l2.f

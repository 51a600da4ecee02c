// ============================================================================
// l2slice_tb.f
// Sources of the slice testbench
// ============================================================================

+incdir+rtl
+incdir+dv/unit/l2slice_tb
-f rtl/kd_prim.f
-f rtl/kd_ram_sim.f
-f rtl/kd_l2.f
dv/unit/l2slice_tb/tb_l2slice_pkg.sv
dv/unit/l2slice_tb/tb_l2slice_memory.sv
dv/unit/l2slice_tb/tb_l2slice.sv
formal/kd_dirty_once_sva.sv
formal/kd_slice_order_sva.sv
formal/kd_release_bound_sva.sv
formal/kd_maint_wait_sva.sv
formal/kd_epoch_fresh_sva.sv
formal/kd_l2slice_sva.sv

// ============================================================================
// tb.f
// Top-level testbench sources with the design
// ============================================================================

-f rtl/kd_prim.f
-f rtl/kd_ram_sim.f
-f rtl/kd_units.f
+incdir+rtl
+incdir+dv/tb
dv/model/kd_ref_pkg.sv
dv/tb/kd_tb_pkg.sv
dv/tb/kd_tb_core_agent.sv
dv/tb/kd_tb_axi_memory.sv
dv/tb/kd_tb_far_atomic.sv
dv/tb/tb_kd_top.sv
formal/kd_dirty_once_sva.sv
formal/kd_slice_order_sva.sv
formal/kd_release_bound_sva.sv
formal/kd_maint_wait_sva.sv
formal/kd_epoch_fresh_sva.sv
formal/kd_l2slice_sva.sv

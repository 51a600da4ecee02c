// ============================================================================
// tb_l2slice_bringup.f
// L2 slice bring-up bench sources
// ============================================================================

-f dv/unit/l2slice/l2slice.f
+incdir+dv/unit/l2slice
dv/unit/l2slice/tb_l2slice_bringup.sv
formal/kd_dirty_once_sva.sv
formal/kd_slice_order_sva.sv
formal/kd_release_bound_sva.sv
formal/kd_maint_wait_sva.sv
formal/kd_epoch_fresh_sva.sv
formal/kd_l2slice_sva.sv

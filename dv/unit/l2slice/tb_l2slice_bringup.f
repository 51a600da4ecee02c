// ============================================================================
// tb_l2slice_bringup.f
// L2 slice bring-up bench sources
// ============================================================================

-f dv/unit/l2slice/l2slice.f
dv/unit/l2slice/tb_l2slice_bringup.sv

// ============================================================================
// kd_l2.f
// L2 slice sources
// ============================================================================

rtl/l2/kd_l2_pkg.sv
rtl/l2/kd_far.sv
rtl/l2/kd_mshr_list.sv
rtl/l2/kd_mshr.sv
rtl/l2/kd_l2action.sv
rtl/l2/kd_l2tag.sv
rtl/l2/kd_epoch.sv
rtl/l2/kd_atomic.sv
rtl/l2/kd_l2data.sv
rtl/l2/kd_evict.sv
rtl/l2/kd_axi.sv
rtl/l2/kd_journal.sv
rtl/l2/kd_l2ingress.sv
rtl/l2/kd_l2rspq.sv
rtl/l2/kd_l2slice.sv

// ============================================================================
// kd_prim.f
// Package and flop-based primitives
// ============================================================================

+incdir+rtl
rtl/kd_pkg.sv
rtl/prim/kd_fifo.sv
rtl/prim/kd_rr_arb.sv
rtl/prim/kd_credit.sv
rtl/prim/kd_prio_enc.sv
rtl/prim/kd_rst_sync.sv

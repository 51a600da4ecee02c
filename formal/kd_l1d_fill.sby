# ============================================================================
# kd_l1d_fill.sby
# No L1 fill older than the last acquire, by induction
# ============================================================================

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DKD_CFG_FORMAL --top kd_l1d_fv kd_pkg.sv kd_fifo.sv kd_prio_enc.sv kd_ram_sp.sv kd_ram_1r1w.sv kd_l1_mshr.sv kd_l1_rspbuf.sv kd_l1d.sv kd_fv_stale_fifo.sv kd_l1d_fv.sv
prep -top kd_l1d_fv
flatten
memory_map
opt -fast
simplemap t:$*dff*
opt_clean

[files]
../rtl/kd_pkg.sv
../rtl/kd_assert.svh
../rtl/prim/kd_fifo.sv
../rtl/prim/kd_prio_enc.sv
../rtl/prim/kd_ram_sp.sv
../rtl/prim/kd_ram_1r1w.sv
../rtl/l1/kd_l1_mshr.sv
../rtl/l1/kd_l1_rspbuf.sv
../rtl/l1/kd_l1d.sv
kd_fv_stale_fifo.sv
kd_l1d_fv.sv

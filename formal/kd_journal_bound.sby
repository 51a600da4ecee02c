# ============================================================================
# kd_journal_bound.sby
# Release pass finishes within a bound, bounded proof
# ============================================================================

[options]
mode bmc
depth 70
timeout 290

[engines]
abc bmc3

[script]
read_slang -DFORMAL -DKD_CFG_FORMAL --top kd_journal_fv kd_pkg.sv kd_l2_pkg.sv kd_fifo.sv kd_prio_enc.sv kd_ram_1r1w.sv kd_journal.sv kd_journal_fv.sv
prep -top kd_journal_fv
flatten
memory_map
opt -fast
simplemap t:$*dff*
opt_clean

[files]
../rtl/kd_pkg.sv
../rtl/kd_assert.svh
../rtl/l2/kd_l2_pkg.sv
../rtl/prim/kd_fifo.sv
../rtl/prim/kd_prio_enc.sv
../rtl/prim/kd_ram_1r1w.sv
../rtl/l2/kd_journal.sv
kd_journal_fv.sv

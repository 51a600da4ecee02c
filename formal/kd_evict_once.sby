# ============================================================================
# kd_evict_once.sby
# Dirty byte written to memory once, newest value kept
# ============================================================================

[options]
mode bmc
depth 15
timeout 1500

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DKD_CFG_FORMAL --top kd_evict_fv kd_pkg.sv kd_fifo.sv kd_prio_enc.sv kd_ram_1r1w.sv kd_evict.sv kd_axi.sv kd_evict_fv.sv
prep -top kd_evict_fv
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
../rtl/prim/kd_ram_1r1w.sv
../rtl/l2/kd_evict.sv
../rtl/l2/kd_axi.sv
kd_evict_fv.sv

# ============================================================================
# m038.sby
# Mutant m038 of kd_epoch proved equal to the original
# ============================================================================

[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang -DFORMAL -DKD_CFG_FORMAL --top kd_epoch_miter kd_pkg.sv kd_l2_pkg.sv kd_prio_enc.sv kd_epoch.sv kd_epoch_mutant.sv kd_epoch_miter.sv
prep -top kd_epoch_miter
flatten
memory_map
async2sync
opt -fast
simplemap t:$*dff*
opt_clean

[files]
rtl/kd_pkg.sv
rtl/kd_assert.svh
rtl/l2/kd_l2_pkg.sv
rtl/prim/kd_prio_enc.sv
rtl/l2/kd_epoch.sv
kd_epoch_mutant.sv mutant/kd_epoch.sv
kd_epoch_miter.sv

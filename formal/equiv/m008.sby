# ============================================================================
# m008.sby
# Mutant m008 of kd_scope proved equal to the original
# ============================================================================

[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang -DFORMAL -DKD_CFG_FORMAL --top kd_scope_miter kd_pkg.sv kd_scope.sv kd_scope_mutant.sv kd_scope_miter.sv
prep -top kd_scope_miter
flatten
async2sync
opt -fast
simplemap t:$*dff*
opt_clean

[files]
rtl/kd_pkg.sv
rtl/kd_assert.svh
rtl/l1/kd_scope.sv
kd_scope_mutant.sv mutant/kd_scope.sv
kd_scope_miter.sv

# ============================================================================
# kd_scope_bound.sby
# Fence sequencer answers within a bound, unbounded proof
# ============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -DKD_CFG_FORMAL --top kd_scope_fv kd_pkg.sv kd_scope.sv kd_scope_fv.sv
prep -top kd_scope_fv
flatten
memory_map
opt -fast
simplemap t:$*dff*
opt_clean

[files]
../rtl/kd_pkg.sv
../rtl/kd_assert.svh
../rtl/l1/kd_scope.sv
kd_scope_fv.sv

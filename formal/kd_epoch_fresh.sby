# ============================================================================
# kd_epoch_fresh.sby
# No stale fill looks fresh across epoch wraps
# ============================================================================

[tasks]
bmc default
abcbmc
pdr

[options]
bmc: mode bmc
bmc: depth 20
pdr: mode prove
abcbmc: mode bmc
abcbmc: depth 60
abcbmc: timeout 900
bmc: timeout 290
pdr: timeout 1800

[engines]
bmc: smtbmc yices
pdr: abc pdr
abcbmc: abc bmc3

[script]
read_slang -DFORMAL -DKD_CFG_FORMAL --top kd_epoch_fv kd_pkg.sv kd_prio_enc.sv kd_ram_1r1w.sv kd_l2_pkg.sv kd_l2action.sv kd_l2tag.sv kd_epoch.sv kd_epoch_fv.sv
prep -top kd_epoch_fv
flatten
memory_map
opt -fast
simplemap t:$*dff*
opt_clean

[files]
../rtl/kd_pkg.sv
../rtl/kd_assert.svh
../rtl/prim/kd_prio_enc.sv
../rtl/prim/kd_ram_1r1w.sv
../rtl/l2/kd_l2_pkg.sv
../rtl/l2/kd_l2action.sv
../rtl/l2/kd_l2tag.sv
../rtl/l2/kd_epoch.sv
kd_epoch_fv.sv

# ============================================================================
# kd_epoch_fresh.sby
# No stale fill looks fresh across epoch wraps
# ============================================================================

# The induction invariants of kd_epoch_fv.sv are compiled in for the task
# induct only. The bounded tasks check the property alone.
[tasks]
induct default
bmc
abcbmc
pdr

[options]
induct: mode prove
induct: depth 2
bmc: mode bmc
bmc: depth 20
abcbmc: mode bmc
abcbmc: depth 60
pdr: mode prove

[engines]
induct: smtbmc yices
bmc: smtbmc yices
abcbmc: abc bmc3
pdr: abc pdr

[script]
induct: read_slang -DKD_FV_INDUCT -DFORMAL -DKD_CFG_FORMAL --top kd_epoch_fv kd_pkg.sv kd_prio_enc.sv kd_ram_1r1w.sv kd_l2_pkg.sv kd_l2action.sv kd_l2tag.sv kd_epoch.sv kd_epoch_fv.sv
bmc: read_slang -DFORMAL -DKD_CFG_FORMAL --top kd_epoch_fv kd_pkg.sv kd_prio_enc.sv kd_ram_1r1w.sv kd_l2_pkg.sv kd_l2action.sv kd_l2tag.sv kd_epoch.sv kd_epoch_fv.sv
abcbmc: read_slang -DFORMAL -DKD_CFG_FORMAL --top kd_epoch_fv kd_pkg.sv kd_prio_enc.sv kd_ram_1r1w.sv kd_l2_pkg.sv kd_l2action.sv kd_l2tag.sv kd_epoch.sv kd_epoch_fv.sv
pdr: read_slang -DFORMAL -DKD_CFG_FORMAL --top kd_epoch_fv kd_pkg.sv kd_prio_enc.sv kd_ram_1r1w.sv kd_l2_pkg.sv kd_l2action.sv kd_l2tag.sv kd_epoch.sv kd_epoch_fv.sv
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

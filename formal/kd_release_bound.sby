# ============================================================================
# kd_release_bound.sby
# Release answered within a bound on the slice
# ============================================================================

# Atomics are excluded, so the ALU result is cut to a free value.
# The reach task states each cover as a failing assertion.
[tasks]
bmc default
reach
contract

[options]
mode bmc
bmc: depth 26
reach: depth 60
contract: depth 30

[engines]
abc bmc3

[script]
bmc: read_slang -DFORMAL -DKD_CFG_FORMAL -DKD_FV_BOUND -G REQ_MAX=1 -G WALK_MAX=0 -G PROMPT=1 -G RELEASE_BOUND=16 --top kd_l2slice_fv kd_pkg.sv kd_fifo.sv kd_rr_arb.sv kd_credit.sv kd_prio_enc.sv kd_ram_sp.sv kd_ram_1r1w.sv kd_l2_pkg.sv kd_far.sv kd_mshr_list.sv kd_mshr.sv kd_l2action.sv kd_l2tag.sv kd_epoch.sv kd_atomic.sv kd_l2data.sv kd_evict.sv kd_axi.sv kd_journal.sv kd_l2ingress.sv kd_l2rspq.sv kd_l2slice.sv kd_dirty_once_sva.sv kd_release_bound_sva.sv kd_l2slice_fv.sv
contract: read_slang -DKD_FV_CONTRACT -DFORMAL -DKD_CFG_FORMAL -DKD_FV_BOUND -G REQ_MAX=4 -G WALK_MAX=1 -G PROMPT=1 -G RELEASE_BOUND=100 -G MAINT_WAIT_MAX=11 -G RETIRE_MAX=8 --top kd_l2slice_fv kd_pkg.sv kd_fifo.sv kd_rr_arb.sv kd_credit.sv kd_prio_enc.sv kd_ram_sp.sv kd_ram_1r1w.sv kd_l2_pkg.sv kd_far.sv kd_mshr_list.sv kd_mshr.sv kd_l2action.sv kd_l2tag.sv kd_epoch.sv kd_atomic.sv kd_l2data.sv kd_evict.sv kd_axi.sv kd_journal.sv kd_l2ingress.sv kd_l2rspq.sv kd_l2slice.sv kd_dirty_once_sva.sv kd_release_bound_sva.sv kd_l2slice_fv.sv
reach: read_slang -DKD_FV_REACH -DFORMAL -DKD_CFG_FORMAL -DKD_FV_BOUND -G REQ_MAX=1 -G WALK_MAX=0 -G PROMPT=1 -G RELEASE_BOUND=16 --top kd_l2slice_fv kd_pkg.sv kd_fifo.sv kd_rr_arb.sv kd_credit.sv kd_prio_enc.sv kd_ram_sp.sv kd_ram_1r1w.sv kd_l2_pkg.sv kd_far.sv kd_mshr_list.sv kd_mshr.sv kd_l2action.sv kd_l2tag.sv kd_epoch.sv kd_atomic.sv kd_l2data.sv kd_evict.sv kd_axi.sv kd_journal.sv kd_l2ingress.sv kd_l2rspq.sv kd_l2slice.sv kd_dirty_once_sva.sv kd_release_bound_sva.sv kd_l2slice_fv.sv
prep -top kd_l2slice_fv
cutpoint w:u_slice.u_data.amo_result w:u_slice.u_data.amo_old_spread
memory_map
opt -fast
techmap
opt -fast
opt_clean

[files]
../rtl/kd_pkg.sv
../rtl/kd_assert.svh
../rtl/prim/kd_fifo.sv
../rtl/prim/kd_rr_arb.sv
../rtl/prim/kd_credit.sv
../rtl/prim/kd_prio_enc.sv
../rtl/prim/kd_ram_sp.sv
../rtl/prim/kd_ram_1r1w.sv
../rtl/l2/kd_l2_pkg.sv
../rtl/l2/kd_far.sv
../rtl/l2/kd_mshr_list.sv
../rtl/l2/kd_mshr.sv
../rtl/l2/kd_l2action.sv
../rtl/l2/kd_l2tag.sv
../rtl/l2/kd_epoch.sv
../rtl/l2/kd_atomic.sv
../rtl/l2/kd_l2data.sv
../rtl/l2/kd_evict.sv
../rtl/l2/kd_axi.sv
../rtl/l2/kd_journal.sv
../rtl/l2/kd_l2ingress.sv
../rtl/l2/kd_l2rspq.sv
../rtl/l2/kd_l2slice.sv
kd_dirty_once_sva.sv
kd_release_bound_sva.sv
kd_l2slice_fv.sv

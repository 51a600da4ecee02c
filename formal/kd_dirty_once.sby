# ============================================================================
# kd_dirty_once.sby
# Dirty byte of the slice written once and never lost
# ============================================================================

# Atomics are excluded, so the ALU result is cut to a free value. The tasks
# release and walk run the narrow scenarios of a store followed by a release
# or a walk command, deeper than their longest trace. The reach tasks state
# covers as failing assertions. The release and walk tasks run bmc3 on
# Glucose, which reaches their depth in a fraction of the CPU time of the
# default solver, while the shallower tasks gain nothing from it.
[tasks]
bmc default
reach
release
release_reach
walk
walk_reach

[options]
mode bmc
bmc: depth 32
reach: depth 60
release: depth 61
release_reach: depth 60
walk: depth 53
walk_reach: depth 60

[engines]
bmc: abc bmc3
reach: abc bmc3
release: abc bmc3 -g
release_reach: abc bmc3
walk: abc bmc3 -g
walk_reach: abc bmc3

[script]
bmc: read_slang -DFORMAL -DKD_CFG_FORMAL -G REQ_MAX=2 -G PROMPT=1 --top kd_l2slice_fv kd_pkg.sv kd_fifo.sv kd_rr_arb.sv kd_credit.sv kd_prio_enc.sv kd_ram_sp.sv kd_ram_1r1w.sv kd_l2_pkg.sv kd_far.sv kd_mshr_list.sv kd_mshr.sv kd_l2action.sv kd_l2tag.sv kd_epoch.sv kd_atomic.sv kd_l2data.sv kd_evict.sv kd_axi.sv kd_journal.sv kd_l2ingress.sv kd_l2rspq.sv kd_l2slice.sv kd_dirty_once_sva.sv kd_l2slice_fv.sv
reach: read_slang -DKD_FV_REACH -DFORMAL -DKD_CFG_FORMAL -G REQ_MAX=2 -G PROMPT=1 --top kd_l2slice_fv kd_pkg.sv kd_fifo.sv kd_rr_arb.sv kd_credit.sv kd_prio_enc.sv kd_ram_sp.sv kd_ram_1r1w.sv kd_l2_pkg.sv kd_far.sv kd_mshr_list.sv kd_mshr.sv kd_l2action.sv kd_l2tag.sv kd_epoch.sv kd_atomic.sv kd_l2data.sv kd_evict.sv kd_axi.sv kd_journal.sv kd_l2ingress.sv kd_l2rspq.sv kd_l2slice.sv kd_dirty_once_sva.sv kd_l2slice_fv.sv
release: read_slang -DFORMAL -DKD_CFG_FORMAL -G REQ_MAX=2 -G WALK_MAX=0 -G SCENARIO=1 -G DONE_BY=58 -G PROMPT=1 --top kd_l2slice_fv kd_pkg.sv kd_fifo.sv kd_rr_arb.sv kd_credit.sv kd_prio_enc.sv kd_ram_sp.sv kd_ram_1r1w.sv kd_l2_pkg.sv kd_far.sv kd_mshr_list.sv kd_mshr.sv kd_l2action.sv kd_l2tag.sv kd_epoch.sv kd_atomic.sv kd_l2data.sv kd_evict.sv kd_axi.sv kd_journal.sv kd_l2ingress.sv kd_l2rspq.sv kd_l2slice.sv kd_dirty_once_sva.sv kd_l2slice_fv.sv
release_reach: read_slang -DKD_FV_REACH -DKD_FV_REACH_LATE -DKD_FV_REACH_RELEASE -DFORMAL -DKD_CFG_FORMAL -G REQ_MAX=2 -G WALK_MAX=0 -G SCENARIO=1 -G DONE_BY=127 -G PROMPT=1 --top kd_l2slice_fv kd_pkg.sv kd_fifo.sv kd_rr_arb.sv kd_credit.sv kd_prio_enc.sv kd_ram_sp.sv kd_ram_1r1w.sv kd_l2_pkg.sv kd_far.sv kd_mshr_list.sv kd_mshr.sv kd_l2action.sv kd_l2tag.sv kd_epoch.sv kd_atomic.sv kd_l2data.sv kd_evict.sv kd_axi.sv kd_journal.sv kd_l2ingress.sv kd_l2rspq.sv kd_l2slice.sv kd_dirty_once_sva.sv kd_l2slice_fv.sv
walk: read_slang -DFORMAL -DKD_CFG_FORMAL -G REQ_MAX=1 -G WALK_MAX=1 -G SCENARIO=2 -G DONE_BY=49 -G PROMPT=1 --top kd_l2slice_fv kd_pkg.sv kd_fifo.sv kd_rr_arb.sv kd_credit.sv kd_prio_enc.sv kd_ram_sp.sv kd_ram_1r1w.sv kd_l2_pkg.sv kd_far.sv kd_mshr_list.sv kd_mshr.sv kd_l2action.sv kd_l2tag.sv kd_epoch.sv kd_atomic.sv kd_l2data.sv kd_evict.sv kd_axi.sv kd_journal.sv kd_l2ingress.sv kd_l2rspq.sv kd_l2slice.sv kd_dirty_once_sva.sv kd_l2slice_fv.sv
walk_reach: read_slang -DKD_FV_REACH -DKD_FV_REACH_LATE -DFORMAL -DKD_CFG_FORMAL -G REQ_MAX=1 -G WALK_MAX=1 -G SCENARIO=2 -G DONE_BY=127 -G PROMPT=1 --top kd_l2slice_fv kd_pkg.sv kd_fifo.sv kd_rr_arb.sv kd_credit.sv kd_prio_enc.sv kd_ram_sp.sv kd_ram_1r1w.sv kd_l2_pkg.sv kd_far.sv kd_mshr_list.sv kd_mshr.sv kd_l2action.sv kd_l2tag.sv kd_epoch.sv kd_atomic.sv kd_l2data.sv kd_evict.sv kd_axi.sv kd_journal.sv kd_l2ingress.sv kd_l2rspq.sv kd_l2slice.sv kd_dirty_once_sva.sv kd_l2slice_fv.sv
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
kd_l2slice_fv.sv

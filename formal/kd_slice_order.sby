# ============================================================================
# kd_slice_order.sby
# Same-address order of one source through the slice
# ============================================================================

# Atomics are excluded, so the ALU result is cut to a free value. The task
# pair runs the narrow scenario of two requests at most four cycles apart,
# deeper than its longest trace. The reach tasks state covers as failing
# assertions, one event per task.
[tasks]
bmc default
reach
pair
pair_reach
pair_miss

[options]
mode bmc
bmc: depth 26
reach: depth 60
pair: depth 44
pair_reach: depth 60
pair_miss: depth 60

[engines]
abc bmc3

[script]
bmc: read_slang -DFORMAL -DKD_CFG_FORMAL -DKD_FV_ORDER -G REQ_MAX=2 -G PROMPT=1 --top kd_l2slice_fv kd_pkg.sv kd_fifo.sv kd_rr_arb.sv kd_credit.sv kd_prio_enc.sv kd_ram_sp.sv kd_ram_1r1w.sv kd_l2_pkg.sv kd_far.sv kd_mshr_list.sv kd_mshr.sv kd_l2action.sv kd_l2tag.sv kd_epoch.sv kd_atomic.sv kd_l2data.sv kd_evict.sv kd_axi.sv kd_journal.sv kd_l2ingress.sv kd_l2rspq.sv kd_l2slice.sv kd_dirty_once_sva.sv kd_slice_order_sva.sv kd_l2slice_fv.sv
reach: read_slang -DKD_FV_REACH -DFORMAL -DKD_CFG_FORMAL -DKD_FV_ORDER -G REQ_MAX=2 -G PROMPT=1 --top kd_l2slice_fv kd_pkg.sv kd_fifo.sv kd_rr_arb.sv kd_credit.sv kd_prio_enc.sv kd_ram_sp.sv kd_ram_1r1w.sv kd_l2_pkg.sv kd_far.sv kd_mshr_list.sv kd_mshr.sv kd_l2action.sv kd_l2tag.sv kd_epoch.sv kd_atomic.sv kd_l2data.sv kd_evict.sv kd_axi.sv kd_journal.sv kd_l2ingress.sv kd_l2rspq.sv kd_l2slice.sv kd_dirty_once_sva.sv kd_slice_order_sva.sv kd_l2slice_fv.sv
pair: read_slang -DFORMAL -DKD_CFG_FORMAL -DKD_FV_ORDER -G REQ_MAX=2 -G SCENARIO=3 -G PAIR_GAP=4 -G DONE_BY=40 -G PROMPT=1 --top kd_l2slice_fv kd_pkg.sv kd_fifo.sv kd_rr_arb.sv kd_credit.sv kd_prio_enc.sv kd_ram_sp.sv kd_ram_1r1w.sv kd_l2_pkg.sv kd_far.sv kd_mshr_list.sv kd_mshr.sv kd_l2action.sv kd_l2tag.sv kd_epoch.sv kd_atomic.sv kd_l2data.sv kd_evict.sv kd_axi.sv kd_journal.sv kd_l2ingress.sv kd_l2rspq.sv kd_l2slice.sv kd_dirty_once_sva.sv kd_slice_order_sva.sv kd_l2slice_fv.sv
pair_reach: read_slang -DKD_FV_REACH -DKD_FV_REACH_LATE -DFORMAL -DKD_CFG_FORMAL -DKD_FV_ORDER -G REQ_MAX=2 -G SCENARIO=3 -G PAIR_GAP=4 -G DONE_BY=127 -G PROMPT=1 --top kd_l2slice_fv kd_pkg.sv kd_fifo.sv kd_rr_arb.sv kd_credit.sv kd_prio_enc.sv kd_ram_sp.sv kd_ram_1r1w.sv kd_l2_pkg.sv kd_far.sv kd_mshr_list.sv kd_mshr.sv kd_l2action.sv kd_l2tag.sv kd_epoch.sv kd_atomic.sv kd_l2data.sv kd_evict.sv kd_axi.sv kd_journal.sv kd_l2ingress.sv kd_l2rspq.sv kd_l2slice.sv kd_dirty_once_sva.sv kd_slice_order_sva.sv kd_l2slice_fv.sv
pair_miss: read_slang -DKD_FV_REACH -DKD_FV_REACH_MISS -DFORMAL -DKD_CFG_FORMAL -DKD_FV_ORDER -G REQ_MAX=2 -G SCENARIO=3 -G PAIR_GAP=4 -G DONE_BY=127 -G PROMPT=1 --top kd_l2slice_fv kd_pkg.sv kd_fifo.sv kd_rr_arb.sv kd_credit.sv kd_prio_enc.sv kd_ram_sp.sv kd_ram_1r1w.sv kd_l2_pkg.sv kd_far.sv kd_mshr_list.sv kd_mshr.sv kd_l2action.sv kd_l2tag.sv kd_epoch.sv kd_atomic.sv kd_l2data.sv kd_evict.sv kd_axi.sv kd_journal.sv kd_l2ingress.sv kd_l2rspq.sv kd_l2slice.sv kd_dirty_once_sva.sv kd_slice_order_sva.sv kd_l2slice_fv.sv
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
kd_slice_order_sva.sv
kd_l2slice_fv.sv

# ============================================================================
# kd_journal_bound.sby
# Release pass of the journal under the pipeline contract
# ============================================================================

# The tasks bmc and serve check that open releases are held and served. The
# task induct proves the pass bound and its parts by 20-induction, with the
# state invariants of the wrapper. The task pass_bmc is its base case alone,
# for planted faults, because smtbmc reports a failed induction step as an
# error and not as a counterexample.
[tasks]
bmc default
serve
induct
pass_bmc

[options]
bmc: mode bmc
bmc: depth 70
serve: mode prove
induct: mode prove
induct: depth 20
pass_bmc: mode bmc
pass_bmc: depth 24

[engines]
bmc: abc bmc3
serve: abc pdr
induct: smtbmc yices
pass_bmc: smtbmc yices

[script]
bmc: read_slang -DFORMAL -DKD_CFG_FORMAL -G CHECK_PASS=0 -G CHECK_PARTS=0 --top kd_journal_fv kd_pkg.sv kd_l2_pkg.sv kd_fifo.sv kd_prio_enc.sv kd_ram_1r1w.sv kd_journal.sv kd_journal_fv.sv
serve: read_slang -DFORMAL -DKD_CFG_FORMAL -G CHECK_PASS=0 -G CHECK_PARTS=0 --top kd_journal_fv kd_pkg.sv kd_l2_pkg.sv kd_fifo.sv kd_prio_enc.sv kd_ram_1r1w.sv kd_journal.sv kd_journal_fv.sv
induct: read_slang -DFORMAL -DKD_CFG_FORMAL -G CHECK_SERVE=0 -G CHECK_STATE=1 --top kd_journal_fv kd_pkg.sv kd_l2_pkg.sv kd_fifo.sv kd_prio_enc.sv kd_ram_1r1w.sv kd_journal.sv kd_journal_fv.sv
pass_bmc: read_slang -DFORMAL -DKD_CFG_FORMAL -G CHECK_SERVE=0 -G CHECK_STATE=1 --top kd_journal_fv kd_pkg.sv kd_l2_pkg.sv kd_fifo.sv kd_prio_enc.sv kd_ram_1r1w.sv kd_journal.sv kd_journal_fv.sv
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

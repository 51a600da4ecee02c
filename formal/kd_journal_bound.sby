# ============================================================================
# kd_journal_bound.sby
# Release pass of the journal under the pipeline contract
# ============================================================================

# The tasks bmc and serve check that open releases are held and served, to a
# depth and for abc pdr. The task parts states the parts of a pass from which
# the pass bound is composed, and the task pass states the pass bound itself.
[tasks]
bmc default
serve
parts
pass

[options]
bmc: mode bmc
bmc: depth 70
serve: mode prove
parts: mode prove
pass: mode prove

[engines]
bmc: abc bmc3
serve: abc pdr
parts: abc pdr
pass: abc pdr

[script]
bmc: read_slang -DFORMAL -DKD_CFG_FORMAL -G CHECK_PASS=0 -G CHECK_PARTS=0 --top kd_journal_fv kd_pkg.sv kd_l2_pkg.sv kd_fifo.sv kd_prio_enc.sv kd_ram_1r1w.sv kd_journal.sv kd_journal_fv.sv
serve: read_slang -DFORMAL -DKD_CFG_FORMAL -G CHECK_PASS=0 -G CHECK_PARTS=0 --top kd_journal_fv kd_pkg.sv kd_l2_pkg.sv kd_fifo.sv kd_prio_enc.sv kd_ram_1r1w.sv kd_journal.sv kd_journal_fv.sv
parts: read_slang -DFORMAL -DKD_CFG_FORMAL -G CHECK_PASS=0 -G GAP_MAX=30 -G TAIL_MAX=30 --top kd_journal_fv kd_pkg.sv kd_l2_pkg.sv kd_fifo.sv kd_prio_enc.sv kd_ram_1r1w.sv kd_journal.sv kd_journal_fv.sv
pass: read_slang -DFORMAL -DKD_CFG_FORMAL -G CHECK_PARTS=0 -G PASS_MAX=256 --top kd_journal_fv kd_pkg.sv kd_l2_pkg.sv kd_fifo.sv kd_prio_enc.sv kd_ram_1r1w.sv kd_journal.sv kd_journal_fv.sv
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

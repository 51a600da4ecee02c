# ============================================================================
# m040.sby
# Mutant m040 of kd_journal proved equal to the original
# ============================================================================

[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang -DFORMAL -DKD_CFG_FORMAL --top kd_journal_miter kd_pkg.sv kd_l2_pkg.sv kd_fifo.sv kd_prio_enc.sv kd_ram_1r1w.sv kd_journal.sv kd_journal_mutant.sv kd_journal_miter.sv
prep -top kd_journal_miter
flatten
# Undefined RAM read data and RAM contents start alike in both copies
setundef -zero -init
memory_map
async2sync
opt -fast
simplemap t:$*dff*
opt_clean

[files]
rtl/kd_pkg.sv
rtl/kd_assert.svh
rtl/l2/kd_l2_pkg.sv
rtl/prim/kd_fifo.sv
rtl/prim/kd_prio_enc.sv
rtl/prim/kd_ram_1r1w.sv
rtl/l2/kd_journal.sv
kd_journal_mutant.sv mutant/kd_journal.sv
kd_journal_miter.sv

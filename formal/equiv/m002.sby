# ============================================================================
# m002.sby
# Mutant m002 of kd_l1_rspbuf proved equal to the original
# ============================================================================

# The inputs are free, so the unit's own assertions, which rely on a legal
# core group around it, are removed and only the miter's equality is proved.
# Registers without a reset start at zero in both copies. Signal
# correspondence (&scorr) then merges every register with its twin by
# induction, which holds for any equal start, and pdr runs on what is left.
[options]
mode prove
timeout 600

[engines]
abc &get -n; &scorr; &put; pdr

[script]
read_slang -DFORMAL -DKD_CFG_FORMAL --top kd_l1_rspbuf_miter kd_pkg.sv kd_fifo.sv kd_ram_1r1w.sv kd_l1_rspbuf.sv kd_l1_rspbuf_mutant.sv kd_l1_rspbuf_miter.sv
prep -top kd_l1_rspbuf_miter
flatten
chformal -remove kd_l1_rspbuf_miter/c:u_gold.* kd_l1_rspbuf_miter/c:u_gate.*
memory_map
setundef -zero -init
async2sync
opt -fast
simplemap t:$*dff*
opt_clean

[files]
rtl/kd_pkg.sv
rtl/kd_assert.svh
rtl/prim/kd_fifo.sv
rtl/prim/kd_ram_1r1w.sv
rtl/l1/kd_l1_rspbuf.sv
kd_l1_rspbuf_mutant.sv mutant/kd_l1_rspbuf.sv
kd_l1_rspbuf_miter.sv

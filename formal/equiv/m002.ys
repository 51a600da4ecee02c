# ============================================================================
# m002.ys
# Mutant m002 of kd_l1d checked equal to the original
# ============================================================================

# Both copies are read apart and compared signal by signal. drain_rsp is the
# mutated net itself and is left out, since it differs whenever it is unused.
read_slang -DSYNTHESIS -DKD_CFG_FORMAL -I rtl --top kd_l1d rtl/kd_pkg.sv rtl/prim/kd_fifo.sv rtl/prim/kd_prio_enc.sv rtl/prim/kd_ram_sp.sv rtl/l1/kd_l1_mshr.sv rtl/l1/kd_l1d.sv
prep -flatten -top kd_l1d
rename kd_l1d gold
design -stash gold

read_slang -DSYNTHESIS -DKD_CFG_FORMAL -I rtl --top kd_l1d rtl/kd_pkg.sv rtl/prim/kd_fifo.sv rtl/prim/kd_prio_enc.sv rtl/prim/kd_ram_sp.sv rtl/l1/kd_l1_mshr.sv mutant/kd_l1d.sv
prep -flatten -top kd_l1d
rename kd_l1d gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
memory_map
async2sync
opt_clean

equiv_make -blacklist m002.blacklist gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_status -assert

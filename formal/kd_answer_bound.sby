# ============================================================================
# kd_answer_bound.sby
# Release answers of one pass, unbounded proof
# ============================================================================

# The bound grows with the cores, so the task formal proves the formal build
# (2 cores) and the task full the full build (8 cores).
[tasks]
formal default
full

[options]
mode prove

[engines]
abc pdr

[script]
formal: read_slang -DFORMAL -DKD_CFG_FORMAL --top kd_l2rspq_fv kd_pkg.sv kd_l2_pkg.sv kd_ram_1r1w.sv kd_l2rspq.sv kd_l2rspq_fv.sv
full: read_slang -DFORMAL --top kd_l2rspq_fv kd_pkg.sv kd_l2_pkg.sv kd_ram_1r1w.sv kd_l2rspq.sv kd_l2rspq_fv.sv
prep -top kd_l2rspq_fv
flatten
memory_map
opt -fast
simplemap t:$*dff*
opt_clean

[files]
../rtl/kd_pkg.sv
../rtl/kd_assert.svh
../rtl/l2/kd_l2_pkg.sv
../rtl/prim/kd_ram_1r1w.sv
../rtl/l2/kd_l2rspq.sv
kd_l2rspq_fv.sv

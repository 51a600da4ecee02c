# ============================================================================
# kd_xbar_order.sby
# Per-source request order through the crossbar
# ============================================================================

[tasks]
bmc default
induct

[options]
bmc: mode bmc
bmc: depth 10
induct: mode prove
induct: depth 2
bmc: timeout 290
induct: timeout 600

[engines]
bmc: smtbmc yices
induct: smtbmc bitwuzla

[script]
bmc: read_slang -DFORMAL -DKD_CFG_FORMAL --top kd_xbar_fv kd_pkg.sv kd_fifo.sv kd_rr_arb.sv kd_credit.sv kd_prio_enc.sv kd_ram_1r1w.sv kd_xbar_inbuf.sv kd_xbar_switch.sv kd_xbar.sv kd_xbar_fv.sv
induct: read_slang -DFORMAL -DKD_FV_INDUCT -DKD_CFG_FORMAL --top kd_xbar_fv kd_pkg.sv kd_fifo.sv kd_rr_arb.sv kd_credit.sv kd_prio_enc.sv kd_ram_1r1w.sv kd_xbar_inbuf.sv kd_xbar_switch.sv kd_xbar.sv kd_xbar_fv.sv
prep -top kd_xbar_fv
flatten
memory_map
opt -fast
simplemap t:$*dff*
opt_clean

[files]
../rtl/kd_pkg.sv
../rtl/kd_assert.svh
../rtl/prim/kd_fifo.sv
../rtl/prim/kd_rr_arb.sv
../rtl/prim/kd_credit.sv
../rtl/prim/kd_prio_enc.sv
../rtl/prim/kd_ram_1r1w.sv
../rtl/xbar/kd_xbar_inbuf.sv
../rtl/xbar/kd_xbar_switch.sv
../rtl/xbar/kd_xbar.sv
kd_xbar_fv.sv

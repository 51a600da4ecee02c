// ============================================================================
// csr_tb.f
// Register block unit testbench sources
// ============================================================================

+incdir+rtl
-f rtl/kd_prim.f
rtl/top/kd_csr.sv
dv/unit/csr/tb_kd_csr.sv

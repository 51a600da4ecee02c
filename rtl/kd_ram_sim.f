// ============================================================================
// kd_ram_sim.f
// Behavioral RAM models for simulation
// ============================================================================

rtl/prim/kd_ram_sp.sv
rtl/prim/kd_ram_1r1w.sv

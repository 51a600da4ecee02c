`verilator_config
// ============================================================================
// coverage.vlt
// Testbench files left out of line coverage
// ============================================================================

coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/unit/*"
coverage_off -file "*dv/model/*"
coverage_off -file "*dv/macros/*"

`verilator_config
// ============================================================================
// lint/verilator.vlt
// Waivers for Verilator lint
// ============================================================================

// The assertion macros sample rst_ni in disable iff, which Verilator counts as a
// synchronous use of the asynchronous reset. Simulation only, no hardware.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni'*"

// The same holds for the synchronized reset that kd_top hands to every unit,
// which is the output of the synchronizer flops.
lint_off -rule SYNCASYNCNET -file "*" -match "*sync_q'*"

// Package constants and helper functions serve many units, so a build that
// leaves some of them unused is normal.
lint_off -rule UNUSEDPARAM -file "*rtl/kd_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/kd_pkg.sv"

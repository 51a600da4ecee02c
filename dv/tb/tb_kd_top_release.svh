// ============================================================================
// tb_kd_top_release.svh
// Top-level tests of system releases and walks
// ============================================================================

// --------------------------------------------------------------------------
// Dispatch
// --------------------------------------------------------------------------

task automatic run_release_test(string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask

// ============================================================================
// tb_kd_top_atomic.svh
// Top-level tests of atomics and far atomics
// ============================================================================

// --------------------------------------------------------------------------
// Dispatch
// --------------------------------------------------------------------------

task automatic run_atomic_test(string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask

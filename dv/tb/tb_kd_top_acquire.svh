// ============================================================================
// tb_kd_top_acquire.svh
// Top-level tests of system acquires and the epoch
// ============================================================================

// --------------------------------------------------------------------------
// Dispatch
// --------------------------------------------------------------------------

task automatic run_acquire_test(string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask

// ============================================================================
// kd_epoch_cover.sv
// Cover points of the slice epoch, wrap guard and scrubber
// ============================================================================

module kd_epoch_cover (
  input logic clk_i,
  input logic rst_ni,
  input logic acquire_i,
  input logic park_i,
  input logic stamp_i,
  input logic acquire_advance_i,
  input logic delayed_advance_i,
  input logic parked_i,
  input logic guard_open_i,
  input logic victims_clear_i,
  input logic urgent_i,
  input logic pass_active_i
);

  // --------------------------------------------------------------------------
  // System acquires
  // --------------------------------------------------------------------------

  advance_at_acquire :
  cover property (@(posedge clk_i) disable iff (!rst_ni) acquire_advance_i);
  acquire_without_stamp :
  cover property (@(posedge clk_i) disable iff (!rst_ni) acquire_i && !park_i && !stamp_i);
  acquire_parked :
  cover property (@(posedge clk_i) disable iff (!rst_ni) acquire_i && park_i);
  acquire_behind_parked :
  cover property (@(posedge clk_i) disable iff (!rst_ni) acquire_i && parked_i);
  delayed_advance :
  cover property (@(posedge clk_i) disable iff (!rst_ni) delayed_advance_i);
  held_by_wrap_guard :
  cover property (@(posedge clk_i) disable iff (!rst_ni) parked_i && !guard_open_i);
  held_by_victim :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    parked_i && guard_open_i && !victims_clear_i);
  urgent_scrub :
  cover property (@(posedge clk_i) disable iff (!rst_ni) urgent_i);

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------

  reset_in_scrub :
  cover property (@(posedge clk_i) !rst_ni && $past(rst_ni) && $past(pass_active_i));
  reset_with_parked :
  cover property (@(posedge clk_i) !rst_ni && $past(rst_ni) && $past(parked_i));

endmodule

bind kd_epoch kd_epoch_cover u_cover (
  .clk_i            (clk_i),
  .rst_ni           (rst_ni),
  .acquire_i        (acquire_valid_i),
  .park_i           (acquire_park_o),
  .stamp_i          (stamp_q),
  .acquire_advance_i(acquire_advance),
  .delayed_advance_i(delayed_advance),
  .parked_i         (parked_any),
  .guard_open_i     (guard_open),
  .victims_clear_i  (victims_clear),
  .urgent_i         (scrub_urgent_o),
  .pass_active_i    (pass_active_q)
);

// ============================================================================
// kd_epoch_cover.sv
// Cover points of the slice epoch, wrap guard and scrubber
// ============================================================================

module kd_epoch_cover (
  input logic clk_i,
  input logic rst_ni,
  input logic acquire_i,
  input logic advance_i,
  input logic guard_open_i,
  input logic victims_i,
  input logic urgent_i,
  input logic pass_active_i
);

  // --------------------------------------------------------------------------
  // System acquires
  // --------------------------------------------------------------------------

  advance: cover property (@(posedge clk_i) disable iff (!rst_ni) advance_i);
  held_by_wrap_guard: cover property (@(posedge clk_i) disable iff (!rst_ni)
    acquire_i && !guard_open_i);
  held_by_victim: cover property (@(posedge clk_i) disable iff (!rst_ni)
    acquire_i && guard_open_i && victims_i);
  urgent_scrub: cover property (@(posedge clk_i) disable iff (!rst_ni) urgent_i);
  reset_in_scrub: cover property (@(posedge clk_i)
    !rst_ni && $past(rst_ni) && $past(pass_active_i));

endmodule

bind kd_epoch kd_epoch_cover u_cover (
  .clk_i        (clk_i),
  .rst_ni       (rst_ni),
  .acquire_i    (acquire_valid_i),
  .advance_i    (advance),
  .guard_open_i (guard_open),
  .victims_i    (flight_q != '0),
  .urgent_i     (scrub_urgent_o),
  .pass_active_i(pass_active_q)
);

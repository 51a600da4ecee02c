// ============================================================================
// kd_l2tag_cover.sv
// Cover points of the slice tag pipeline
// ============================================================================

module kd_l2tag_cover (
  input logic clk_i,
  input logic rst_ni,
  input logic scrub_locked_i,
  input logic scrub_held_i
);

  scrub_on_locked_way :
  cover property (@(posedge clk_i) disable iff (!rst_ni) scrub_locked_i);
  scrub_held_by_set :
  cover property (@(posedge clk_i) disable iff (!rst_ni) scrub_held_i);

endmodule

bind kd_l2tag kd_l2tag_cover u_cover (
  .clk_i         (clk_i),
  .rst_ni        (rst_ni),
  .scrub_locked_i(p3_valid_q && action.scrub && (p3_lookup_q.locked != '0)),
  .scrub_held_i  (scrub_valid_i && !scrub_clear)
);

// ============================================================================
// kd_l2tag_cover.sv
// Cover points of the slice tag pipeline
// ============================================================================

module kd_l2tag_cover (
  input logic clk_i,
  input logic rst_ni,
  input logic scrub_locked_i,
  input logic scrub_held_i,
  input logic fill_short_i,
  input logic core_reserved_i
);

  scrub_on_locked_way :
  cover property (@(posedge clk_i) disable iff (!rst_ni) scrub_locked_i);
  scrub_held_by_set :
  cover property (@(posedge clk_i) disable iff (!rst_ni) scrub_held_i);
  fill_short_of_credits :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fill_short_i);
  core_behind_reserved_fill :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fill_short_i && core_reserved_i);

endmodule

bind kd_l2tag kd_l2tag_cover u_cover (
  .clk_i          (clk_i),
  .rst_ni         (rst_ni),
  .scrub_locked_i (p3_valid_q && action.scrub && (p3_lookup_q.locked != '0)),
  .scrub_held_i   (scrub_valid_i && !(scrub_open && !(urgent && scrub_blocked))),
  .fill_short_i   (fill_valid_i && !fill_ready_o && (32'(rsp_credits_o) < 32'(fill_op_i.credits))),
  .core_reserved_i(core_valid_i && !core_ready_o && (rsp_credits_o != '0))
);

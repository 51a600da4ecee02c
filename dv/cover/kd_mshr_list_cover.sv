// ============================================================================
// kd_mshr_list_cover.sv
// Cover points of the MSHR target store
// ============================================================================

module kd_mshr_list_cover (
  input logic clk_i,
  input logic rst_ni,
  input logic count_read_i,
  input logic count_valid_i,
  input logic count_hit_i,
  input logic count_blocked_i,
  input logic count_clash_i,
  input logic far_rsp_read_i,
  input logic far_rsp_blocked_i,
  input logic full_count_i
);

  // --------------------------------------------------------------------------
  // Fill count
  // --------------------------------------------------------------------------

  fill_count_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni) count_read_i);
  fill_count_all_targets :
  cover property (@(posedge clk_i) disable iff (!rst_ni) count_hit_i && full_count_i);
  fill_count_behind_reader :
  cover property (@(posedge clk_i) disable iff (!rst_ni) count_blocked_i);
  fill_count_join_clash :
  cover property (@(posedge clk_i) disable iff (!rst_ni) count_hit_i && count_clash_i);
  fill_count_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni) count_valid_i && !count_hit_i);

  // --------------------------------------------------------------------------
  // Far answers
  // --------------------------------------------------------------------------

  far_answer_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni) far_rsp_read_i);
  far_answer_behind_reader :
  cover property (@(posedge clk_i) disable iff (!rst_ni) far_rsp_blocked_i);

endmodule

bind kd_mshr_list kd_mshr_list_cover u_cover (
  .clk_i            (clk_i),
  .rst_ni           (rst_ni),
  .count_read_i     (count_read),
  .count_valid_i    (stage_valid_q),
  .count_hit_i      (stage_push),
  .count_blocked_i  (count_want && !count_read),
  .count_clash_i    (store_clash_q != '0),
  .far_rsp_read_i   (far_rsp_grant),
  .far_rsp_blocked_i(far_rsp_read && !far_rsp_grant),
  .full_count_i     (32'(fill_in_op.credits) == kd_pkg::L2_TARGETS)
);

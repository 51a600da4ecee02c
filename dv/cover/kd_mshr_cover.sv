// ============================================================================
// kd_mshr_cover.sv
// Cover points of the slice MSHRs
// ============================================================================

module kd_mshr_cover
  import kd_pkg::*;
  import kd_l2_pkg::*;
(
  input logic          clk_i,
  input logic          rst_ni,
  input logic          cmd_valid_i,
  input kd_mshr_cmd_t  cmd_i,
  input target_count_t cmd_tail_i,
  input logic          cmd_issued_i,
  input logic          cmd_current_i,
  input mshr_vec_t     free_i,
  input logic          fill_take_i,
  input logic          fill_err_i,
  input logic          fill_current_i,
  input logic          forward_go_i,
  input logic          forward_ok_i,
  input logic          forward_refused_i,
  input logic          far_check_i,
  input logic          far_blocked_i,
  input logic          far_rsp_take_i,
  input logic          far_rsp_err_i,
  input logic          epoch_adv_i
);

  // --------------------------------------------------------------------------
  // Target lists
  // --------------------------------------------------------------------------

  // A join that makes the list that many targets long
  join_depth_2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid_i && cmd_i.cmd == MSHR_JOIN && int'(cmd_tail_i) == 1);
  join_depth_3 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid_i && cmd_i.cmd == MSHR_JOIN && int'(cmd_tail_i) == 2);
  join_depth_4 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid_i && cmd_i.cmd == MSHR_JOIN && int'(cmd_tail_i) == 3);
  join_depth_5 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid_i && cmd_i.cmd == MSHR_JOIN && int'(cmd_tail_i) == 4);
  join_depth_6 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid_i && cmd_i.cmd == MSHR_JOIN && int'(cmd_tail_i) == 5);
  join_depth_7 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid_i && cmd_i.cmd == MSHR_JOIN && int'(cmd_tail_i) == 6);
  join_depth_8 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid_i && cmd_i.cmd == MSHR_JOIN && int'(cmd_tail_i) == 7);

  join_after_advance :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid_i && cmd_i.cmd == MSHR_JOIN && cmd_issued_i && !cmd_current_i);

  all_busy :
  cover property (@(posedge clk_i) disable iff (!rst_ni) free_i == '0);

  // --------------------------------------------------------------------------
  // Fills and forwards
  // --------------------------------------------------------------------------

  fill_after_acquire :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fill_take_i && !fill_current_i);
  fill_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fill_take_i && fill_err_i);
  acquire_beside_fill :
  cover property (@(posedge clk_i) disable iff (!rst_ni) epoch_adv_i && fill_take_i);
  forward_to_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni) forward_go_i);
  forward_taken :
  cover property (@(posedge clk_i) disable iff (!rst_ni) forward_ok_i);
  forward_refused :
  cover property (@(posedge clk_i) disable iff (!rst_ni) forward_refused_i);

  // --------------------------------------------------------------------------
  // Far atomics
  // --------------------------------------------------------------------------

  far_alloc :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid_i && cmd_i.cmd == MSHR_ALLOC && cmd_i.far_atomic);
  far_behind_writeback :
  cover property (@(posedge clk_i) disable iff (!rst_ni) far_check_i && far_blocked_i);
  far_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) far_rsp_take_i && far_rsp_err_i);

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------

  reset_with_misses :
  cover property (@(posedge clk_i) !rst_ni && $past(rst_ni) && $past(free_i != '1));

endmodule

bind kd_mshr kd_mshr_cover u_cover (
  .clk_i            (clk_i),
  .rst_ni           (rst_ni),
  .cmd_valid_i      (cmd_valid_i),
  .cmd_i            (cmd_i),
  .cmd_tail_i       (entry_q[cmd_i.id].tail),
  .cmd_issued_i     (entry_q[cmd_i.id].issued),
  .cmd_current_i    (entry_q[cmd_i.id].current),
  .free_i           (free_o),
  .fill_take_i      (mem_fill_valid_i && mem_fill_ready_o),
  .fill_err_i       (mem_fill_i.err),
  .fill_current_i   (entry_q[mem_fill_i.id].current),
  .forward_go_i     (forward_go),
  .forward_ok_i     (fwd_rsp_valid_i && fwd_rsp_ok_i),
  .forward_refused_i(fwd_rsp_valid_i && !fwd_rsp_ok_i),
  .far_check_i      (pick_valid_q && pick_far),
  .far_blocked_i    (check_hit_i),
  .far_rsp_take_i   (far_rsp_valid_i && far_rsp_ready_o),
  .far_rsp_err_i    (far_rsp_i.err),
  .epoch_adv_i      (epoch_adv_i)
);

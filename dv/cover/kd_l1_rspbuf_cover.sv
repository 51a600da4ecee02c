// ============================================================================
// kd_l1_rspbuf_cover.sv
// Cover points of the L1 response buffer
// ============================================================================

module kd_l1_rspbuf_cover (
  input logic clk_i,
  input logic rst_ni,
  input logic full_i,
  input logic bypass_i,
  input logic drain_wait_i,
  input logic drain_last_i,
  input logic ack_err_i
);

  // --------------------------------------------------------------------------
  // Buffer and drain
  // --------------------------------------------------------------------------

  buffer_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) full_i);
  payload_bypass :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bypass_i);
  drain_held_by_hit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drain_wait_i);
  full_target_list :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drain_last_i);
  fence_ack_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ack_err_i);

endmodule

bind kd_l1_rspbuf kd_l1_rspbuf_cover u_cover (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .full_i      (!buf_in_ready),
  .bypass_i    (payload_bypass_q),
  .drain_wait_i(drain_rsp_valid && !rsp_ready_i),
  .drain_last_i(drain_take && drain_active_q && drain_last && 32'(drain_count_q) == L1_TARGETS),
  .ack_err_i   (ack_valid_o && ack_err_o)
);

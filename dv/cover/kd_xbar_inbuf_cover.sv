// ============================================================================
// kd_xbar_inbuf_cover.sv
// Cover points of the crossbar input buffers
// ============================================================================

module kd_xbar_inbuf_cover (
  input logic clk_i,
  input logic rst_ni,
  input logic full_i,
  input logic heads_i,
  input logic busy_i
);

  buffer_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) full_i);
  heads_to_several_outputs :
  cover property (@(posedge clk_i) disable iff (!rst_ni) heads_i);
  reset_with_requests :
  cover property (@(posedge clk_i) !rst_ni && $past(rst_ni) && $past(busy_i));

endmodule

bind kd_xbar_inbuf kd_xbar_inbuf_cover u_cover (
  .clk_i  (clk_i),
  .rst_ni (rst_ni),
  .full_i (enable_i && !in_ready_o),
  .heads_i(!$onehot0(head_valid_o)),
  .busy_i (head_valid_o != '0)
);

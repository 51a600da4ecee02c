// ============================================================================
// kd_far_cover.sv
// Cover points of the far-atomic channel
// ============================================================================

module kd_far_cover
  import kd_pkg::*;
(
  input logic        clk_i,
  input logic        rst_ni,
  input logic        req_valid_i,
  input logic        req_ready_i,
  input kd_far_req_t req_i,
  input logic        rsp_valid_i,
  input logic        rsp_ready_i,
  input logic        idle_i
);

  // --------------------------------------------------------------------------
  // Operations sent to memory, each at both sizes
  // --------------------------------------------------------------------------

  for (genvar code = 0; code < 10; code++) begin : g_amo
    far_32: cover property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i && req_ready_i && req_i.amo == kd_amo_e'(code) && req_i.size == AMO_SIZE_32);
    far_64: cover property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i && req_ready_i && req_i.amo == kd_amo_e'(code) && req_i.size == AMO_SIZE_64);
  end

  // --------------------------------------------------------------------------
  // Back-pressure and reset
  // --------------------------------------------------------------------------

  request_held: cover property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i && !req_ready_i);
  response_held: cover property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_i && !rsp_ready_i);
  reset_with_request: cover property (@(posedge clk_i)
    !rst_ni && $past(rst_ni) && $past(!idle_i));

endmodule

bind kd_far kd_far_cover u_cover (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .req_valid_i(far_req_valid_o),
  .req_ready_i(far_req_ready_i),
  .req_i      (far_req_o),
  .rsp_valid_i(far_rsp_valid_i),
  .rsp_ready_i(far_rsp_ready_o),
  .idle_i     (free_o)
);

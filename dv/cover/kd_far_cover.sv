// ============================================================================
// kd_far_cover.sv
// Cover points of the far-atomic channel
// ============================================================================

module kd_far_cover
  import kd_pkg::*;
(
  input logic        clk_i,
  input logic        rst_ni,
  input logic        request_i,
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

  far_add_32 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    request_i && req_i.amo == AMO_ADD && req_i.size == AMO_SIZE_32);
  far_add_64 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    request_i && req_i.amo == AMO_ADD && req_i.size == AMO_SIZE_64);
  far_and_32 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    request_i && req_i.amo == AMO_AND && req_i.size == AMO_SIZE_32);
  far_and_64 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    request_i && req_i.amo == AMO_AND && req_i.size == AMO_SIZE_64);
  far_or_32 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    request_i && req_i.amo == AMO_OR && req_i.size == AMO_SIZE_32);
  far_or_64 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    request_i && req_i.amo == AMO_OR && req_i.size == AMO_SIZE_64);
  far_xor_32 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    request_i && req_i.amo == AMO_XOR && req_i.size == AMO_SIZE_32);
  far_xor_64 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    request_i && req_i.amo == AMO_XOR && req_i.size == AMO_SIZE_64);
  far_smin_32 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    request_i && req_i.amo == AMO_SMIN && req_i.size == AMO_SIZE_32);
  far_smin_64 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    request_i && req_i.amo == AMO_SMIN && req_i.size == AMO_SIZE_64);
  far_smax_32 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    request_i && req_i.amo == AMO_SMAX && req_i.size == AMO_SIZE_32);
  far_smax_64 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    request_i && req_i.amo == AMO_SMAX && req_i.size == AMO_SIZE_64);
  far_umin_32 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    request_i && req_i.amo == AMO_UMIN && req_i.size == AMO_SIZE_32);
  far_umin_64 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    request_i && req_i.amo == AMO_UMIN && req_i.size == AMO_SIZE_64);
  far_umax_32 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    request_i && req_i.amo == AMO_UMAX && req_i.size == AMO_SIZE_32);
  far_umax_64 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    request_i && req_i.amo == AMO_UMAX && req_i.size == AMO_SIZE_64);
  far_xchg_32 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    request_i && req_i.amo == AMO_XCHG && req_i.size == AMO_SIZE_32);
  far_xchg_64 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    request_i && req_i.amo == AMO_XCHG && req_i.size == AMO_SIZE_64);
  far_cas_32 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    request_i && req_i.amo == AMO_CAS && req_i.size == AMO_SIZE_32);
  far_cas_64 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    request_i && req_i.amo == AMO_CAS && req_i.size == AMO_SIZE_64);

  // --------------------------------------------------------------------------
  // Back-pressure and reset
  // --------------------------------------------------------------------------

  request_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i && !req_ready_i);
  response_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_i && !rsp_ready_i);
  reset_with_request :
  cover property (@(posedge clk_i) !rst_ni && $past(rst_ni) && $past(!idle_i));

endmodule

bind kd_far kd_far_cover u_cover (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .request_i  (far_req_valid_o && far_req_ready_i),
  .req_valid_i(far_req_valid_o),
  .req_ready_i(far_req_ready_i),
  .req_i      (far_req_o),
  .rsp_valid_i(far_rsp_valid_i),
  .rsp_ready_i(far_rsp_ready_o),
  .idle_i     (free_o)
);

// ============================================================================
// kd_xbar.sv
// Request and response crossbars between cores and slices
// ============================================================================

`include "kd_assert.svh"

module kd_xbar
  import kd_pkg::*;
(
  input  logic     clk_i,
  input  logic     rst_ni,
  input  logic     req_valid_i     [ CORES],
  output logic     req_ready_o     [ CORES],
  input  kd_xreq_t req_i           [ CORES],
  output logic     slv_req_valid_o [SLICES],
  output kd_xreq_t slv_req_o       [SLICES],
  input  logic     slv_req_credit_i[SLICES],
  input  logic     slv_rsp_valid_i [SLICES],
  output logic     slv_rsp_ready_o [SLICES],
  input  kd_xrsp_t slv_rsp_i       [SLICES],
  output logic     rsp_valid_o     [ CORES],
  output kd_xrsp_t rsp_o           [ CORES],
  input  logic     rsp_credit_i    [ CORES]
);

  slice_id_t req_slice[ CORES];
  core_id_t  rsp_core [SLICES];

  // --------------------------------------------------------------------------
  // Request network
  // --------------------------------------------------------------------------

  // Fence messages name their slice in the address, so they queue behind the
  // same core's earlier requests in that slice's stream.
  for (genvar core = 0; core < CORES; core++) begin : g_req_route
    assign req_slice[core] = xreq_slice(req_i[core]);
  end

  kd_xbar_switch #(
    .T      (kd_xreq_t),
    .INPUTS (CORES),
    .OUTPUTS(SLICES),
    .DEPTH  (XBAR_IN_DEPTH),
    .CREDITS(INGRESS_DEPTH)
  ) u_req_switch (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in_valid_i  (req_valid_i),
    .in_ready_o  (req_ready_o),
    .in_data_i   (req_i),
    .in_dst_i    (req_slice),
    .out_valid_o (slv_req_valid_o),
    .out_data_o  (slv_req_o),
    .out_credit_i(slv_req_credit_i)
  );

  // --------------------------------------------------------------------------
  // Response network
  // --------------------------------------------------------------------------

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_rsp_route
    assign rsp_core[slice] = slv_rsp_i[slice].dst;
  end

  kd_xbar_switch #(
    .T      (kd_xrsp_t),
    .INPUTS (SLICES),
    .OUTPUTS(CORES),
    .DEPTH  (XBAR_IN_DEPTH),
    .CREDITS(L1_RSP_DEPTH)
  ) u_rsp_switch (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in_valid_i  (slv_rsp_valid_i),
    .in_ready_o  (slv_rsp_ready_o),
    .in_data_i   (slv_rsp_i),
    .in_dst_i    (rsp_core),
    .out_valid_o (rsp_valid_o),
    .out_data_o  (rsp_o),
    .out_credit_i(rsp_credit_i)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  for (genvar core = 0; core < CORES; core++) begin : g_core_check
    `KD_ASSERT(RequestSource_A, req_valid_i[core] |-> 32'(req_i[core].src) == core)
  end

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice_check
    `KD_ASSERT(ResponseCoreInRange_A, slv_rsp_valid_i[slice] |-> 32'(slv_rsp_i[slice].dst) < CORES)
  end

endmodule

// ============================================================================
// kd_core_group.sv
// One core's fence sequencer and L1 data cache
// ============================================================================

`include "kd_assert.svh"

module kd_core_group
  import kd_pkg::*;
#(
  parameter int unsigned CORE_ID = 0
) (
  input logic clk_i,
  input logic rst_ni,
  input logic enable_i,
  input logic inval_all_i,

  // Core port
  input  logic         core_req_valid_i,
  output logic         core_req_ready_o,
  input  kd_core_req_t core_req_i,
  output logic         core_rsp_valid_o,
  output kd_core_rsp_t core_rsp_o,

  // Crossbar
  output logic     xreq_valid_o,
  input  logic     xreq_ready_i,
  output kd_xreq_t xreq_o,
  input  logic     xrsp_valid_i,
  input  kd_xrsp_t xrsp_i,
  output logic     xrsp_credit_o,

  // System release latency
  output logic        rel_done_o,
  output logic [31:0] rel_cycles_o
);

  logic         l1_req_valid;
  logic         l1_req_ready;
  kd_core_req_t l1_req;
  logic         inval_valid;
  logic         inval_ready;
  logic         msg_valid;
  logic         msg_ready;
  kd_xreq_t     msg;
  logic         ack_valid;
  logic         ack_err;
  logic         fence_rsp_valid;
  logic         fence_rsp_ready;
  req_id_t      fence_rsp_id;
  logic         fence_rsp_err;
  logic         rsp_valid;
  kd_core_rsp_t rsp;
  slice_id_t    rsp_slice;

  // --------------------------------------------------------------------------
  // Fence sequencer
  // --------------------------------------------------------------------------

  kd_scope #(
    .CORE_ID(CORE_ID)
  ) u_scope (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .enable_i         (enable_i),
    .inval_all_i      (inval_all_i),
    .core_req_valid_i (core_req_valid_i),
    .core_req_ready_o (core_req_ready_o),
    .core_req_i       (core_req_i),
    .l1_req_valid_o   (l1_req_valid),
    .l1_req_ready_i   (l1_req_ready),
    .l1_req_o         (l1_req),
    .inval_valid_o    (inval_valid),
    .inval_ready_i    (inval_ready),
    .msg_valid_o      (msg_valid),
    .msg_ready_i      (msg_ready),
    .msg_o            (msg),
    .ack_valid_i      (ack_valid),
    .ack_err_i        (ack_err),
    .fence_rsp_valid_o(fence_rsp_valid),
    .fence_rsp_ready_i(fence_rsp_ready),
    .fence_rsp_id_o   (fence_rsp_id),
    .fence_rsp_err_o  (fence_rsp_err),
    .rsp_valid_i      (rsp_valid),
    .rsp_kind_i       (rsp.kind),
    .rsp_slice_i      (rsp_slice),
    .rel_done_o       (rel_done_o),
    .rel_cycles_o     (rel_cycles_o)
  );

  // --------------------------------------------------------------------------
  // L1 data cache
  // --------------------------------------------------------------------------

  kd_l1d #(
    .CORE_ID(CORE_ID)
  ) u_l1d (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .req_valid_i      (l1_req_valid),
    .req_ready_o      (l1_req_ready),
    .req_i            (l1_req),
    .inval_valid_i    (inval_valid),
    .inval_ready_o    (inval_ready),
    .msg_valid_i      (msg_valid),
    .msg_ready_o      (msg_ready),
    .msg_i            (msg),
    .ack_valid_o      (ack_valid),
    .ack_err_o        (ack_err),
    .fence_rsp_valid_i(fence_rsp_valid),
    .fence_rsp_ready_o(fence_rsp_ready),
    .fence_rsp_id_i   (fence_rsp_id),
    .fence_rsp_err_i  (fence_rsp_err),
    .core_rsp_valid_o (rsp_valid),
    .core_rsp_o       (rsp),
    .rsp_slice_o      (rsp_slice),
    .xreq_valid_o     (xreq_valid_o),
    .xreq_ready_i     (xreq_ready_i),
    .xreq_o           (xreq_o),
    .xrsp_valid_i     (xrsp_valid_i),
    .xrsp_i           (xrsp_i),
    .xrsp_credit_o    (xrsp_credit_o)
  );

  assign core_rsp_valid_o = rsp_valid;
  assign core_rsp_o       = rsp;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `KD_ASSERT(CoreReqHeld_A, core_req_valid_i && !core_req_ready_o |=> core_req_valid_i && $stable
                            (core_req_i))
  `KD_ASSERT(NoReadyBeforeEnable_A, !enable_i |-> !core_req_ready_o)
  `KD_ASSERT(RequestSource_A, xreq_valid_o |-> 32'(xreq_o.src) == CORE_ID)

endmodule

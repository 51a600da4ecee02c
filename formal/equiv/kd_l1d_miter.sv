// ============================================================================
// kd_l1d_miter.sv
// Original and mutant kd_l1d on shared inputs
// ============================================================================

module kd_l1d_miter
  import kd_pkg::*;
(
  input logic         clk_i,
  input logic         rst_ni,
  input logic         req_valid_i,
  input kd_core_req_t req_i,
  input logic         inval_valid_i,
  input logic         msg_valid_i,
  input kd_xreq_t     msg_i,
  input logic         fence_rsp_valid_i,
  input req_id_t      fence_rsp_id_i,
  input logic         fence_rsp_err_i,
  input logic         xreq_ready_i,
  input logic         xrsp_valid_i,
  input kd_xrsp_t     xrsp_i
);

  typedef struct packed {
    logic         req_ready;
    logic         inval_ready;
    logic         msg_ready;
    logic         ack_valid;
    logic         ack_err;
    logic         fence_rsp_ready;
    logic         core_rsp_valid;
    kd_core_rsp_t core_rsp;
    slice_id_t    rsp_slice;
    logic         xreq_valid;
    kd_xreq_t     xreq;
    logic         xrsp_credit;
  } outputs_t;

  outputs_t gold;
  outputs_t gate;

  kd_l1d u_gold (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .req_valid_i      (req_valid_i),
    .req_ready_o      (gold.req_ready),
    .req_i            (req_i),
    .inval_valid_i    (inval_valid_i),
    .inval_ready_o    (gold.inval_ready),
    .msg_valid_i      (msg_valid_i),
    .msg_ready_o      (gold.msg_ready),
    .msg_i            (msg_i),
    .ack_valid_o      (gold.ack_valid),
    .ack_err_o        (gold.ack_err),
    .fence_rsp_valid_i(fence_rsp_valid_i),
    .fence_rsp_ready_o(gold.fence_rsp_ready),
    .fence_rsp_id_i   (fence_rsp_id_i),
    .fence_rsp_err_i  (fence_rsp_err_i),
    .core_rsp_valid_o (gold.core_rsp_valid),
    .core_rsp_o       (gold.core_rsp),
    .rsp_slice_o      (gold.rsp_slice),
    .xreq_valid_o     (gold.xreq_valid),
    .xreq_ready_i     (xreq_ready_i),
    .xreq_o           (gold.xreq),
    .xrsp_valid_i     (xrsp_valid_i),
    .xrsp_i           (xrsp_i),
    .xrsp_credit_o    (gold.xrsp_credit)
  );

  kd_l1d_mutant u_gate (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .req_valid_i      (req_valid_i),
    .req_ready_o      (gate.req_ready),
    .req_i            (req_i),
    .inval_valid_i    (inval_valid_i),
    .inval_ready_o    (gate.inval_ready),
    .msg_valid_i      (msg_valid_i),
    .msg_ready_o      (gate.msg_ready),
    .msg_i            (msg_i),
    .ack_valid_o      (gate.ack_valid),
    .ack_err_o        (gate.ack_err),
    .fence_rsp_valid_i(fence_rsp_valid_i),
    .fence_rsp_ready_o(gate.fence_rsp_ready),
    .fence_rsp_id_i   (fence_rsp_id_i),
    .fence_rsp_err_i  (fence_rsp_err_i),
    .core_rsp_valid_o (gate.core_rsp_valid),
    .core_rsp_o       (gate.core_rsp),
    .rsp_slice_o      (gate.rsp_slice),
    .xreq_valid_o     (gate.xreq_valid),
    .xreq_ready_i     (xreq_ready_i),
    .xreq_o           (gate.xreq),
    .xrsp_valid_i     (xrsp_valid_i),
    .xrsp_i           (xrsp_i),
    .xrsp_credit_o    (gate.xrsp_credit)
  );

  // Reset in the first cycle only, then free inputs, mid-run resets included
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_ni);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!first_cycle_q) begin
      Equal_A : assert (gold == gate);
    end
  end

endmodule

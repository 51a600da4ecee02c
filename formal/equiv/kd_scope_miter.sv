// ============================================================================
// kd_scope_miter.sv
// Original and mutant kd_scope on shared inputs
// ============================================================================

module kd_scope_miter
  import kd_pkg::*;
(
  input logic         clk_i,
  input logic         rst_ni,
  input logic         enable_i,
  input logic         inval_all_i,
  input logic         core_req_valid_i,
  input kd_core_req_t core_req_i,
  input logic         l1_req_ready_i,
  input logic         inval_ready_i,
  input logic         msg_ready_i,
  input logic         ack_valid_i,
  input logic         ack_err_i,
  input logic         fence_rsp_ready_i,
  input logic         rsp_valid_i,
  input kd_rsp_kind_e rsp_kind_i,
  input slice_id_t    rsp_slice_i
);

  typedef struct packed {
    logic         core_req_ready;
    logic         l1_req_valid;
    kd_core_req_t l1_req;
    logic         inval_valid;
    logic         msg_valid;
    kd_xreq_t     msg;
    logic         fence_rsp_valid;
    req_id_t      fence_rsp_id;
    logic         fence_rsp_err;
    logic         rel_done;
    logic [31:0]  rel_cycles;
  } outputs_t;

  outputs_t gold;
  outputs_t gate;

  kd_scope u_gold (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .enable_i         (enable_i),
    .inval_all_i      (inval_all_i),
    .core_req_valid_i (core_req_valid_i),
    .core_req_ready_o (gold.core_req_ready),
    .core_req_i       (core_req_i),
    .l1_req_valid_o   (gold.l1_req_valid),
    .l1_req_ready_i   (l1_req_ready_i),
    .l1_req_o         (gold.l1_req),
    .inval_valid_o    (gold.inval_valid),
    .inval_ready_i    (inval_ready_i),
    .msg_valid_o      (gold.msg_valid),
    .msg_ready_i      (msg_ready_i),
    .msg_o            (gold.msg),
    .ack_valid_i      (ack_valid_i),
    .ack_err_i        (ack_err_i),
    .fence_rsp_valid_o(gold.fence_rsp_valid),
    .fence_rsp_ready_i(fence_rsp_ready_i),
    .fence_rsp_id_o   (gold.fence_rsp_id),
    .fence_rsp_err_o  (gold.fence_rsp_err),
    .rsp_valid_i      (rsp_valid_i),
    .rsp_kind_i       (rsp_kind_i),
    .rsp_slice_i      (rsp_slice_i),
    .rel_done_o       (gold.rel_done),
    .rel_cycles_o     (gold.rel_cycles)
  );

  kd_scope_mutant u_gate (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .enable_i         (enable_i),
    .inval_all_i      (inval_all_i),
    .core_req_valid_i (core_req_valid_i),
    .core_req_ready_o (gate.core_req_ready),
    .core_req_i       (core_req_i),
    .l1_req_valid_o   (gate.l1_req_valid),
    .l1_req_ready_i   (l1_req_ready_i),
    .l1_req_o         (gate.l1_req),
    .inval_valid_o    (gate.inval_valid),
    .inval_ready_i    (inval_ready_i),
    .msg_valid_o      (gate.msg_valid),
    .msg_ready_i      (msg_ready_i),
    .msg_o            (gate.msg),
    .ack_valid_i      (ack_valid_i),
    .ack_err_i        (ack_err_i),
    .fence_rsp_valid_o(gate.fence_rsp_valid),
    .fence_rsp_ready_i(fence_rsp_ready_i),
    .fence_rsp_id_o   (gate.fence_rsp_id),
    .fence_rsp_err_o  (gate.fence_rsp_err),
    .rsp_valid_i      (rsp_valid_i),
    .rsp_kind_i       (rsp_kind_i),
    .rsp_slice_i      (rsp_slice_i),
    .rel_done_o       (gate.rel_done),
    .rel_cycles_o     (gate.rel_cycles)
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

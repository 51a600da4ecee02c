// ============================================================================
// kd_l1_rspbuf_miter.sv
// Original and mutant kd_l1_rspbuf on shared inputs
// ============================================================================

module kd_l1_rspbuf_miter
  import kd_pkg::*;
(
  input logic                                clk_i,
  input logic                                rst_ni,
  input logic                                xrsp_valid_i,
  input kd_xrsp_t                            xrsp_i,
  input logic                                fill_start_i,
  input logic     [$clog2(L1_TARGETS+1)-1:0] fill_count_i,
  input req_id_t  [          L1_TARGETS-1:0] fill_ids_i,
  input logic                                rsp_ready_i
);

  typedef struct packed {
    logic                 xrsp_credit;
    logic                 ack_valid;
    logic                 ack_err;
    logic                 fill_valid;
    l1_epoch_t            fill_epoch;
    logic [L1_MSHR_W-1:0] fill_mshr;
    logic                 fill_err;
    line_data_t           fill_data;
    logic                 rsp_valid;
    kd_core_rsp_t         rsp;
    slice_id_t            rsp_slice;
  } outputs_t;

  outputs_t     gold;
  outputs_t     gate;
  kd_core_rsp_t gold_rsp;
  kd_core_rsp_t gate_rsp;
  req_id_t      fill_ids [L1_TARGETS];

  always_comb begin
    for (int unsigned t = 0; t < L1_TARGETS; t++) begin
      fill_ids[t] = fill_ids_i[t];
    end
  end

  kd_l1_rspbuf u_gold (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .xrsp_valid_i (xrsp_valid_i),
    .xrsp_i       (xrsp_i),
    .xrsp_credit_o(gold.xrsp_credit),
    .ack_valid_o  (gold.ack_valid),
    .ack_err_o    (gold.ack_err),
    .fill_valid_o (gold.fill_valid),
    .fill_epoch_o (gold.fill_epoch),
    .fill_mshr_o  (gold.fill_mshr),
    .fill_err_o   (gold.fill_err),
    .fill_data_o  (gold.fill_data),
    .fill_start_i (fill_start_i),
    .fill_count_i (fill_count_i),
    .fill_ids_i   (fill_ids),
    .rsp_valid_o  (gold.rsp_valid),
    .rsp_ready_i  (rsp_ready_i),
    .rsp_o        (gold_rsp),
    .rsp_slice_o  (gold.rsp_slice)
  );

  kd_l1_rspbuf_mutant u_gate (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .xrsp_valid_i (xrsp_valid_i),
    .xrsp_i       (xrsp_i),
    .xrsp_credit_o(gate.xrsp_credit),
    .ack_valid_o  (gate.ack_valid),
    .ack_err_o    (gate.ack_err),
    .fill_valid_o (gate.fill_valid),
    .fill_epoch_o (gate.fill_epoch),
    .fill_mshr_o  (gate.fill_mshr),
    .fill_err_o   (gate.fill_err),
    .fill_data_o  (gate.fill_data),
    .fill_start_i (fill_start_i),
    .fill_count_i (fill_count_i),
    .fill_ids_i   (fill_ids),
    .rsp_valid_o  (gate.rsp_valid),
    .rsp_ready_i  (rsp_ready_i),
    .rsp_o        (gate_rsp),
    .rsp_slice_o  (gate.rsp_slice)
  );

  // kd_l1d takes the drain response only while it is valid
  assign gold.rsp = gold.rsp_valid ? gold_rsp : '0;
  assign gate.rsp = gate.rsp_valid ? gate_rsp : '0;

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

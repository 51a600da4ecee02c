// ============================================================================
// kd_epoch_miter.sv
// Original and mutant kd_epoch on shared inputs
// ============================================================================

module kd_epoch_miter
  import kd_pkg::*;
  import kd_l2_pkg::*;
(
  input logic      clk_i,
  input logic      rst_ni,
  input slice_id_t slice_id_i,
  input logic      acquire_valid_i,
  input core_id_t  acquire_src_i,
  input src_tag_t  acquire_tag_i,
  input logic      stamp_i,
  input logic      delayed_ready_i,
  input logic      delayed_pass_i,
  input logic      writeback_take_i,
  input logic      writeback_alloc_i,
  input logic      clear_current_i,
  input logic      ack_ready_i,
  input logic      scrub_ready_i,
  input logic      scrub_done_i,
  input l2_set_t   scrub_done_set_i
);

  typedef struct packed {
    logic      acquire_park;
    logic      delayed_valid;
    kd_l2_op_t delayed_op;
    logic      wb_hold;
    epoch_t    epoch;
    logic      clear_current;
    logic      advance;
    logic      ack_valid;
    kd_xrsp_t  ack;
    logic      scrub_valid;
    logic      scrub_urgent;
    kd_l2_op_t scrub_op;
  } outputs_t;

  outputs_t gold;
  outputs_t gate;

  kd_epoch u_gold (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .slice_id_i       (slice_id_i),
    .acquire_valid_i  (acquire_valid_i),
    .acquire_src_i    (acquire_src_i),
    .acquire_tag_i    (acquire_tag_i),
    .acquire_park_o   (gold.acquire_park),
    .stamp_i          (stamp_i),
    .delayed_valid_o  (gold.delayed_valid),
    .delayed_ready_i  (delayed_ready_i),
    .delayed_op_o     (gold.delayed_op),
    .delayed_pass_i   (delayed_pass_i),
    .wb_hold_o        (gold.wb_hold),
    .writeback_take_i (writeback_take_i),
    .writeback_alloc_i(writeback_alloc_i),
    .clear_current_i  (clear_current_i),
    .epoch_o          (gold.epoch),
    .clear_current_o  (gold.clear_current),
    .advance_o        (gold.advance),
    .ack_valid_o      (gold.ack_valid),
    .ack_ready_i      (ack_ready_i),
    .ack_o            (gold.ack),
    .scrub_valid_o    (gold.scrub_valid),
    .scrub_urgent_o   (gold.scrub_urgent),
    .scrub_ready_i    (scrub_ready_i),
    .scrub_op_o       (gold.scrub_op),
    .scrub_done_i     (scrub_done_i),
    .scrub_done_set_i (scrub_done_set_i)
  );

  kd_epoch_mutant u_gate (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .slice_id_i       (slice_id_i),
    .acquire_valid_i  (acquire_valid_i),
    .acquire_src_i    (acquire_src_i),
    .acquire_tag_i    (acquire_tag_i),
    .acquire_park_o   (gate.acquire_park),
    .stamp_i          (stamp_i),
    .delayed_valid_o  (gate.delayed_valid),
    .delayed_ready_i  (delayed_ready_i),
    .delayed_op_o     (gate.delayed_op),
    .delayed_pass_i   (delayed_pass_i),
    .wb_hold_o        (gate.wb_hold),
    .writeback_take_i (writeback_take_i),
    .writeback_alloc_i(writeback_alloc_i),
    .clear_current_i  (clear_current_i),
    .epoch_o          (gate.epoch),
    .clear_current_o  (gate.clear_current),
    .advance_o        (gate.advance),
    .ack_valid_o      (gate.ack_valid),
    .ack_ready_i      (ack_ready_i),
    .ack_o            (gate.ack),
    .scrub_valid_o    (gate.scrub_valid),
    .scrub_urgent_o   (gate.scrub_urgent),
    .scrub_ready_i    (scrub_ready_i),
    .scrub_op_o       (gate.scrub_op),
    .scrub_done_i     (scrub_done_i),
    .scrub_done_set_i (scrub_done_set_i)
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

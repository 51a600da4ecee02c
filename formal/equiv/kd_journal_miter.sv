// ============================================================================
// kd_journal_miter.sv
// Original and mutant kd_journal on shared inputs
// ============================================================================

module kd_journal_miter
  import kd_pkg::*;
  import kd_l2_pkg::*;
(
  input logic                                      clk_i,
  input logic                                      rst_ni,
  input slice_id_t                                 slice_id_i,
  input journal_count_t                            journal_limit_i,
  input journal_count_t                            journal_watermark_i,
  input logic                                      flush_req_i,
  input logic                                      inval_req_i,
  input logic                                      append_valid_i,
  input l2_set_t                                   append_set_i,
  input l2_way_t                                   append_way_i,
  input logic                                      release_valid_i,
  input core_id_t                                  release_src_i,
  input src_tag_t                                  release_tag_i,
  input logic                                      maint_ready_i,
  input logic                                      core_waiting_i,
  input ops_ahead_t                                ops_ahead_i,
  input logic           [$clog2(WB_ENTRIES+1)-1:0] wb_credits_i,
  input logic                                      wb_hold_i,
  input logic                                      scan_valid_i,
  input l2_set_t                                   scan_set_i,
  input way_vec_t                                  scan_ways_i,
  input logic                                      maint_done_i,
  input logic           [          WB_ENTRIES-1:0] wb_busy_i,
  input logic                                      wb_done_valid_i,
  input kd_wr_rsp_t                                wb_done_i,
  input logic                                      ack_ready_i
);

  typedef struct packed {
    logic      walk_busy;
    logic      mshr_clear;
    logic      maint_valid;
    kd_l2_op_t maint_op;
    logic      wb_reserve;
    logic      maint_urgent;
    logic      ack_valid;
    kd_xrsp_t  ack;
  } outputs_t;

  outputs_t gold;
  outputs_t gate;
  logic     busy [WB_ENTRIES];

  for (genvar entry = 0; entry < WB_ENTRIES; entry++) begin : g_busy
    assign busy[entry] = wb_busy_i[entry];
  end

  kd_journal u_gold (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .slice_id_i         (slice_id_i),
    .journal_limit_i    (journal_limit_i),
    .journal_watermark_i(journal_watermark_i),
    .flush_req_i        (flush_req_i),
    .inval_req_i        (inval_req_i),
    .walk_busy_o        (gold.walk_busy),
    .mshr_clear_o       (gold.mshr_clear),
    .append_valid_i     (append_valid_i),
    .append_set_i       (append_set_i),
    .append_way_i       (append_way_i),
    .release_valid_i    (release_valid_i),
    .release_src_i      (release_src_i),
    .release_tag_i      (release_tag_i),
    .maint_valid_o      (gold.maint_valid),
    .maint_ready_i      (maint_ready_i),
    .maint_op_o         (gold.maint_op),
    .wb_reserve_o       (gold.wb_reserve),
    .maint_urgent_o     (gold.maint_urgent),
    .core_waiting_i     (core_waiting_i),
    .ops_ahead_i        (ops_ahead_i),
    .wb_credits_i       (wb_credits_i),
    .wb_hold_i          (wb_hold_i),
    .scan_valid_i       (scan_valid_i),
    .scan_set_i         (scan_set_i),
    .scan_ways_i        (scan_ways_i),
    .maint_done_i       (maint_done_i),
    .wb_busy_i          (busy),
    .wb_done_valid_i    (wb_done_valid_i),
    .wb_done_i          (wb_done_i),
    .ack_valid_o        (gold.ack_valid),
    .ack_ready_i        (ack_ready_i),
    .ack_o              (gold.ack)
  );

  kd_journal_mutant u_gate (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .slice_id_i         (slice_id_i),
    .journal_limit_i    (journal_limit_i),
    .journal_watermark_i(journal_watermark_i),
    .flush_req_i        (flush_req_i),
    .inval_req_i        (inval_req_i),
    .walk_busy_o        (gate.walk_busy),
    .mshr_clear_o       (gate.mshr_clear),
    .append_valid_i     (append_valid_i),
    .append_set_i       (append_set_i),
    .append_way_i       (append_way_i),
    .release_valid_i    (release_valid_i),
    .release_src_i      (release_src_i),
    .release_tag_i      (release_tag_i),
    .maint_valid_o      (gate.maint_valid),
    .maint_ready_i      (maint_ready_i),
    .maint_op_o         (gate.maint_op),
    .wb_reserve_o       (gate.wb_reserve),
    .maint_urgent_o     (gate.maint_urgent),
    .core_waiting_i     (core_waiting_i),
    .ops_ahead_i        (ops_ahead_i),
    .wb_credits_i       (wb_credits_i),
    .wb_hold_i          (wb_hold_i),
    .scan_valid_i       (scan_valid_i),
    .scan_set_i         (scan_set_i),
    .scan_ways_i        (scan_ways_i),
    .maint_done_i       (maint_done_i),
    .wb_busy_i          (busy),
    .wb_done_valid_i    (wb_done_valid_i),
    .wb_done_i          (wb_done_i),
    .ack_valid_o        (gate.ack_valid),
    .ack_ready_i        (ack_ready_i),
    .ack_o              (gate.ack)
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

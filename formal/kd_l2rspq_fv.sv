// ============================================================================
// kd_l2rspq_fv.sv
// Release answers through the slice response queue
// ============================================================================

`include "kd_assert.svh"

module kd_l2rspq_fv
  import kd_pkg::*;
  import kd_l2_pkg::*;
#(
  // Cycles from the end of a pass to its last answer on rsp_valid_o
  parameter int unsigned BOUND = 2 * CORES + 1
) (
  input logic clk_i,
  input logic rst_ni,

  // Free stimulus
  input logic                   data_rsp_valid_i,
  input logic                   data_rsp_ack_i,
  input logic [$clog2(CORES):0] owe_i,
  input logic                   finish_i,
  input logic                   pick_target_i
);

  localparam int unsigned AgeW = $clog2(BOUND + 2);
  localparam int unsigned CountW = $clog2(CORES) + 1;

  typedef logic [AgeW-1:0] age_t;
  typedef logic [CountW-1:0] count_t;

  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_cycle_q);
  end

  // --------------------------------------------------------------------------
  // Unit under proof
  // --------------------------------------------------------------------------

  // kd_l2rspq passes the fields of an answer through unread, so the tag
  // marks the answer under watch and the other answers are only counted
  logic     ack_valid;
  logic     ack_ready;
  logic     ack_target;
  kd_xrsp_t ack;
  logic     acq_ack_ready;
  kd_xrsp_t data_rsp;
  logic     rsp_credit;
  logic     rsp_valid;
  kd_xrsp_t rsp;
  logic     target_owed_q;
  count_t   others_owed_q;

  always_comb begin
    ack           = '0;
    ack.kind      = XRSP_FENCE;
    ack.tag       = src_tag_t'(ack_target);
    data_rsp      = '0;
    data_rsp.kind = data_rsp_ack_i ? XRSP_ACK : XRSP_DATA;
  end

  assign ack_valid  = target_owed_q || (others_owed_q != '0);
  assign ack_target = target_owed_q && (pick_target_i || others_owed_q == '0);

  kd_l2rspq u_rspq (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .data_rsp_valid_i(data_rsp_valid_i),
    .data_rsp_i      (data_rsp),
    .ack_valid_i     (ack_valid),
    .ack_ready_o     (ack_ready),
    .ack_i           (ack),
    .acq_ack_valid_i (1'b0),
    .acq_ack_ready_o (acq_ack_ready),
    .acq_ack_i       ('0),
    .rsp_credit_o    (rsp_credit),
    .rsp_credits_i   ('0),
    .rsp_valid_o     (rsp_valid),
    .rsp_ready_i     (1'b1),
    .rsp_o           (rsp)
  );

  // --------------------------------------------------------------------------
  // Journal answers
  // --------------------------------------------------------------------------

  // The answer under watch is owed from the cycle after the end of its pass.
  // One owed answer is offered in every cycle, in any order. Answers of the
  // other cores, of this pass or any other, may be owed at any time, one per
  // core with a release open.
  logic   ack_fire;
  logic   armed_q;
  logic   ended_q;
  age_t   age_q;
  logic   shown;
  logic   shown_target;
  count_t others_open;
  count_t others_answered_q;

  assign ack_fire = ack_valid && ack_ready;
  assign shown = rsp_valid && (rsp.kind == XRSP_FENCE);
  assign shown_target = shown && rsp.tag[0];
  assign others_open  = others_owed_q
      + count_t'(u_rspq.journal_valid_q && !u_rspq.journal_q.tag[0])
      + count_t'(shown && !rsp.tag[0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      target_owed_q     <= 1'b0;
      others_owed_q     <= '0;
      armed_q           <= 1'b0;
      ended_q           <= 1'b0;
      age_q             <= '0;
      others_answered_q <= '0;
    end else begin
      others_owed_q <= others_owed_q - count_t'(ack_fire && !ack_target) + owe_i;
      if (ack_fire && ack_target) begin
        target_owed_q <= 1'b0;
      end
      if (finish_i) begin
        target_owed_q <= 1'b1;
        armed_q       <= 1'b1;
        ended_q       <= 1'b1;
      end
      if (armed_q && age_q != '1) begin
        age_q <= age_q + 1'b1;
      end
      if (armed_q && shown && !rsp.tag[0]) begin
        others_answered_q <= others_answered_q + 1'b1;
      end
      if (armed_q && shown_target) begin
        armed_q <= 1'b0;
      end
    end
  end

  // A core that had its answer sends its next release through the ingress
  // and the pipeline, far longer than the bound, so it is owed nothing again
  // before the answer under watch
  `KD_PROVE_ASSUME(OneOpen_M, 32'(others_open) + 32'(others_answered_q) + 32'(owe_i) <= CORES - 1)
  `KD_PROVE_ASSUME(OnePass_M, !(finish_i && ended_q))

  // Every data-stage response has a place reserved by a credit at P0
  `KD_PROVE_ASSUME(QueueRoom_M, !data_rsp_valid_i || 32'(u_rspq.rsp_count) < RSP_DEPTH - 1)

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  // age_q counts from the cycle after the pass end
  `KD_PROVE(AnswerBound_A, !(armed_q && 32'(age_q) >= BOUND - 1) || shown_target)

endmodule

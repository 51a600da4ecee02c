// ============================================================================
// kd_l2rspq.sv
// Slice response queue and output register
// ============================================================================

`include "kd_assert.svh"

module kd_l2rspq
  import kd_pkg::*;
  import kd_l2_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic     data_rsp_valid_i,
  input kd_xrsp_t data_rsp_i,

  input  logic     ack_valid_i,
  output logic     ack_ready_o,
  input  logic     acq_ack_valid_i,
  output logic     acq_ack_ready_o,
  // Answers are fence responses and carry no data
  // verilator lint_off UNUSEDSIGNAL
  input  kd_xrsp_t ack_i,
  input  kd_xrsp_t acq_ack_i,
  // verilator lint_on UNUSEDSIGNAL

  output logic       rsp_credit_o,
  input  rsp_count_t rsp_credits_i,

  output logic     rsp_valid_o,
  input  logic     rsp_ready_i,
  output kd_xrsp_t rsp_o
);

  localparam int unsigned RspPtrW = $clog2(RSP_DEPTH);

  typedef logic [RspPtrW-1:0] rsp_ptr_t;

  typedef struct packed {
    kd_xrsp_kind_e kind;
    core_id_t      dst;
    slice_id_t     src;
    src_tag_t      tag;
    logic          err;
  } answer_t;

  function automatic kd_xrsp_t response_of(answer_t answer);
    kd_xrsp_t rsp;
    rsp      = '0;
    rsp.kind = answer.kind;
    rsp.dst  = answer.dst;
    rsp.src  = answer.src;
    rsp.tag  = answer.tag;
    rsp.err  = answer.err;
    return rsp;
  endfunction

  logic       queue_push;
  logic       queue_empty;
  logic       queue_pop;
  logic       queue_read;
  logic       queue_reread;
  rsp_ptr_t   queue_raddr;
  kd_xrsp_t   queue_head;
  rsp_ptr_t   queue_wptr_q;
  rsp_ptr_t   queue_rptr_q;
  rsp_count_t queue_stored_q;
  logic       queue_head_valid_q;
  rsp_count_t rsp_count;
  logic       side_valid;
  kd_xrsp_t   side_rsp;
  logic       side_take;
  answer_t    ack_answer;
  answer_t    acq_answer;
  logic       journal_valid_q;
  answer_t    journal_q;
  logic       epoch_valid_q;
  answer_t    epoch_q;
  logic       journal_valid;
  answer_t    journal_answer;
  logic       epoch_valid;
  answer_t    epoch_answer;
  logic       answer_valid;
  answer_t    answer;
  logic       take_answer;
  logic       take_journal;
  logic       take_epoch;
  logic       answer_turn_q;
  logic       out_valid_q;
  kd_xrsp_t   out_q;
  logic       out_load;
  logic       rsp_credit_q;

  // --------------------------------------------------------------------------
  // Answer registers
  // --------------------------------------------------------------------------

  // Each register takes an answer whenever it is empty, so the readies come
  // from flops. An answer that has the turn goes on to the output register
  // in the cycle it is taken and leaves its register empty.
  assign ack_ready_o     = !journal_valid_q;
  assign acq_ack_ready_o = !epoch_valid_q;

  always_comb begin
    ack_answer.kind = ack_i.kind;
    ack_answer.dst  = ack_i.dst;
    ack_answer.src  = ack_i.src;
    ack_answer.tag  = ack_i.tag;
    ack_answer.err  = ack_i.err;
    acq_answer.kind = acq_ack_i.kind;
    acq_answer.dst  = acq_ack_i.dst;
    acq_answer.src  = acq_ack_i.src;
    acq_answer.tag  = acq_ack_i.tag;
    acq_answer.err  = acq_ack_i.err;
  end

  assign journal_valid  = journal_valid_q || ack_valid_i;
  assign journal_answer = journal_valid_q ? journal_q : ack_answer;
  assign epoch_valid    = epoch_valid_q || acq_ack_valid_i;
  assign epoch_answer   = epoch_valid_q ? epoch_q : acq_answer;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      journal_valid_q <= 1'b0;
      journal_q       <= '0;
      epoch_valid_q   <= 1'b0;
      epoch_q         <= '0;
    end else begin
      journal_valid_q <= journal_valid && !take_journal;
      epoch_valid_q   <= epoch_valid && !take_epoch;
      if (ack_valid_i && ack_ready_o) begin
        journal_q <= ack_answer;
      end
      if (acq_ack_valid_i && acq_ack_ready_o) begin
        epoch_q <= acq_answer;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Output select
  // --------------------------------------------------------------------------

  // Every data-stage response has a credit from P0, so the queue always has
  // room. A response passes the queue when the queue is empty.
  assign queue_empty  = !queue_head_valid_q && (queue_stored_q == '0);
  assign side_valid   = queue_head_valid_q || (queue_empty && data_rsp_valid_i);
  assign side_rsp     = queue_head_valid_q ? queue_head : data_rsp_i;

  // Answers take turns with the queue side, the journal's first
  assign answer_valid = journal_valid || epoch_valid;
  assign answer       = journal_valid ? journal_answer : epoch_answer;
  assign out_load     = !out_valid_q || rsp_ready_i;
  assign take_answer  = answer_valid && (!side_valid || answer_turn_q);
  assign take_journal = out_load && take_answer && journal_valid;
  assign take_epoch   = out_load && take_answer && !journal_valid;
  assign side_take    = out_load && !take_answer && side_valid;
  assign queue_pop    = side_take && queue_head_valid_q;
  assign queue_push   = data_rsp_valid_i && !(side_take && queue_empty);

  // The credit of a response that leaves the queue side returns one cycle
  // later from a flop, because kd_l2tag needs it early in its cycle
  assign rsp_credit_o = rsp_credit_q;

  // --------------------------------------------------------------------------
  // Queue
  // --------------------------------------------------------------------------

  // Queue in a register file. Its read register is the queue head, so the
  // next entry is read in the cycle of a pop. The RAM keeps its read data for
  // one cycle only, so the head row is read again in every cycle that the
  // head stays. An entry written in this cycle is not counted yet, so a row
  // is never read and written together.
  assign queue_read   = (queue_stored_q != '0) && (!queue_head_valid_q || queue_pop);
  assign queue_reread = queue_head_valid_q && !queue_pop;
  assign queue_raddr  = queue_reread ? queue_rptr_q - 1'b1 : queue_rptr_q;
  assign rsp_count    = queue_stored_q + rsp_count_t'(queue_head_valid_q);

  // The response is written from the input ports, early in the cycle
  kd_ram_1r1w #(
    .WIDTH        ($bits(kd_xrsp_t)),
    .DEPTH        (RSP_DEPTH),
    .WRITE_ON_FALL(1'b1)
  ) u_rsp_queue (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .re_i   (queue_read || queue_reread),
    .raddr_i(queue_raddr),
    .rdata_o(queue_head),
    .we_i   (queue_push),
    .waddr_i(queue_wptr_q),
    .wdata_i(data_rsp_i)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_wptr_q       <= '0;
      queue_rptr_q       <= '0;
      queue_stored_q     <= '0;
      queue_head_valid_q <= 1'b0;
    end else begin
      queue_wptr_q   <= queue_wptr_q + rsp_ptr_t'(queue_push);
      queue_rptr_q   <= queue_rptr_q + rsp_ptr_t'(queue_read);
      queue_stored_q <= queue_stored_q + rsp_count_t'(queue_push) - rsp_count_t'(queue_read);
      if (queue_read) begin
        queue_head_valid_q <= 1'b1;
      end else if (queue_pop) begin
        queue_head_valid_q <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Output register
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q   <= 1'b0;
      out_q         <= '0;
      answer_turn_q <= 1'b0;
      rsp_credit_q  <= 1'b0;
    end else begin
      rsp_credit_q <= side_take;
      if (out_load) begin
        out_valid_q <= answer_valid || side_valid;
        if (take_answer) begin
          out_q <= response_of(answer);
        end else if (side_valid) begin
          out_q <= side_rsp;
        end
        if (answer_valid || side_valid) begin
          answer_turn_q <= !take_answer;
        end
      end
    end
  end

  assign rsp_valid_o = out_valid_q;
  assign rsp_o       = out_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `KD_ASSERT(ResponseHeld_A, rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(rsp_o))
  `KD_ASSERT(ResponseQueueRoom_A, queue_push |-> 32'(rsp_count) < RSP_DEPTH)
  `KD_ASSERT(QueueRowApart_A,
             queue_push && (queue_read || queue_reread) |-> queue_wptr_q != queue_raddr)
  `KD_ASSERT(ResponseCreditsFree_A,
             32'(rsp_credits_i) + 32'(rsp_count) + 32'(rsp_credit_q) <= RSP_DEPTH)
  `KD_ASSERT(AnswerTurn_A, answer_valid && !take_answer && out_load |=> take_answer || !out_load)
  `KD_ASSERT(JournalTurn_A,
             journal_valid_q && !take_journal && out_load |=> take_journal || !out_load)

endmodule

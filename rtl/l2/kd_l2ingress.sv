// ============================================================================
// kd_l2ingress.sv
// Slice ingress queue and request credits
// ============================================================================

`include "kd_assert.svh"

module kd_l2ingress
  import kd_pkg::*;
  import kd_l2_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic init_done_i,

  input  logic     req_valid_i,
  input  kd_xreq_t req_i,
  output logic     req_credit_o,

  output logic      core_valid_o,
  input  logic      core_ready_i,
  output kd_l2_op_t core_op_o,

  input logic  replay_i,
  input logic  core_pass_i,
  input slot_t core_pass_slot_i,

  output line_addr_t pass_addr_o,
  output logic       pass_amo_bad_o
);

  // verilog_format: off
  localparam int unsigned PtrW     = SLOT_W + 1;
  localparam int unsigned OwedW    = $clog2(2 * INGRESS_DEPTH + 1);

  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [OwedW-1:0] owed_t;

  localparam ptr_t IngressFull  = ptr_t'(INGRESS_DEPTH);
  localparam owed_t InitCredits = owed_t'(INGRESS_DEPTH);
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Queue
  // --------------------------------------------------------------------------

  // Entries are kept until their request passes P3. A replay moves the issue
  // pointer back to the oldest entry.
  kd_xreq_t [INGRESS_DEPTH-1:0] ingress_q;
  l2_set_t  [INGRESS_DEPTH-1:0] ingress_set_q;
  logic     [INGRESS_DEPTH-1:0] ingress_write_q;
  ptr_t                         head_q;
  ptr_t                         issue_q;
  ptr_t                         tail_q;
  kd_xreq_t                     issue_req;

  always_ff @(posedge clk_i) begin
    if (req_valid_i) begin
      ingress_q[slot_t'(tail_q)]       <= req_i;
      ingress_set_q[slot_t'(tail_q)]   <= set_of(req_i.addr);
      ingress_write_q[slot_t'(tail_q)] <= may_write_d2(req_i.op, req_i.scope, req_i.be);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      issue_q <= '0;
      tail_q  <= '0;
    end else begin
      if (req_valid_i) begin
        tail_q <= tail_q + 1'b1;
      end
      if (core_pass_i) begin
        head_q <= head_q + 1'b1;
      end
      if (replay_i) begin
        issue_q <= head_q;
      end else if (core_valid_o && core_ready_i) begin
        issue_q <= issue_q + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Issue
  // --------------------------------------------------------------------------

  assign issue_req    = ingress_q[slot_t'(issue_q)];
  assign core_valid_o = (issue_q != tail_q);

  always_comb begin
    core_op_o            = '0;
    core_op_o.source     = SOURCE_CORE;
    core_op_o.set        = ingress_set_q[slot_t'(issue_q)];
    core_op_o.credits    = target_count_t'(1);
    core_op_o.bank_write = ingress_write_q[slot_t'(issue_q)];
    core_op_o.op         = issue_req.op;
    core_op_o.scope      = issue_req.scope;
    core_op_o.amo        = issue_req.amo;
    core_op_o.size       = issue_req.size;
    core_op_o.src        = issue_req.src;
    core_op_o.tag        = issue_req.tag;
    core_op_o.addr       = issue_req.addr;
    core_op_o.be         = issue_req.be;
    core_op_o.data       = issue_req.data;
    core_op_o.compare    = issue_req.compare;
    core_op_o.slot       = slot_t'(issue_q);
  end

  // --------------------------------------------------------------------------
  // Oldest entry
  // --------------------------------------------------------------------------

  kd_xop_e      pass_op;
  kd_amo_e      pass_amo;
  byte_mask_t   pass_be;
  kd_amo_size_e pass_size;
  logic         pass_amo_ok;

  assign pass_op        = ingress_q[slot_t'(head_q)].op;
  assign pass_addr_o    = ingress_q[slot_t'(head_q)].addr;
  assign pass_amo       = ingress_q[slot_t'(head_q)].amo;
  assign pass_be        = ingress_q[slot_t'(head_q)].be;
  assign pass_size      = ingress_q[slot_t'(head_q)].size;
  assign pass_amo_ok    = amo_op_ok(pass_amo) && amo_be_ok(pass_be, pass_size);
  assign pass_amo_bad_o = (pass_op == XOP_ATOMIC) && !pass_amo_ok;

  // --------------------------------------------------------------------------
  // Credits
  // --------------------------------------------------------------------------

  owed_t owed_q;
  logic  seeded_q;
  logic  seed;

  assign seed         = init_done_i && !seeded_q;
  assign req_credit_o = (owed_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q   <= '0;
      seeded_q <= 1'b0;
    end else begin
      owed_q   <= owed_q + (seed ? InitCredits : owed_t'(0)) + owed_t'(core_pass_i)
          - owed_t'(req_credit_o);
      seeded_q <= seeded_q || seed;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `KD_ASSERT(IngressRoom_A, req_valid_i |-> (tail_q - head_q) < IngressFull)
  `KD_ASSERT(IngressOrder_A,
             ((issue_q - head_q) <= (tail_q - head_q)) && ((tail_q - head_q) <= IngressFull))
  `KD_ASSERT(RetireInOrder_A, core_pass_i |-> core_pass_slot_i == slot_t'(head_q))
  `KD_ASSERT(ReplayFromHead_A, replay_i |-> core_pass_slot_i == slot_t'(head_q))
  `KD_ASSERT(NoRequestBeforeCredit_A, !seeded_q |-> !req_valid_i)
  `KD_ASSERT(CreditsBounded_A, owed_q <= InitCredits)

endmodule

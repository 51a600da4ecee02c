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
  // pointer back to the oldest entry. The set and the writer mark, which P0
  // decides on, and the address and the atomic check, which the oldest entry
  // also needs, stay in flops. The rest of the request sits in a register
  // file that only the issue pointer reads.
  typedef struct packed {
    kd_xop_e      op;
    kd_scope_e    scope;
    kd_amo_e      amo;
    kd_amo_size_e size;
    core_id_t     src;
    src_tag_t     tag;
    byte_mask_t   be;
    line_data_t   data;
    amo_data_t    compare;
  } payload_t;

  l2_set_t    [INGRESS_DEPTH-1:0] ingress_set_q;
  logic       [INGRESS_DEPTH-1:0] ingress_write_q;
  line_addr_t [INGRESS_DEPTH-1:0] ingress_addr_q;
  logic       [INGRESS_DEPTH-1:0] ingress_amo_bad_q;
  ptr_t                           head_q;
  ptr_t                           issue_q;
  ptr_t                           issue_d;
  ptr_t                           tail_q;
  payload_t                       write_payload;
  payload_t                       issue_payload;
  logic                           issue_read;
  logic                           issue_ready_q;
  logic                           write_amo_ok;

  assign write_amo_ok = amo_op_ok(req_i.amo) && amo_be_ok(req_i.be, req_i.size);

  always_ff @(posedge clk_i) begin
    if (req_valid_i) begin
      ingress_set_q[slot_t'(tail_q)]     <= set_of(req_i.addr);
      ingress_write_q[slot_t'(tail_q)]   <= may_write_d2(req_i.op, req_i.scope, req_i.be);
      ingress_addr_q[slot_t'(tail_q)]    <= req_i.addr;
      ingress_amo_bad_q[slot_t'(tail_q)] <= (req_i.op == XOP_ATOMIC) && !write_amo_ok;
    end
  end

  // Next issue pointer and its read. The tail compare of each candidate is
  // formed from flops, so the late grant and replay only select.
  always_comb begin
    issue_d    = issue_q;
    issue_read = (issue_q != tail_q);
    if (replay_i) begin
      issue_d    = head_q;
      issue_read = (head_q != tail_q);
    end else if (core_valid_o && core_ready_i) begin
      issue_d    = issue_q + 1'b1;
      issue_read = (issue_q + 1'b1 != tail_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q        <= '0;
      issue_q       <= '0;
      tail_q        <= '0;
      issue_ready_q <= 1'b0;
    end else begin
      if (req_valid_i) begin
        tail_q <= tail_q + 1'b1;
      end
      if (core_pass_i) begin
        head_q <= head_q + 1'b1;
      end
      issue_q       <= issue_d;
      issue_ready_q <= issue_read;
    end
  end

  // --------------------------------------------------------------------------
  // Payload store
  // --------------------------------------------------------------------------

  // The entry that the issue pointer will name is read in every cycle, so
  // the read register holds the offered request and is never stale. Only
  // entries written before this cycle are read, which keeps the read off the
  // row being written and adds one cycle to a request that finds the queue
  // empty.

  always_comb begin
    write_payload         = '0;
    write_payload.op      = req_i.op;
    write_payload.scope   = req_i.scope;
    write_payload.amo     = req_i.amo;
    write_payload.size    = req_i.size;
    write_payload.src     = req_i.src;
    write_payload.tag     = req_i.tag;
    write_payload.be      = req_i.be;
    write_payload.data    = req_i.data;
    write_payload.compare = req_i.compare;
  end

  // The request is written from the input ports, early in the cycle
  kd_ram_1r1w #(
    .WIDTH        ($bits(payload_t)),
    .DEPTH        (INGRESS_DEPTH),
    .WRITE_ON_FALL(1'b1)
  ) u_payload (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .re_i   (issue_read),
    .raddr_i(slot_t'(issue_d)),
    .rdata_o(issue_payload),
    .we_i   (req_valid_i),
    .waddr_i(slot_t'(tail_q)),
    .wdata_i(write_payload)
  );

  // --------------------------------------------------------------------------
  // Issue
  // --------------------------------------------------------------------------

  assign core_valid_o = issue_ready_q;

  always_comb begin
    core_op_o            = '0;
    core_op_o.source     = SOURCE_CORE;
    core_op_o.set        = ingress_set_q[slot_t'(issue_q)];
    core_op_o.credits    = target_count_t'(1);
    core_op_o.bank_write = ingress_write_q[slot_t'(issue_q)];
    core_op_o.op         = issue_payload.op;
    core_op_o.scope      = issue_payload.scope;
    core_op_o.amo        = issue_payload.amo;
    core_op_o.size       = issue_payload.size;
    core_op_o.src        = issue_payload.src;
    core_op_o.tag        = issue_payload.tag;
    core_op_o.addr       = ingress_addr_q[slot_t'(issue_q)];
    core_op_o.be         = issue_payload.be;
    core_op_o.data       = issue_payload.data;
    core_op_o.compare    = issue_payload.compare;
    core_op_o.slot       = slot_t'(issue_q);
  end

  // --------------------------------------------------------------------------
  // Oldest entry
  // --------------------------------------------------------------------------

  assign pass_addr_o    = ingress_addr_q[slot_t'(head_q)];
  assign pass_amo_bad_o = ingress_amo_bad_q[slot_t'(head_q)];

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
  `KD_ASSERT(IssueRowApart_A, req_valid_i && issue_read |-> slot_t'(issue_d) != slot_t'(tail_q))
  `KD_ASSERT(IssueWritten_A, core_valid_o |-> issue_q != tail_q)
  `KD_ASSERT(IssueHeld_A, core_valid_o && !core_ready_i && !replay_i |=> core_valid_o && $stable
                          (core_op_o))
  `KD_ASSERT(NoRequestBeforeCredit_A, !seeded_q |-> !req_valid_i)
  `KD_ASSERT(CreditsBounded_A, owed_q <= InitCredits)

endmodule

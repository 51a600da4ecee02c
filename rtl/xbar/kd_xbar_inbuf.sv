// ============================================================================
// kd_xbar_inbuf.sv
// Shared crossbar input buffer, ordered per output
// ============================================================================

`include "kd_assert.svh"

module kd_xbar_inbuf #(
  parameter type         T       = logic,
  parameter int unsigned OUTPUTS = 4,
  parameter int unsigned DEPTH   = 8
) (
  input  logic                                             clk_i,
  input  logic                                             rst_ni,
  input  logic                                             enable_i,
  input  logic                                             in_valid_i,
  output logic                                             in_ready_o,
  input  T                                                 in_data_i,
  input  logic [((OUTPUTS > 1) ? $clog2(OUTPUTS) : 1)-1:0] in_dst_i,
  output logic [                              OUTPUTS-1:0] head_valid_o,
  input  logic [                              OUTPUTS-1:0] pop_i,
  output T                                                 read_data_o
);

  localparam int unsigned SlotWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned CountWidth = $clog2(DEPTH + 1);

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [CountWidth-1:0] count_t;

  // Payload slots sit in one register file. Each output keeps a FIFO of slot
  // numbers, so entries for one output leave in arrival order and a blocked
  // output never holds up the others.
  logic   [  DEPTH-1:0] free_q;
  logic   [  DEPTH-1:0] free_d;
  slot_t                alloc_slot;
  logic                 alloc_valid;
  logic                 push;

  logic   [OUTPUTS-1:0] order_push;
  logic   [OUTPUTS-1:0] order_ready;
  slot_t                order_head  [OUTPUTS];
  count_t               order_count [OUTPUTS];

  logic                 pop;
  slot_t                pop_slot;

  // --------------------------------------------------------------------------
  // Allocation
  // --------------------------------------------------------------------------

  kd_prio_enc #(
    .N(DEPTH)
  ) u_free_slot (
    .req_i  (free_q),
    .idx_o  (alloc_slot),
    .valid_o(alloc_valid)
  );

  assign in_ready_o = enable_i && alloc_valid;
  assign push       = in_valid_i && in_ready_o;

  // --------------------------------------------------------------------------
  // Per-output slot order
  // --------------------------------------------------------------------------

  for (genvar out = 0; out < OUTPUTS; out++) begin : g_order
    assign order_push[out] = push && (32'(in_dst_i) == out);

    kd_fifo #(
      .T    (slot_t),
      .DEPTH(DEPTH)
    ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (order_push[out]),
      .in_ready_o (order_ready[out]),
      .in_data_i  (alloc_slot),
      .out_valid_o(head_valid_o[out]),
      .out_ready_i(pop_i[out]),
      .out_data_o (order_head[out]),
      .count_o    (order_count[out])
    );
  end

  // --------------------------------------------------------------------------
  // Release and payload read
  // --------------------------------------------------------------------------

  assign pop = (pop_i != '0);

  always_comb begin
    pop_slot = '0;
    for (int unsigned out = 0; out < OUTPUTS; out++) begin
      if (pop_i[out]) begin
        pop_slot = pop_slot | order_head[out];
      end
    end
  end

  // The payload is read in the grant cycle, from the pop slot that the
  // allocator has just formed, so it reaches the switch in the next cycle as
  // a flop store would. The slot is freed on the same edge, and a new entry
  // can only be written into it after its read.
  always_comb begin
    free_d = free_q;
    if (push) begin
      free_d[alloc_slot] = 1'b0;
    end
    if (pop) begin
      free_d[pop_slot] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
    end else begin
      free_q <= free_d;
    end
  end

  kd_ram_1r1w #(
    .WIDTH($bits(T)),
    .DEPTH(DEPTH)
  ) u_payload (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .re_i   (pop),
    .raddr_i(pop_slot),
    .rdata_o(read_data_o),
    .we_i   (push),
    .waddr_i(alloc_slot),
    .wdata_i(in_data_i)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Age matrix, kept for the order check only: bit [slot][other] is set when
  // the entry in other arrived before the entry in slot.
  logic   [                                DEPTH-1:0] older_q      [DEPTH];
  logic   [((OUTPUTS > 1) ? $clog2(OUTPUTS) : 1)-1:0] dst_q        [DEPTH];
  logic                                               pop_in_order;
  count_t                                             queued;

  always_ff @(posedge clk_i) begin
    if (push) begin
      for (int unsigned slot = 0; slot < DEPTH; slot++) begin
        older_q[slot][alloc_slot] <= 1'b0;
      end
      older_q[alloc_slot] <= ~free_q;
      dst_q[alloc_slot]   <= in_dst_i;
    end
  end

  // The popped slot must be the oldest live entry for its output
  always_comb begin
    pop_in_order = 1'b1;
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      if (pop && !free_q[slot] && older_q[pop_slot][slot] && dst_q[slot] == dst_q[pop_slot]) begin
        pop_in_order = 1'b0;
      end
    end
  end

  always_comb begin
    queued = '0;
    for (int unsigned out = 0; out < OUTPUTS; out++) begin
      queued = queued + order_count[out];
    end
  end

  `KD_ASSERT(InputHeld_A, in_valid_i && !in_ready_o |=> in_valid_i && $stable(in_data_i))
  `KD_ASSERT(DestinationInRange_A, in_valid_i |-> 32'(in_dst_i) < OUTPUTS)
  `KD_ASSERT(OrderFifoRoom_A, (order_push & ~order_ready) == '0)
  `KD_ASSERT(PopOneOutput_A, $onehot0(pop_i))
  `KD_ASSERT(PopHasEntry_A, (pop_i & ~head_valid_o) == '0)
  `KD_ASSERT(PopSlotLive_A, pop |-> !free_q[pop_slot])
  `KD_ASSERT(PayloadRowApart_A, push && pop |-> alloc_slot != pop_slot)
  `KD_ASSERT(PerOutputOrder_A, pop_in_order)
  `KD_ASSERT(SlotsAccounted_A, queued == count_t'($countones(~free_q)))
  `KD_ASSERT(NoReadyInReset_A, !enable_i |-> !in_ready_o)

  for (genvar out = 0; out < OUTPUTS; out++) begin : g_order_check
    `KD_ASSERT(PopSlotForOutput_A, pop_i[out] |-> 32'(dst_q[pop_slot]) == out)
  end
`endif

endmodule

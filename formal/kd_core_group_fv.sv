// ============================================================================
// kd_core_group_fv.sv
// Fence completion bound once its responses are in
// ============================================================================

`include "kd_assert.svh"

module kd_core_group_fv
  import kd_pkg::*;
#(
  // Requests the modeled crossbar and slices hold at once
  parameter int unsigned SLOTS = 4,
  // Cycles a fence may wait once the last response it needs has arrived
  parameter int unsigned BOUND = 3
) (
  input logic clk_i,
  input logic rst_ni,

  // Free stimulus
  input logic                             enable_i,
  input logic                             inval_all_i,
  input logic                             core_req_valid_i,
  input kd_core_req_t                     core_req_i,
  input logic                             xreq_ready_i,
  input logic                             xrsp_valid_i,
  input kd_xrsp_t                         xrsp_i,
  input logic         [$clog2(SLOTS)-1:0] xrsp_slot_i
);

  localparam int unsigned SlotWidth = $clog2(SLOTS);
  localparam int unsigned CreditW = $clog2(L1_RSP_DEPTH + 1);
  localparam int unsigned OpenW = 8;
  localparam int unsigned AckW = $clog2(2 * SLICES + 1);
  localparam int unsigned WaitW = $clog2(BOUND + 2);
  localparam int unsigned LineBits = 4;
  localparam int unsigned CoreId = 0;

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [AckW-1:0] ack_count_t;
  typedef logic [WaitW-1:0] wait_t;

  kd_core_req_t        core_req;
  logic                core_req_ready;
  logic                core_rsp_valid;
  kd_core_rsp_t        core_rsp;
  logic                xreq_valid;
  kd_xreq_t            xreq;
  logic                xrsp_credit;
  logic                rel_done;
  logic         [31:0] rel_cycles;

  // --------------------------------------------------------------------------
  // Unit under proof
  // --------------------------------------------------------------------------

  kd_core_group #(
    .CORE_ID(CoreId)
  ) u_group (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .enable_i        (enable_i),
    .inval_all_i     (inval_all_i),
    .core_req_valid_i(core_req_valid_i),
    .core_req_ready_o(core_req_ready),
    .core_req_i      (core_req),
    .core_rsp_valid_o(core_rsp_valid),
    .core_rsp_o      (core_rsp),
    .xreq_valid_o    (xreq_valid),
    .xreq_ready_i    (xreq_ready_i),
    .xreq_o          (xreq),
    .xrsp_valid_i    (xrsp_valid_i),
    .xrsp_i          (xrsp_i),
    .xrsp_credit_o   (xrsp_credit),
    .rel_done_o      (rel_done),
    .rel_cycles_o    (rel_cycles)
  );

  // --------------------------------------------------------------------------
  // Reset and enable
  // --------------------------------------------------------------------------

  logic first_cycle_q = 1'b1;
  logic enable_q;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= enable_i;
    end
  end

  always_comb begin
    assume (rst_ni == !first_cycle_q);
  end

  // Enable rises once after tag initialization and stays high
  `KD_PROVE_ASSUME(EnableStays_M, !enable_q || enable_i)

  // --------------------------------------------------------------------------
  // Core side
  // --------------------------------------------------------------------------

  logic core_accept;
  logic core_fence;

  assign core_accept = core_req_valid_i && core_req_ready;
  assign core_fence  = (core_req.op == OP_FENCE);

  // Sixteen lines and a zero id, tied rather than assumed
  always_comb begin
    core_req      = core_req_i;
    core_req.addr = line_addr_t'(core_req_i.addr[LineBits-1:0]);
    core_req.id   = '0;
  end

  // --------------------------------------------------------------------------
  // Crossbar and slices
  // --------------------------------------------------------------------------

  logic          [  SLOTS-1:0] slot_busy_q;
  src_tag_t                    slot_tag_q  [SLOTS];
  kd_xrsp_kind_e               slot_kind_q [SLOTS];
  slice_id_t                   slot_slice_q[SLOTS];
  slot_t                       free_slot;
  logic                        free_found;
  logic                        xreq_fire;
  logic          [CreditW-1:0] credits_q;
  kd_xrsp_kind_e               xreq_kind;

  kd_prio_enc #(
    .N(SLOTS)
  ) u_free_slot (
    .req_i  (~slot_busy_q),
    .idx_o  (free_slot),
    .valid_o(free_found)
  );

  assign xreq_fire = xreq_valid && xreq_ready_i;

  always_comb begin
    unique case (xreq.op)
      XOP_WRITE:                xreq_kind = XRSP_ACK;
      XOP_SYS_REL, XOP_SYS_ACQ: xreq_kind = XRSP_FENCE;
      default:                  xreq_kind = XRSP_DATA;
    endcase
  end

  `KD_PROVE_ASSUME(XreqRoom_M, !xreq_ready_i || free_found)
  `KD_PROVE_ASSUME(XrspCredit_M, !xrsp_valid_i || (credits_q != '0))
  `KD_PROVE_ASSUME(XrspSlotBusy_M, !xrsp_valid_i || slot_busy_q[xrsp_slot_i])
  `KD_PROVE_ASSUME(XrspTag_M, !xrsp_valid_i || (xrsp_i.tag == slot_tag_q[xrsp_slot_i]))
  `KD_PROVE_ASSUME(XrspKind_M, !xrsp_valid_i || (xrsp_i.kind == slot_kind_q[xrsp_slot_i]))
  `KD_PROVE_ASSUME(XrspCore_M, !xrsp_valid_i || (xrsp_i.dst == core_id_t'(CoreId)))
  `KD_PROVE_ASSUME(XrspSlice_M, !xrsp_valid_i || (xrsp_i.src == slot_slice_q[xrsp_slot_i]))

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= '0;
    end else begin
      credits_q <= credits_q + CreditW'(xrsp_credit) - CreditW'(xrsp_valid_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_busy_q <= '0;
    end else begin
      if (xrsp_valid_i) begin
        slot_busy_q[xrsp_slot_i] <= 1'b0;
      end
      if (xreq_fire) begin
        slot_busy_q[free_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (xreq_fire) begin
      slot_tag_q[free_slot]   <= xreq.tag;
      slot_slice_q[free_slot] <= xreq_slice(xreq);
      slot_kind_q[free_slot]  <= xreq_kind;
    end
  end

  // --------------------------------------------------------------------------
  // Fence progress
  // --------------------------------------------------------------------------

  // A fence is ready once every earlier request of the core has its response
  // on the core port and, at system scope, every slice has acknowledged each
  // of its message phases. From then on it must complete within BOUND cycles.
  logic       [OpenW-1:0] open_q;
  logic                   fence_open_q;
  ack_count_t             acks_needed_q;
  ack_count_t             acks_seen_q;
  wait_t                  wait_q;
  logic                   fence_ready;
  logic                   fence_answer;
  logic                   fence_sys;
  logic                   fence_rel;
  logic                   fence_acq;

  assign fence_sys    = (core_req.scope == SCOPE_SYS);
  assign fence_rel    = (core_req.fence == FENCE_REL) || (core_req.fence == FENCE_ACQREL);
  assign fence_acq    = (core_req.fence == FENCE_ACQ) || (core_req.fence == FENCE_ACQREL);
  assign fence_answer = core_rsp_valid && (core_rsp.kind == RSP_FENCE);
  assign fence_ready  = fence_open_q && (open_q == '0) && (acks_seen_q == acks_needed_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      open_q <= open_q + OpenW'(core_accept && !core_fence)
              - OpenW'(core_rsp_valid && (core_rsp.kind != RSP_FENCE));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_open_q  <= 1'b0;
      acks_needed_q <= '0;
      acks_seen_q   <= '0;
      wait_q        <= '0;
    end else begin
      if (core_accept && core_fence) begin
        fence_open_q  <= 1'b1;
        acks_seen_q   <= '0;
        acks_needed_q <= '0;
        if (fence_sys && fence_rel) begin
          acks_needed_q <= ack_count_t'(SLICES);
        end
        if (fence_sys && fence_acq) begin
          acks_needed_q <= ack_count_t'(SLICES) + ack_count_t'(fence_rel ? SLICES : 0);
        end
      end else if (fence_answer) begin
        fence_open_q <= 1'b0;
      end

      if (fence_open_q && xrsp_valid_i && (xrsp_i.kind == XRSP_FENCE)) begin
        acks_seen_q <= acks_seen_q + 1'b1;
      end

      if (fence_ready && !fence_answer) begin
        wait_q <= (wait_q == wait_t'(BOUND + 1)) ? wait_q : wait_q + 1'b1;
      end else begin
        wait_q <= '0;
      end
    end
  end

  // Malformed fences are answered at once and carry no messages, so they
  // meet the same bound.
  `KD_PROVE(FenceBound_A, 32'(wait_q) <= BOUND)

endmodule

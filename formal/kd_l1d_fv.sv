// ============================================================================
// kd_l1d_fv.sv
// L1 fill freshness proof against its last acquire
// ============================================================================

`include "kd_assert.svh"

module kd_l1d_fv
  import kd_pkg::*;
#(
  // Requests the modeled crossbar and slices hold at once
  parameter int unsigned SLOTS = 4
) (
  input logic clk_i,
  input logic rst_ni,

  // Free stimulus
  input logic                             req_valid_i,
  input kd_core_req_t                     req_i,
  input logic                             inval_valid_i,
  input logic                             xreq_ready_i,
  input logic                             xrsp_valid_i,
  input kd_xrsp_t                         xrsp_i,
  input logic         [$clog2(SLOTS)-1:0] xrsp_slot_i
);

  localparam int unsigned SlotWidth = $clog2(SLOTS);
  localparam int unsigned CreditW = $clog2(L1_RSP_DEPTH + 1);
  localparam int unsigned LineBits = 4;
  localparam int unsigned CoreId = 0;

  typedef logic [SlotWidth-1:0] slot_t;

  kd_core_req_t req;
  logic         req_ready;
  logic         inval_ready;
  logic         msg_ready;
  logic         ack_valid;
  logic         ack_err;
  logic         fence_rsp_ready;
  logic         core_rsp_valid;
  kd_core_rsp_t core_rsp;
  slice_id_t    rsp_slice;
  logic         xreq_valid;
  kd_xreq_t     xreq;
  logic         xrsp_credit;

  // --------------------------------------------------------------------------
  // Unit under proof
  // --------------------------------------------------------------------------

  // Fence messages and fence completions come from kd_scope and do not touch
  // the tags or MSHRs, so they stay idle here.
  kd_l1d #(
    .CORE_ID(CoreId)
  ) u_l1d (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .req_valid_i      (req_valid_i),
    .req_ready_o      (req_ready),
    .req_i            (req),
    .inval_valid_i    (inval_valid_i),
    .inval_ready_o    (inval_ready),
    .msg_valid_i      (1'b0),
    .msg_ready_o      (msg_ready),
    .msg_i            ('0),
    .ack_valid_o      (ack_valid),
    .ack_err_o        (ack_err),
    .fence_rsp_valid_i(1'b0),
    .fence_rsp_ready_o(fence_rsp_ready),
    .fence_rsp_id_i   ('0),
    .fence_rsp_err_i  (1'b0),
    .core_rsp_valid_o (core_rsp_valid),
    .core_rsp_o       (core_rsp),
    .rsp_slice_o      (rsp_slice),
    .xreq_valid_o     (xreq_valid),
    .xreq_ready_i     (xreq_ready_i),
    .xreq_o           (xreq),
    .xrsp_valid_i     (xrsp_valid_i),
    .xrsp_i           (xrsp_i),
    .xrsp_credit_o    (xrsp_credit)
  );

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------

  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_cycle_q);
  end

  // --------------------------------------------------------------------------
  // Core side
  // --------------------------------------------------------------------------

  // Sixteen lines, four per set, give every way conflict the design can meet.
  // Request ids do not reach the tags or MSHR state and are held at zero.
  // Both are tied here rather than assumed, so the unused bits drop out.
  always_comb begin
    req      = req_i;
    req.addr = line_addr_t'(req_i.addr[LineBits-1:0]);
    req.id   = '0;
  end

  `KD_PROVE_ASSUME(ReqNotFence_M, !req_valid_i || (req.op != OP_FENCE))

  // --------------------------------------------------------------------------
  // Crossbar and slices
  // --------------------------------------------------------------------------

  // Every request sent takes a slot until its one response. A response
  // names a held slot and carries the tag, kind, core and slice of its request.
  logic          [  SLOTS-1:0] slot_busy_q;
  src_tag_t                    slot_tag_q   [SLOTS];
  kd_xrsp_kind_e               slot_kind_q  [SLOTS];
  slice_id_t                   slot_slice_q [SLOTS];
  logic          [  SLOTS-1:0] slot_stale_q;
  slot_t                       free_slot;
  logic                        free_found;
  logic                        xreq_fire;
  logic          [CreditW-1:0] credits_q;

  kd_prio_enc #(
    .N(SLOTS)
  ) u_free_slot (
    .req_i  (~slot_busy_q),
    .idx_o  (free_slot),
    .valid_o(free_found)
  );

  assign xreq_fire = xreq_valid && xreq_ready_i;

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
      slot_kind_q[free_slot]  <= (xreq.op == XOP_WRITE) ? XRSP_ACK : XRSP_DATA;
    end
  end

  // --------------------------------------------------------------------------
  // Ghost staleness
  // --------------------------------------------------------------------------

  // A request is stale once an acquire has fired after its acceptance. The
  // mark follows it through the request queue, the request register, the
  // slot and the response buffer. A flash clear never shares a cycle with a
  // lookup, so no request is accepted and aged in the same step.
  logic inval_fire;
  logic queue_head_stale;
  logic xreq_stale_q;
  logic buffer_head_stale;
  logic rsp_stale;

  assign inval_fire = inval_valid_i && inval_ready;
  assign rsp_stale  = slot_stale_q[xrsp_slot_i];

  kd_fv_stale_fifo #(
    .DEPTH(4)
  ) u_queue_stale (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_i      (u_l1d.u_xreq_queue.push),
    .push_stale_i(1'b0),
    .pop_i       (u_l1d.u_xreq_queue.pop),
    .mark_all_i  (inval_fire),
    .head_stale_o(queue_head_stale)
  );

  // Messages are idle, so the register holds only requests from the queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xreq_stale_q <= 1'b0;
    end else if (inval_fire) begin
      xreq_stale_q <= 1'b1;
    end else if (u_l1d.xq_pop) begin
      xreq_stale_q <= queue_head_stale;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_stale_q <= '0;
    end else if (inval_fire) begin
      slot_stale_q <= '1;
    end else if (xreq_fire) begin
      slot_stale_q[free_slot] <= xreq_stale_q;
    end
  end

  kd_fv_stale_fifo #(
    .DEPTH(L1_RSP_DEPTH)
  ) u_buffer_stale (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_i      (u_l1d.u_rspbuf.u_rsp_buffer.push),
    .push_stale_i(rsp_stale),
    .pop_i       (u_l1d.u_rspbuf.u_rsp_buffer.pop),
    .mark_all_i  (inval_fire),
    .head_stale_o(buffer_head_stale)
  );

  // Lines installed from stale fills, for the hit check
  logic [L1_WAYS-1:0] line_stale_q[L1_SETS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < L1_SETS; s++) begin
        line_stale_q[s] <= '0;
      end
    end else if (inval_fire) begin
      for (int unsigned s = 0; s < L1_SETS; s++) begin
        line_stale_q[s] <= '1;
      end
    end else if (u_l1d.fill_install) begin
      line_stale_q[u_l1d.fill_set][u_l1d.fill_way] <= buffer_head_stale;
    end
  end


  // --------------------------------------------------------------------------
  // Inductive invariants
  // --------------------------------------------------------------------------

  // These tie the ghost marks to the design state so that the proof closes
  // by induction. Each is itself proved.
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueuePtrW = $clog2(QueueDepth);
  localparam int unsigned BufferPtrW = $clog2(L1_RSP_DEPTH);
  localparam int unsigned RefCountW = 5;

  typedef logic [L1_MSHR_W-1:0] mshr_idx_t;

  logic [L1_MSHRS-1:0] mshr_stale_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mshr_stale_q <= '0;
    end else if (inval_fire) begin
      mshr_stale_q <= '1;
    end else if (u_l1d.s1_alloc) begin
      mshr_stale_q[u_l1d.mshr_free_idx] <= 1'b0;
    end
  end

  // Live entries of the request queue, the request register, the slots and
  // the response buffer
  logic                       queue_live  [  QueueDepth];
  kd_l1_tag_t                 queue_tag   [  QueueDepth];
  logic                       buffer_live [L1_RSP_DEPTH];
  kd_l1_tag_t                 buffer_tag  [L1_RSP_DEPTH];
  kd_l1_tag_t                 slot_fv_tag [       SLOTS];
  kd_l1_tag_t                 xreq_tag;
  logic       [RefCountW-1:0] mshr_refs   [    L1_MSHRS];
  logic                       marks_agree;

  always_comb begin
    for (int unsigned i = 0; i < QueueDepth; i++) begin
      queue_live[i] = (32'(QueuePtrW'(QueuePtrW'(i) - u_l1d.u_xreq_queue.read_ptr_q))
          < 32'(u_l1d.u_xreq_queue.count_q));
      queue_tag[i] = kd_l1_tag_t'(u_l1d.u_xreq_queue.storage_q[i].tag);
    end
    for (int unsigned i = 0; i < L1_RSP_DEPTH; i++) begin
      buffer_live[i] = (32'(BufferPtrW'(BufferPtrW'(i) - u_l1d.u_rspbuf.u_rsp_buffer.read_ptr_q))
          < 32'(u_l1d.u_rspbuf.u_rsp_buffer.count_q));
      buffer_tag[i] = kd_l1_tag_t'(u_l1d.u_rspbuf.u_rsp_buffer.storage_q[i].tag);
    end
    for (int unsigned i = 0; i < SLOTS; i++) begin
      slot_fv_tag[i] = kd_l1_tag_t'(slot_tag_q[i]);
    end
    xreq_tag    = kd_l1_tag_t'(u_l1d.xreq_q.tag);

    // The head being drained has already freed its MSHR
    marks_agree = 1'b1;
    for (int unsigned m = 0; m < L1_MSHRS; m++) begin
      mshr_refs[m] = '0;
      for (int unsigned i = 0; i < QueueDepth; i++) begin
        if (queue_live[i] && queue_tag[i].fill && (queue_tag[i].mshr == mshr_idx_t'(m))) begin
          mshr_refs[m] += 1'b1;
          marks_agree &= (queue_tag[i].epoch == u_l1d.u_mshr.epoch_q[m])
              && (u_queue_stale.stale_q[i] == mshr_stale_q[m])
              && (u_l1d.u_xreq_queue.storage_q[i].op == XOP_READ);
        end
      end
      if (u_l1d.xreq_valid_q && xreq_tag.fill && (xreq_tag.mshr == mshr_idx_t'(m))) begin
        mshr_refs[m] += 1'b1;
        marks_agree &= (xreq_tag.epoch == u_l1d.u_mshr.epoch_q[m])
            && (xreq_stale_q == mshr_stale_q[m]) && (u_l1d.xreq_q.op == XOP_READ);
      end
      for (int unsigned i = 0; i < SLOTS; i++) begin
        if (slot_busy_q[i] && slot_fv_tag[i].fill && (slot_fv_tag[i].mshr == mshr_idx_t'(m))) begin
          mshr_refs[m] += 1'b1;
          marks_agree &= (slot_fv_tag[i].epoch == u_l1d.u_mshr.epoch_q[m])
              && (slot_stale_q[i] == mshr_stale_q[m]) && (slot_kind_q[i] == XRSP_DATA);
        end
      end
      for (int unsigned i = 0; i < L1_RSP_DEPTH; i++) begin
        if (buffer_live[i] && buffer_tag[i].fill && (buffer_tag[i].mshr == mshr_idx_t'(m))
            && !(u_l1d.u_rspbuf.drain_active_q && (BufferPtrW'(i) == u_l1d.u_rspbuf.u_rsp_buffer.read_ptr_q))) begin
          mshr_refs[m] += 1'b1;
          marks_agree &= (buffer_tag[i].epoch == u_l1d.u_mshr.epoch_q[m])
              && (u_buffer_stale.stale_q[i] == mshr_stale_q[m])
              && (u_l1d.u_rspbuf.u_rsp_buffer.storage_q[i].kind == XRSP_DATA);
        end
      end
    end
  end

  for (genvar m = 0; m < L1_MSHRS; m++) begin : g_mshr_inv
    `KD_PROVE(
        MshrStaleEpoch_A,
        !u_l1d.u_mshr.valid_q[m] || (mshr_stale_q[m] == (u_l1d.u_mshr.epoch_q[m] != u_l1d.epoch_q)))
    `KD_PROVE(MshrOneRequest_A, mshr_refs[m] == RefCountW'(u_l1d.u_mshr.valid_q[m]))
  end

  `KD_PROVE(MarksAgree_A, marks_agree)
  `KD_PROVE(
      QueuePointers_A,
      (u_queue_stale.read_ptr_q == u_l1d.u_xreq_queue.read_ptr_q) && (u_queue_stale.write_ptr_q == u_l1d.u_xreq_queue.write_ptr_q))
  `KD_PROVE(
      BufferPointers_A,
      (u_buffer_stale.read_ptr_q == u_l1d.u_rspbuf.u_rsp_buffer.read_ptr_q) && (u_buffer_stale.write_ptr_q == u_l1d.u_rspbuf.u_rsp_buffer.write_ptr_q))
  `KD_PROVE(
      QueueShape_A,
      (u_l1d.u_xreq_queue.write_ptr_q == QueuePtrW'(u_l1d.u_xreq_queue.read_ptr_q + u_l1d.u_xreq_queue.count_q)) && (32'(u_l1d.u_xreq_queue.count_q) <= QueueDepth))
  `KD_PROVE(
      BufferShape_A,
      (u_l1d.u_rspbuf.u_rsp_buffer.write_ptr_q == BufferPtrW'(u_l1d.u_rspbuf.u_rsp_buffer.read_ptr_q + u_l1d.u_rspbuf.u_rsp_buffer.count_q)) && (32'(u_l1d.u_rspbuf.u_rsp_buffer.count_q) <= L1_RSP_DEPTH))
  `KD_PROVE(QueueRoom_A, 32'(u_l1d.u_xreq_queue.count_q) + 32'(u_l1d.s1_valid_q) <= QueueDepth)
  `KD_PROVE(
      CreditsAdd_A,
      32'(credits_q) + 32'(u_l1d.u_rspbuf.credit_q) + 32'(u_l1d.u_rspbuf.credit_owed_q) + 32'(u_l1d.u_rspbuf.u_rsp_buffer.count_q) == L1_RSP_DEPTH)
  for (genvar set = 0; set < L1_SETS; set++) begin : g_line_inv
    `KD_PROVE(LineFresh_A, (u_l1d.valid_q[set] & line_stale_q[set]) == '0)
  end

  `KD_PROVE(DrainHead_A, !u_l1d.u_rspbuf.drain_active_q || u_l1d.u_rspbuf.head_fill)

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  `KD_PROVE(FillNotStale_A, !u_l1d.fill_install || !buffer_head_stale)
  `KD_PROVE(HitNotStale_A, !u_l1d.s1_hit_load || !line_stale_q[u_l1d.s1_set][u_l1d.s1_hit_way])

endmodule

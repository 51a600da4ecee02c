// ============================================================================
// kd_l1_rspbuf.sv
// L1 response buffer, credits and target drain
// ============================================================================

`include "kd_assert.svh"

module kd_l1_rspbuf
  import kd_pkg::*;
#(
  parameter int unsigned CORE_ID = 0
) (
  input logic clk_i,
  input logic rst_ni,

  // Crossbar responses and credits
  input  logic     xrsp_valid_i,
  input  kd_xrsp_t xrsp_i,
  output logic     xrsp_credit_o,

  // Fence acknowledgements
  output logic ack_valid_o,
  output logic ack_err_o,

  // Fill at the head, started by kd_l1d
  output logic                                  fill_valid_o,
  output l1_epoch_t                             fill_epoch_o,
  output logic       [           L1_MSHR_W-1:0] fill_mshr_o,
  output logic                                  fill_err_o,
  output line_data_t                            fill_data_o,
  input  logic                                  fill_start_i,
  input  logic       [$clog2(L1_TARGETS+1)-1:0] fill_count_i,
  input  req_id_t                               fill_ids_i  [L1_TARGETS],

  // Responses to the core response register
  output logic         rsp_valid_o,
  input  logic         rsp_ready_i,
  output kd_core_rsp_t rsp_o,
  output slice_id_t    rsp_slice_o
);

  // --------------------------------------------------------------------------
  // Local types
  // --------------------------------------------------------------------------

  localparam int unsigned CountWidth = $clog2(L1_TARGETS + 1);
  localparam int unsigned SlotWidth = (L1_TARGETS > 1) ? $clog2(L1_TARGETS) : 1;
  localparam int unsigned CreditW = $clog2(L1_RSP_DEPTH + 1);
  localparam int unsigned RspCountW = $clog2(L1_RSP_DEPTH + 1);
  localparam int unsigned RspPtrW = (L1_RSP_DEPTH > 1) ? $clog2(L1_RSP_DEPTH) : 1;

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [CreditW-1:0] credit_t;
  typedef logic [RspPtrW-1:0] rsp_ptr_t;

  localparam rsp_ptr_t RspLastSlot = rsp_ptr_t'(L1_RSP_DEPTH - 1);

  // Entry, control part in flops
  typedef struct packed {
    kd_xrsp_kind_e kind;
    kd_l1_tag_t    tag;
    logic          err;
  } l1_rsp_t;

  // Entry, payload part in RAM
  typedef struct packed {
    slice_id_t  src;
    line_data_t data;
  } l1_payload_t;

  // Entry, decoded for the drain
  typedef struct packed {
    logic fill;
    logic direct;
    logic err;
  } l1_class_t;

  function automatic l1_class_t rsp_class_of(kd_xrsp_kind_e kind, logic fill, logic err);
    l1_class_t result;
    result.fill   = (kind != XRSP_FENCE) && fill;
    result.direct = (kind != XRSP_FENCE) && !fill;
    result.err    = err;
    return result;
  endfunction

  // --------------------------------------------------------------------------
  // Declarations
  // --------------------------------------------------------------------------

  // Buffer
  logic                         buf_valid;
  logic                         buf_pop;
  l1_rsp_t                      buf_in;
  l1_rsp_t                      buf_head;
  logic                         buf_in_ready;
  logic         [RspCountW-1:0] buf_count;
  logic                         buf_push;
  rsp_ptr_t                     buf_write_ptr_q;
  rsp_ptr_t                     buf_read_ptr_q;
  rsp_ptr_t                     payload_raddr;
  l1_payload_t                  payload_in;
  l1_payload_t                  payload_rdata;
  l1_payload_t                  payload_written_q;
  logic                         payload_bypass_q;
  l1_payload_t                  head_payload;
  credit_t                      credit_owed_q;
  logic                         credit_q;

  // Head decode
  kd_l1_tag_t                   head_tag;
  l1_class_t                    class_q           [L1_RSP_DEPTH];
  l1_class_t                    head_class_d;
  l1_class_t                    head_class_q;
  logic                         head_fence;
  logic                         head_fill;
  logic                         head_direct;

  // Target delivery
  logic                         drain_active_q;
  count_t                       drain_count_q;
  slot_t                        drain_slot_q;
  req_id_t                      drain_ids_q       [  L1_TARGETS];
  logic                         drain_last;
  logic                         drain_rsp_valid;
  kd_core_rsp_t                 drain_rsp;
  logic                         drain_take;
  logic                         drain_done;

  // --------------------------------------------------------------------------
  // Buffer and credits
  // --------------------------------------------------------------------------

  always_comb begin
    buf_in.kind     = xrsp_i.kind;
    buf_in.tag      = kd_l1_tag_t'(xrsp_i.tag);
    buf_in.err      = xrsp_i.err;
    payload_in.src  = xrsp_i.src;
    payload_in.data = xrsp_i.data;
  end

  kd_fifo #(
    .T    (l1_rsp_t),
    .DEPTH(L1_RSP_DEPTH)
  ) u_rsp_buffer (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (xrsp_valid_i),
    .in_ready_o (buf_in_ready),
    .in_data_i  (buf_in),
    .out_valid_o(buf_valid),
    .out_ready_i(buf_pop),
    .out_data_o (buf_head),
    .count_o    (buf_count)
  );

  assign buf_push = xrsp_valid_i && buf_in_ready;

  // Payload pointers, in step with the control FIFO
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_write_ptr_q <= '0;
      buf_read_ptr_q  <= '0;
    end else begin
      if (buf_push) begin
        buf_write_ptr_q <= (buf_write_ptr_q == RspLastSlot) ? '0 : buf_write_ptr_q + 1'b1;
      end
      if (buf_pop) begin
        buf_read_ptr_q <= payload_raddr;
      end
    end
  end

  // The payload RAM reads the next head every cycle, so the head payload is
  // on its output whenever the head is valid. An entry written into the slot
  // being read is taken from the input register instead, because the RAM
  // output is undefined for that read.
  always_comb begin
    payload_raddr = buf_read_ptr_q;
    if (buf_pop) begin
      payload_raddr = (buf_read_ptr_q == RspLastSlot) ? '0 : buf_read_ptr_q + 1'b1;
    end
  end

  kd_ram_1r1w #(
    .WIDTH($bits(l1_payload_t)),
    .DEPTH(L1_RSP_DEPTH)
  ) u_payload (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .re_i   (1'b1),
    .raddr_i(payload_raddr),
    .rdata_o(payload_rdata),
    .we_i   (buf_push),
    .waddr_i(buf_write_ptr_q),
    .wdata_i(payload_in)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      payload_bypass_q <= 1'b0;
    end else begin
      payload_bypass_q <= buf_push && (buf_write_ptr_q == payload_raddr);
    end
  end

  always_ff @(posedge clk_i) begin
    payload_written_q <= payload_in;
  end

  assign head_payload = payload_bypass_q ? payload_written_q : payload_rdata;

  // Credits start owed so that the crossbar learns the buffer depth one pulse
  // per cycle after reset, and every freed entry adds one more.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_owed_q <= credit_t'(L1_RSP_DEPTH);
      credit_q      <= 1'b0;
    end else begin
      credit_owed_q <= credit_owed_q + credit_t'(buf_pop) - credit_t'(credit_owed_q != '0);
      credit_q      <= (credit_owed_q != '0);
    end
  end

  assign xrsp_credit_o = credit_q;

  // --------------------------------------------------------------------------
  // Head decode
  // --------------------------------------------------------------------------

  // The class and error bit of every entry are kept beside the buffer, and
  // those of the next head are registered, so that the outputs to kd_scope
  // do not wait for the buffer's read mux.
  always_ff @(posedge clk_i) begin
    if (buf_push) begin
      class_q[buf_write_ptr_q] <= rsp_class_of(buf_in.kind, buf_in.tag.fill, buf_in.err);
    end
  end

  always_comb begin
    head_class_d = '0;
    if (buf_count != RspCountW'(buf_pop)) begin
      head_class_d = class_q[payload_raddr];
    end else if (buf_push) begin
      head_class_d = rsp_class_of(buf_in.kind, buf_in.tag.fill, buf_in.err);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_class_q <= '0;
    end else begin
      head_class_q <= head_class_d;
    end
  end

  assign head_tag     = buf_head.tag;
  assign head_fill    = head_class_q.fill;
  assign head_direct  = head_class_q.direct;
  assign head_fence   = buf_valid && !head_fill && !head_direct;
  assign ack_valid_o  = head_fence;
  assign ack_err_o    = head_class_q.err;

  // A fill waits at the head until kd_l1d has read its tag row and starts it
  assign fill_valid_o = head_fill && !drain_active_q;
  assign fill_epoch_o = head_tag.epoch;
  assign fill_mshr_o  = head_tag.mshr;
  assign fill_err_o   = head_class_q.err;
  assign fill_data_o  = head_payload.data;

  // --------------------------------------------------------------------------
  // Target delivery
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_active_q <= 1'b0;
      drain_count_q  <= '0;
      drain_slot_q   <= '0;
    end else if (fill_start_i) begin
      drain_active_q <= 1'b1;
      drain_count_q  <= fill_count_i;
      drain_slot_q   <= '0;
    end else if (drain_active_q && drain_take) begin
      drain_active_q <= !drain_last;
      drain_slot_q   <= drain_slot_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_start_i) begin
      drain_ids_q <= fill_ids_i;
    end
  end

  assign drain_last = (count_t'(drain_slot_q) + 1'b1 == drain_count_q);

  always_comb begin
    drain_rsp       = '0;
    drain_rsp.err   = head_class_q.err;
    drain_rsp.data  = head_payload.data;
    drain_rsp_valid = 1'b0;
    if (drain_active_q) begin
      drain_rsp_valid = 1'b1;
      drain_rsp.kind  = RSP_LOAD;
      drain_rsp.id    = drain_ids_q[drain_slot_q];
    end else if (head_direct) begin
      drain_rsp_valid = 1'b1;
      drain_rsp.kind  = head_tag.kind;
      drain_rsp.id    = head_tag.id;
      if (head_tag.kind == RSP_STORE) begin
        drain_rsp.data = '0;
      end
    end
  end

  assign drain_take  = drain_rsp_valid && rsp_ready_i;
  assign drain_done  = head_direct || (drain_active_q && drain_last);
  assign buf_pop     = head_fence || (drain_take && drain_done);

  assign rsp_valid_o = drain_rsp_valid;
  assign rsp_o       = drain_rsp;
  assign rsp_slice_o = head_payload.src;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  // Handshakes and credits
  `KD_ASSERT(RspNoOverflow_A, xrsp_valid_i |-> buf_in_ready)
  `KD_ASSERT(RspForThisCore_A, xrsp_valid_i |-> xrsp_i.dst == core_id_t'(CORE_ID))
  `KD_ASSERT(RspHeld_A, rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(rsp_o))
  `KD_ASSERT(FillStartAtHead_A, fill_start_i |-> fill_valid_o)
  `KD_ASSERT(CreditsConserved_A,
             32'(credit_owed_q) + 32'(credit_q) + 32'(buf_count) <= L1_RSP_DEPTH)

  // Drain
  `KD_ASSERT(FillIsData_A, buf_valid && head_tag.fill && !head_fence |-> buf_head.kind == XRSP_DATA)
  `KD_ASSERT(DrainTargetsInRange_A,
             drain_active_q |-> drain_count_q != '0 && count_t'(drain_slot_q) < drain_count_q)

`ifndef SYNTHESIS
  // Payloads as written, to check the RAM read and its bypass
  l1_payload_t shadow_payload_q[L1_RSP_DEPTH];

  always_ff @(posedge clk_i) begin
    if (buf_push) begin
      shadow_payload_q[buf_write_ptr_q] <= payload_in;
    end
  end

  `KD_ASSERT(HeadPayloadCurrent_A, buf_valid |-> head_payload == shadow_payload_q[buf_read_ptr_q])
`endif

  // Buffer pointers and classes against the control FIFO, also used by the
  // fill proof as induction strengthening
  `KD_PROVE(RspReadPointerAgrees_A, buf_read_ptr_q == u_rsp_buffer.read_ptr_q)
  `KD_PROVE(RspWritePointerAgrees_A, buf_write_ptr_q == u_rsp_buffer.write_ptr_q)

  l1_class_t buf_head_class;

  assign buf_head_class = buf_valid ? rsp_class_of(
      buf_head.kind, buf_head.tag.fill, buf_head.err
  ) : '0;

  `KD_PROVE(HeadClassCurrent_A, head_class_q == buf_head_class)

  for (genvar i = 0; i < L1_RSP_DEPTH; i++) begin : g_class_checks
    `KD_PROVE(ClassCurrent_A,
              (32'(rsp_ptr_t'(rsp_ptr_t'(i) - buf_read_ptr_q)) >= 32'(buf_count)) ||
              (class_q[i] == rsp_class_of(
              u_rsp_buffer.storage_q[i].kind,
              u_rsp_buffer.storage_q[i].tag.fill,
              u_rsp_buffer.storage_q[i].err
              )))
  end

`ifndef SYNTHESIS
  `KD_ASSERT(PayloadPointersAgree_A,
             rsp_ptr_t'(buf_write_ptr_q - buf_read_ptr_q) == rsp_ptr_t'(buf_count))
`endif

endmodule

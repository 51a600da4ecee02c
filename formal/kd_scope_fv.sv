// ============================================================================
// kd_scope_fv.sv
// Fence sequencer completion bound after its last response
// ============================================================================

`include "kd_assert.svh"

module kd_scope_fv
  import kd_pkg::*;
#(
  // Cycles a fence may wait once the last response it needs has arrived
  parameter int unsigned BOUND = 2
) (
  input logic clk_i,
  input logic rst_ni,

  // Free stimulus
  input logic         enable_i,
  input logic         inval_all_i,
  input logic         core_req_valid_i,
  input kd_core_req_t core_req_i,
  input logic         l1_req_ready_i,
  input logic         inval_ready_i,
  input logic         msg_ready_i,
  input logic         ack_valid_i,
  input logic         ack_err_i,
  input logic         fence_rsp_ready_i,
  input logic         rsp_valid_i,
  input kd_rsp_kind_e rsp_kind_i,
  input slice_id_t    rsp_slice_i
);

  localparam int unsigned CountW = $clog2(SCOPE_CNT_MAX + 1);
  localparam int unsigned AckW = $clog2(2 * SLICES + 1);
  localparam int unsigned WaitW = $clog2(BOUND + 2);
  localparam int unsigned CoreId = 0;

  typedef logic [CountW-1:0] count_t;
  typedef logic [AckW-1:0] ack_count_t;
  typedef logic [WaitW-1:0] wait_t;

  logic                core_req_ready;
  logic                l1_req_valid;
  kd_core_req_t        l1_req;
  logic                inval_valid;
  logic                msg_valid;
  kd_xreq_t            msg;
  logic                fence_rsp_valid;
  req_id_t             fence_rsp_id;
  logic                fence_rsp_err;
  logic                rel_done;
  logic         [31:0] rel_cycles;

  // --------------------------------------------------------------------------
  // Unit under proof
  // --------------------------------------------------------------------------

  kd_scope #(
    .CORE_ID(CoreId)
  ) u_scope (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .enable_i         (enable_i),
    .inval_all_i      (inval_all_i),
    .core_req_valid_i (core_req_valid_i),
    .core_req_ready_o (core_req_ready),
    .core_req_i       (core_req_i),
    .l1_req_valid_o   (l1_req_valid),
    .l1_req_ready_i   (l1_req_ready_i),
    .l1_req_o         (l1_req),
    .inval_valid_o    (inval_valid),
    .inval_ready_i    (inval_ready_i),
    .msg_valid_o      (msg_valid),
    .msg_ready_i      (msg_ready_i),
    .msg_o            (msg),
    .ack_valid_i      (ack_valid_i),
    .ack_err_i        (ack_err_i),
    .fence_rsp_valid_o(fence_rsp_valid),
    .fence_rsp_ready_i(fence_rsp_ready_i),
    .fence_rsp_id_o   (fence_rsp_id),
    .fence_rsp_err_o  (fence_rsp_err),
    .rsp_valid_i      (rsp_valid_i),
    .rsp_kind_i       (rsp_kind_i),
    .rsp_slice_i      (rsp_slice_i),
    .rel_done_o       (rel_done),
    .rel_cycles_o     (rel_cycles)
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
  // L1 side
  // --------------------------------------------------------------------------

  // Accesses are counted as the L1 takes them, and a response names an
  // access still open. Each message sent gets one acknowledgement.
  logic       l1_accept;
  logic       req_read;
  logic       req_write;
  slice_id_t  req_slice;
  logic       rsp_read;
  logic       rsp_write;
  count_t     open_reads_q;
  count_t     open_writes_q[SLICES];
  ack_count_t msgs_open_q;
  logic       all_closed;

  assign l1_accept = l1_req_valid && l1_req_ready_i;
  assign req_read  = (l1_req.op == OP_LOAD) || (l1_req.op == OP_ATOMIC);
  assign req_write = (l1_req.op == OP_STORE) || (l1_req.op == OP_ATOMIC);
  assign req_slice = slice_of(l1_req.addr);
  assign rsp_read  = rsp_valid_i && ((rsp_kind_i == RSP_LOAD) || (rsp_kind_i == RSP_ATOMIC));
  assign rsp_write = rsp_valid_i && ((rsp_kind_i == RSP_STORE) || (rsp_kind_i == RSP_ATOMIC));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_reads_q <= '0;
      for (int unsigned s = 0; s < SLICES; s++) begin
        open_writes_q[s] <= '0;
      end
      msgs_open_q <= '0;
    end else begin
      open_reads_q <= open_reads_q + count_t'(l1_accept && req_read) - count_t'(rsp_read);
      for (int unsigned s = 0; s < SLICES; s++) begin
        open_writes_q[s] <= open_writes_q[s]
                          + count_t'(l1_accept && req_write && (req_slice == slice_id_t'(s)))
                          - count_t'(rsp_write && (rsp_slice_i == slice_id_t'(s)));
      end
      msgs_open_q <= msgs_open_q + ack_count_t'(msg_valid && msg_ready_i)
                   - ack_count_t'(ack_valid_i);
    end
  end

  always_comb begin
    all_closed = (open_reads_q == '0) && (msgs_open_q == '0);
    for (int unsigned s = 0; s < SLICES; s++) begin
      all_closed &= (open_writes_q[s] == '0);
    end
  end

  `KD_PROVE_ASSUME(RspKind_M, !rsp_valid_i || (rsp_kind_i != RSP_FENCE))
  `KD_PROVE_ASSUME(RspReadOpen_M, !rsp_read || (open_reads_q != '0))
  `KD_PROVE_ASSUME(RspWriteOpen_M, !rsp_write || (open_writes_q[rsp_slice_i] != '0))
  `KD_PROVE_ASSUME(AckOpen_M, !ack_valid_i || (msgs_open_q != '0))

  // With nothing left to deliver, the L1 takes a flash clear and the fence
  // response at once, as it has no lookup or response in flight then.
  `KD_PROVE_ASSUME(InvalIdle_M, !all_closed || inval_ready_i)
  `KD_PROVE_ASSUME(FenceRspIdle_M, !all_closed || fence_rsp_ready_i)

  // --------------------------------------------------------------------------
  // Fence progress
  // --------------------------------------------------------------------------

  logic       fence_accept;
  logic       fence_done;
  logic       fence_open_q;
  logic       fence_sys;
  logic       fence_rel;
  logic       fence_acq;
  ack_count_t acks_needed_q;
  ack_count_t acks_seen_q;
  wait_t      wait_q;
  logic       fence_ready;

  assign fence_accept = core_req_valid_i && core_req_ready && (core_req_i.op == OP_FENCE);
  assign fence_done   = fence_rsp_valid && fence_rsp_ready_i;
  assign fence_sys    = (core_req_i.scope == SCOPE_SYS);
  assign fence_rel    = (core_req_i.fence == FENCE_REL) || (core_req_i.fence == FENCE_ACQREL);
  assign fence_acq    = (core_req_i.fence == FENCE_ACQ) || (core_req_i.fence == FENCE_ACQREL);
  assign fence_ready  = fence_open_q && all_closed && (acks_seen_q == acks_needed_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_open_q  <= 1'b0;
      acks_needed_q <= '0;
      acks_seen_q   <= '0;
      wait_q        <= '0;
    end else begin
      if (fence_accept) begin
        fence_open_q  <= 1'b1;
        acks_seen_q   <= '0;
        acks_needed_q <= '0;
        if (fence_sys && fence_rel) begin
          acks_needed_q <= ack_count_t'(SLICES);
        end
        if (fence_sys && fence_acq) begin
          acks_needed_q <= ack_count_t'(SLICES) + ack_count_t'(fence_rel ? SLICES : 0);
        end
      end else if (fence_done) begin
        fence_open_q <= 1'b0;
      end

      if (fence_open_q && ack_valid_i) begin
        acks_seen_q <= acks_seen_q + 1'b1;
      end

      if (fence_ready && !fence_done) begin
        wait_q <= (wait_q == wait_t'(BOUND + 1)) ? wait_q : wait_q + 1'b1;
      end else begin
        wait_q <= '0;
      end
    end
  end

  `KD_PROVE(FenceBound_A, 32'(wait_q) <= BOUND)

endmodule

// ============================================================================
// kd_scope.sv
// Per-core fence sequencer and outstanding access counters
// ============================================================================

`include "kd_assert.svh"

module kd_scope
  import kd_pkg::*;
#(
  parameter int unsigned CORE_ID = 0
) (
  input logic clk_i,
  input logic rst_ni,
  input logic enable_i,
  input logic inval_all_i,

  // Core request port
  input  logic         core_req_valid_i,
  output logic         core_req_ready_o,
  input  kd_core_req_t core_req_i,

  // Loads, stores and atomics to kd_l1d
  output logic         l1_req_valid_o,
  input  logic         l1_req_ready_i,
  output kd_core_req_t l1_req_o,

  // Flash clear and epoch advance
  output logic inval_valid_o,
  input  logic inval_ready_i,

  // System fence messages and their acknowledgements
  output logic     msg_valid_o,
  input  logic     msg_ready_i,
  output kd_xreq_t msg_o,
  input  logic     ack_valid_i,
  input  logic     ack_err_i,

  // Fence completion
  output logic    fence_rsp_valid_o,
  input  logic    fence_rsp_ready_i,
  output req_id_t fence_rsp_id_o,
  output logic    fence_rsp_err_o,

  // Completed accesses, from the core response port
  input logic         rsp_valid_i,
  input kd_rsp_kind_e rsp_kind_i,
  input slice_id_t    rsp_slice_i,

  // System release latency
  output logic        rel_done_o,
  output logic [31:0] rel_cycles_o
);

  // --------------------------------------------------------------------------
  // Local types
  // --------------------------------------------------------------------------

  localparam int unsigned CountWidth = $clog2(SCOPE_CNT_MAX + 1);
  localparam int unsigned SliceCountWidth = $clog2(SLICES + 1);

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [SliceCountWidth-1:0] slice_count_t;

  localparam count_t MaxCount = count_t'(SCOPE_CNT_MAX);
  localparam slice_count_t AllSlices = slice_count_t'(SLICES);
  localparam logic [31:0] MaxCycles = '1;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_DRAIN,
    ST_REL_MSG,
    ST_INVAL,
    ST_ACQ_MSG,
    ST_RESPOND
  } state_e;

  // --------------------------------------------------------------------------
  // Declarations
  // --------------------------------------------------------------------------

  state_e              state_q;
  state_e              state_d;
  req_id_t             fence_id_q;
  logic                fence_rel_q;
  logic                fence_acq_q;
  logic                fence_sys_q;
  logic                fence_err_q;
  slice_count_t        sent_q;
  slice_count_t        acked_q;
  logic                inval_pending_q;
  logic                rel_timing_q;
  logic         [31:0] rel_count_q;
  logic                rel_done_q;
  logic         [31:0] rel_cycles_q;

  count_t              reads_q;
  count_t              writes_q        [SLICES];
  logic                writes_idle;

  logic                is_fence;
  logic                is_read;
  logic                is_write;
  slice_id_t           req_slice;
  logic                read_full;
  logic                write_full;
  logic                counter_full;
  logic                open_for_core;
  logic                fence_accept;
  logic                l1_accept;
  logic                fence_bad;
  logic                rsp_read;
  logic                rsp_write;
  logic                drained;
  logic                msg_phase;
  logic                msg_phase_done;
  logic                inval_fire;
  logic                fence_done;

  // --------------------------------------------------------------------------
  // Request decode and hold-off
  // --------------------------------------------------------------------------

  assign is_fence         = (core_req_i.op == OP_FENCE);
  assign is_read          = (core_req_i.op == OP_LOAD) || (core_req_i.op == OP_ATOMIC);
  assign is_write         = (core_req_i.op == OP_STORE) || (core_req_i.op == OP_ATOMIC);
  assign req_slice        = slice_of(core_req_i.addr);
  assign read_full        = (reads_q == MaxCount);
  assign counter_full     = read_full || write_full;
  // Ready must not see the request, so a counter at its limit holds every op
  assign open_for_core    = enable_i && (state_q == ST_IDLE) && !counter_full;

  assign l1_req_valid_o   = core_req_valid_i && open_for_core && !is_fence;
  assign l1_req_o         = core_req_i;
  assign core_req_ready_o = open_for_core && l1_req_ready_i;
  assign l1_accept        = l1_req_valid_o && l1_req_ready_i;
  assign fence_accept     = core_req_valid_i && core_req_ready_o && is_fence;

  // --------------------------------------------------------------------------
  // Outstanding counters
  // --------------------------------------------------------------------------

  // Every load counts, hits included, so an acquire also waits for hit data
  // still in the L1 pipeline.
  assign rsp_read         = rsp_valid_i && (rsp_kind_i inside {RSP_LOAD, RSP_ATOMIC});
  assign rsp_write        = rsp_valid_i && (rsp_kind_i inside {RSP_STORE, RSP_ATOMIC});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_q  <= '0;
      writes_q <= '{default: '0};
    end else begin
      reads_q <= reads_q + count_t'(l1_accept && is_read) - count_t'(rsp_read);
      for (int unsigned s = 0; s < SLICES; s++) begin
        writes_q[s] <= writes_q[s]
                     + count_t'(l1_accept && is_write && (req_slice == slice_id_t'(s)))
                     - count_t'(rsp_write && (rsp_slice_i == slice_id_t'(s)));
      end
    end
  end

  always_comb begin
    writes_idle = 1'b1;
    write_full  = 1'b0;
    for (int unsigned s = 0; s < SLICES; s++) begin
      writes_idle &= (writes_q[s] == '0);
      write_full |= (writes_q[s] == MaxCount);
    end
  end

  // --------------------------------------------------------------------------
  // Fence sequencing
  // --------------------------------------------------------------------------

  // Reserved fence kinds and scopes complete at once with err set
  assign fence_bad      = (core_req_i.fence == FENCE_RSVD) || (core_req_i.scope == SCOPE_RSVD);

  assign drained        = (reads_q == '0) && (!fence_rel_q || writes_idle);
  assign msg_phase_done = (sent_q == AllSlices) && (acked_q == AllSlices);
  assign inval_fire     = inval_valid_o && inval_ready_i;
  assign fence_done     = fence_rsp_valid_o && fence_rsp_ready_i;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      ST_IDLE: begin
        if (fence_accept) begin
          if (fence_bad || (core_req_i.scope == SCOPE_WG)) begin
            state_d = ST_RESPOND;
          end else begin
            state_d = ST_DRAIN;
          end
        end
      end
      ST_DRAIN: begin
        if (drained) begin
          if (fence_rel_q && fence_sys_q) begin
            state_d = ST_REL_MSG;
          end else if (fence_acq_q) begin
            state_d = ST_INVAL;
          end else begin
            state_d = ST_RESPOND;
          end
        end
      end
      ST_REL_MSG: begin
        if (msg_phase_done) begin
          state_d = fence_acq_q ? ST_INVAL : ST_RESPOND;
        end
      end
      ST_INVAL: begin
        if (inval_fire) begin
          state_d = fence_sys_q ? ST_ACQ_MSG : ST_RESPOND;
        end
      end
      ST_ACQ_MSG: begin
        if (msg_phase_done) begin
          state_d = ST_RESPOND;
        end
      end
      ST_RESPOND: begin
        if (fence_done) begin
          state_d = ST_IDLE;
        end
      end
      default: begin
        state_d = ST_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= ST_IDLE;
      fence_id_q  <= '0;
      fence_rel_q <= 1'b0;
      fence_acq_q <= 1'b0;
      fence_sys_q <= 1'b0;
      fence_err_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if (fence_accept) begin
        fence_id_q  <= core_req_i.id;
        fence_rel_q <= (core_req_i.fence == FENCE_REL) || (core_req_i.fence == FENCE_ACQREL);
        fence_acq_q <= (core_req_i.fence == FENCE_ACQ) || (core_req_i.fence == FENCE_ACQREL);
        fence_sys_q <= (core_req_i.scope == SCOPE_SYS);
        fence_err_q <= fence_bad;
      end else if (ack_valid_i && ack_err_i) begin
        fence_err_q <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Slice messages
  // --------------------------------------------------------------------------

  // One message per slice, addressed by the slice number in the low line
  // address bits rather than by the hash.
  always_comb begin
    msg_o       = '0;
    msg_o.op    = (state_q == ST_ACQ_MSG) ? XOP_SYS_ACQ : XOP_SYS_REL;
    msg_o.scope = SCOPE_SYS;
    msg_o.src   = core_id_t'(CORE_ID);
    msg_o.addr  = line_addr_t'(sent_q);
  end

  assign msg_phase   = (state_q == ST_REL_MSG) || (state_q == ST_ACQ_MSG);
  assign msg_valid_o = msg_phase && (sent_q != AllSlices);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q  <= '0;
      acked_q <= '0;
    end else if (state_q != state_d) begin
      sent_q  <= '0;
      acked_q <= '0;
    end else begin
      if (msg_valid_o && msg_ready_i) begin
        sent_q <= sent_q + 1'b1;
      end
      if (ack_valid_i) begin
        acked_q <= acked_q + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Flash clear requests
  // --------------------------------------------------------------------------

  // An invalidate-all command and an acquire fence share the one request to
  // the L1, and a single flash clear serves both.
  assign inval_valid_o = inval_pending_q || (state_q == ST_INVAL);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inval_pending_q <= 1'b0;
    end else begin
      inval_pending_q <= inval_all_i || (inval_pending_q && !inval_fire);
    end
  end

  // --------------------------------------------------------------------------
  // Fence response
  // --------------------------------------------------------------------------

  assign fence_rsp_valid_o = (state_q == ST_RESPOND);
  assign fence_rsp_id_o    = fence_id_q;
  assign fence_rsp_err_o   = fence_err_q;

  // --------------------------------------------------------------------------
  // Release latency
  // --------------------------------------------------------------------------

  // Counted from the cycle of acceptance to the cycle the completion appears
  // on the core response port, one cycle after the L1 takes it, so the count
  // starts at 2. It saturates at the counter width.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_timing_q <= 1'b0;
      rel_count_q  <= '0;
      rel_done_q   <= 1'b0;
      rel_cycles_q <= '0;
    end else begin
      rel_done_q <= 1'b0;
      if (fence_accept) begin
        rel_timing_q <= !fence_bad && (core_req_i.scope == SCOPE_SYS)
                     && ((core_req_i.fence == FENCE_REL) || (core_req_i.fence == FENCE_ACQREL));
        rel_count_q <= 32'd2;
      end else if (fence_done) begin
        rel_timing_q <= 1'b0;
        rel_done_q   <= rel_timing_q;
        rel_cycles_q <= rel_count_q;
      end else if (rel_count_q != MaxCycles) begin
        rel_count_q <= rel_count_q + 1'b1;
      end
    end
  end

  assign rel_done_o   = rel_done_q;
  assign rel_cycles_o = rel_cycles_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  logic fence_rsp_wait;

  assign fence_rsp_wait = fence_rsp_valid_o && !fence_rsp_ready_i;

  // Handshakes
  `KD_ASSERT(L1ReqHeld_A, l1_req_valid_o && !l1_req_ready_i |=> l1_req_valid_o && $stable(l1_req_o))
  `KD_ASSERT(InvalHeld_A, inval_valid_o && !inval_ready_i |=> inval_valid_o)
  `KD_ASSERT(MsgHeld_A, msg_valid_o && !msg_ready_i |=> msg_valid_o && $stable(msg_o))
  `KD_ASSERT(FenceRspHeld_A, fence_rsp_wait |=> fence_rsp_valid_o)
  `KD_ASSERT(FenceRspStable_A, fence_rsp_wait |=> $stable({fence_rsp_id_o, fence_rsp_err_o}))
  `KD_ASSERT(NoReadyDisabled_A, !enable_i |-> !core_req_ready_o)
  `KD_ASSERT(FenceHoldsCore_A, state_q != ST_IDLE |-> !core_req_ready_o)

  // Counters
  `KD_ASSERT(ReadsNoUnderflow_A, rsp_read |-> reads_q != '0 || (l1_accept && is_read))
  `KD_ASSERT(ReadsNoOverflow_A, l1_accept && is_read |-> reads_q != MaxCount)
  `KD_ASSERT(AcksExpected_A, ack_valid_i |-> msg_phase && acked_q != AllSlices)
  `KD_ASSERT(FenceRspAlone_A, rsp_valid_i && rsp_kind_i == RSP_FENCE |-> state_q == ST_IDLE)

  for (genvar s = 0; s < SLICES; s++) begin : g_slice_checks
    `KD_ASSERT(WritesNoUnderflow_A,
               rsp_write && rsp_slice_i == slice_id_t'(s)
               |-> writes_q[s] != '0 || (l1_accept && is_write && req_slice == slice_id_t'(s)))
    `KD_ASSERT(WritesNoOverflow_A,
               l1_accept && is_write && req_slice == slice_id_t'(s) |-> writes_q[s] != MaxCount)
  end

endmodule

// ============================================================================
// kd_xbar_fv.sv
// Request crossbar order proof with two tracked requests
// ============================================================================

`include "kd_assert.svh"

module kd_xbar_fv
  import kd_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Tracked pair, held constant
  input core_id_t  req_source_i,
  input slice_id_t req_dest_i,

  // Free stimulus
  input logic     req_valid_i     [ CORES],
  input kd_xreq_t req_i           [ CORES],
  input logic     slv_req_credit_i[SLICES]
);

  // The two low tag bits mark the tracked messages
  typedef enum logic [1:0] {
    MARK_NONE   = 2'd0,
    MARK_FIRST  = 2'd1,
    MARK_SECOND = 2'd2,
    MARK_RSVD   = 2'd3
  } mark_e;

  localparam int unsigned ReqCreditW = $clog2(INGRESS_DEPTH + 1);

  kd_xreq_t req          [ CORES];
  logic     req_ready    [ CORES];
  logic     slv_valid    [SLICES];
  kd_xreq_t slv_req      [SLICES];
  logic     slv_rsp_valid[SLICES];
  logic     slv_rsp_ready[SLICES];
  kd_xrsp_t slv_rsp      [SLICES];
  logic     rsp_valid    [ CORES];
  kd_xrsp_t rsp          [ CORES];
  logic     rsp_credit   [ CORES];

  // The response network is idle here, since only request order is claimed
  for (genvar slice = 0; slice < SLICES; slice++) begin : g_rsp_idle
    assign slv_rsp_valid[slice] = 1'b0;
    assign slv_rsp[slice]       = '0;
  end

  for (genvar core = 0; core < CORES; core++) begin : g_credit_idle
    assign rsp_credit[core] = 1'b0;
  end

  // --------------------------------------------------------------------------
  // Unit under proof
  // --------------------------------------------------------------------------

  kd_xbar u_xbar (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .req_valid_i     (req_valid_i),
    .req_ready_o     (req_ready),
    .req_i           (req),
    .slv_req_valid_o (slv_valid),
    .slv_req_o       (slv_req),
    .slv_req_credit_i(slv_req_credit_i),
    .slv_rsp_valid_i (slv_rsp_valid),
    .slv_rsp_ready_o (slv_rsp_ready),
    .slv_rsp_i       (slv_rsp),
    .rsp_valid_o     (rsp_valid),
    .rsp_o           (rsp),
    .rsp_credit_i    (rsp_credit)
  );

  // --------------------------------------------------------------------------
  // Reset and constant choices
  // --------------------------------------------------------------------------

  logic      first_cycle_q = 1'b1;
  core_id_t  req_source_q;
  slice_id_t req_dest_q;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
    req_source_q  <= req_source_i;
    req_dest_q    <= req_dest_i;
  end

  // Reset is low in the first cycle only
  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
      assume (req_source_i == req_source_q);
      assume (req_dest_i == req_dest_q);
    end
  end

  // --------------------------------------------------------------------------
  // Request side stimulus
  // --------------------------------------------------------------------------

  logic                       req_accept        [ CORES];
  mark_e                      req_mark          [ CORES];
  logic                       req_first_sent;
  logic                       req_second_sent;
  logic                       req_first_sent_q;
  logic                       req_second_sent_q;
  logic                       req_track_in      [ CORES];
  slice_id_t                  req_slice         [ CORES];
  logic      [ReqCreditW-1:0] req_owed_q        [SLICES];

  // Only the op, the address and the two mark bits reach the routing and
  // the checks. The rest of the payload is tied off so that it drops out.
  for (genvar core = 0; core < CORES; core++) begin : g_req_in
    always_comb begin
      req[core]      = '0;
      req[core].op   = req_i[core].op;
      req[core].src  = core_id_t'(core);
      req[core].addr = req_i[core].addr;
      req[core].tag  = src_tag_t'(req_i[core].tag[1:0]);
    end

    assign req_accept[core] = req_valid_i[core] && req_ready[core];
    assign req_mark[core] = mark_e'(req[core].tag[1:0]);
    assign req_slice[core] = xreq_slice(req[core]);
    assign req_track_in[core] = (core_id_t'(core) == req_source_q)
        && (req_slice[core] == req_dest_q);

    `KD_PROVE_ASSUME(ReqMarkTracked_M,
                     !req_valid_i[core] || (req_mark[core] == MARK_NONE) || req_track_in[core])
    `KD_PROVE_ASSUME(ReqMarkLegal_M, req_mark[core] != MARK_RSVD)
    `KD_PROVE_ASSUME(ReqFirstOnce_M,
                     !req_valid_i[core] || (req_mark[core] != MARK_FIRST) || !req_first_sent_q)
    `KD_PROVE_ASSUME(ReqSecondAfterFirst_M,
                     !req_valid_i[core] || (req_mark[core] != MARK_SECOND)
                     || (req_first_sent_q && !req_second_sent_q))
  end

  always_comb begin
    req_first_sent  = req_first_sent_q;
    req_second_sent = req_second_sent_q;
    for (int unsigned core = 0; core < CORES; core++) begin
      if (req_accept[core] && (req_mark[core] == MARK_FIRST)) begin
        req_first_sent = 1'b1;
      end
      if (req_accept[core] && (req_mark[core] == MARK_SECOND)) begin
        req_second_sent = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_first_sent_q  <= 1'b0;
      req_second_sent_q <= 1'b0;
    end else begin
      req_first_sent_q  <= req_first_sent;
      req_second_sent_q <= req_second_sent;
    end
  end

  // Ingress credits: INGRESS_DEPTH after reset, then one per request taken
  for (genvar slice = 0; slice < SLICES; slice++) begin : g_req_credit
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        req_owed_q[slice] <= ReqCreditW'(INGRESS_DEPTH);
      end else begin
        req_owed_q[slice] <= req_owed_q[slice] + ReqCreditW'(slv_valid[slice])
                           - ReqCreditW'(slv_req_credit_i[slice]);
      end
    end

    `KD_PROVE_ASSUME(ReqCreditOwed_M, !slv_req_credit_i[slice] || (req_owed_q[slice] != '0))
  end

  // --------------------------------------------------------------------------
  // Request side checks
  // --------------------------------------------------------------------------

  logic req_first_seen_q;
  logic req_second_seen_q;
  logic req_first_out     [SLICES];
  logic req_second_out    [SLICES];
  logic req_first_seen;
  logic req_second_seen;

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_req_out
    assign req_first_out[slice] = slv_valid[slice] && (slv_req[slice].src == req_source_q)
        && (mark_e'(slv_req[slice].tag[1:0]) == MARK_FIRST);
    assign req_second_out[slice] = slv_valid[slice] && (slv_req[slice].src == req_source_q)
        && (mark_e'(slv_req[slice].tag[1:0]) == MARK_SECOND);

    // Tracked requests reach their own slice only, once, and in order
    `KD_PROVE(ReqFirstRouted_A, !req_first_out[slice] || (slice_id_t'(slice) == req_dest_q))
    `KD_PROVE(ReqSecondRouted_A, !req_second_out[slice] || (slice_id_t'(slice) == req_dest_q))
    `KD_PROVE(ReqFirstSent_A, !req_first_out[slice] || req_first_sent_q)
    `KD_PROVE(ReqFirstOnce_A, !req_first_out[slice] || !req_first_seen_q)
    `KD_PROVE(ReqSecondOnce_A, !req_second_out[slice] || !req_second_seen_q)
    `KD_PROVE(ReqInOrder_A, !req_second_out[slice] || req_first_seen_q)
  end

  always_comb begin
    req_first_seen  = req_first_seen_q;
    req_second_seen = req_second_seen_q;
    for (int unsigned slice = 0; slice < SLICES; slice++) begin
      req_first_seen |= req_first_out[slice];
      req_second_seen |= req_second_out[slice];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_first_seen_q  <= 1'b0;
      req_second_seen_q <= 1'b0;
    end else begin
      req_first_seen_q  <= req_first_seen;
      req_second_seen_q <= req_second_seen;
    end
  end


`ifdef KD_FV_INDUCT
  // --------------------------------------------------------------------------
  // Inductive invariants
  // --------------------------------------------------------------------------

  // Ghost positions of the two tracked requests, tied to the buffer, the
  // grant and the output stage so that the proof closes by induction. They
  // are left out of the bounded run, which they slow down.
  localparam int unsigned Depth = XBAR_IN_DEPTH;
  localparam int unsigned SlotW = $clog2(Depth);
  localparam int unsigned RefW = $clog2(2 * Depth + 1);

  typedef logic [SlotW-1:0] slot_t;

  typedef enum logic [2:0] {
    TRACK_IDLE,
    TRACK_QUEUED,
    TRACK_GRANTED,
    TRACK_OUTPUT,
    TRACK_SEEN
  } track_e;

  // Buffer state of every input, read through the hierarchy
  logic     [ Depth-1:0] in_free      [ CORES];
  mark_e                 in_mark      [ CORES] [ Depth];
  core_id_t              in_src       [ CORES] [ Depth];
  kd_xreq_t              in_read_req  [ CORES];
  kd_xreq_t              in_slot_req  [ CORES] [ Depth];
  mark_e                 in_read_mark [ CORES];
  core_id_t              in_read_src  [ CORES];
  slot_t                 in_alloc_slot[ CORES];
  logic     [SLICES-1:0] in_pop       [ CORES];
  slot_t                 fifo_slot    [ CORES] [SLICES] [Depth];
  slot_t                 fifo_read    [ CORES] [SLICES];
  slot_t                 fifo_write   [ CORES] [SLICES];
  logic     [   SlotW:0] fifo_count   [ CORES] [SLICES];
  logic                  grant        [SLICES];
  core_id_t              grant_source [SLICES];
  logic                  out_valid    [SLICES];
  mark_e                 out_mark     [SLICES];
  core_id_t              out_src      [SLICES];

  for (genvar core = 0; core < CORES; core++) begin : g_inv_in
    assign in_free[core]       = u_xbar.u_req_switch.g_input[core].u_inbuf.free_q;
    assign in_read_req[core]   = u_xbar.u_req_switch.g_input[core].u_inbuf.u_payload.rdata_q;
    assign in_read_mark[core]  = mark_e'(in_read_req[core].tag[1:0]);
    assign in_read_src[core]   = in_read_req[core].src;
    assign in_alloc_slot[core] = u_xbar.u_req_switch.g_input[core].u_inbuf.alloc_slot;
    assign in_pop[core]        = u_xbar.u_req_switch.g_input[core].u_inbuf.pop_i;
    for (genvar slot = 0; slot < Depth; slot++) begin : g_slot
      assign in_slot_req[core][slot] =
          u_xbar.u_req_switch.g_input[core].u_inbuf.u_payload.memory_q[slot];
      assign in_mark[core][slot] = mark_e'(in_slot_req[core][slot].tag[1:0]);
      assign in_src[core][slot] = in_slot_req[core][slot].src;
    end
    for (genvar slice = 0; slice < SLICES; slice++) begin : g_fifo
      assign fifo_read[core][slice] =
          u_xbar.u_req_switch.g_input[core].u_inbuf.g_order[slice].u_order.read_ptr_q;
      assign fifo_write[core][slice] =
          u_xbar.u_req_switch.g_input[core].u_inbuf.g_order[slice].u_order.write_ptr_q;
      assign fifo_count[core][slice] =
          u_xbar.u_req_switch.g_input[core].u_inbuf.g_order[slice].u_order.count_q;
      for (genvar pos = 0; pos < Depth; pos++) begin : g_pos
        assign fifo_slot[core][slice][pos] =
            u_xbar.u_req_switch.g_input[core].u_inbuf.g_order[slice].u_order.storage_q[pos];
      end
    end
  end

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_inv_out
    assign grant[slice]        = u_xbar.u_req_switch.grant_q[slice];
    assign grant_source[slice] = core_id_t'(u_xbar.u_req_switch.source_q[slice]);
    assign out_valid[slice]    = u_xbar.u_req_switch.out_valid_q[slice];
    assign out_mark[slice]     = mark_e'(u_xbar.u_req_switch.g_stage[slice].out_data_q.tag[1:0]);
    assign out_src[slice]      = u_xbar.u_req_switch.g_stage[slice].out_data_q.src;
  end

  // Ghost tracking, index 0 for the first request and 1 for the second
  track_e track_q     [2];
  slot_t  track_slot_q[2];
  slot_t  track_pos_q [2];
  mark_e  track_mark  [2];

  assign track_mark[0] = MARK_FIRST;
  assign track_mark[1] = MARK_SECOND;

  for (genvar item = 0; item < 2; item++) begin : g_track
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        track_q[item]      <= TRACK_IDLE;
        track_slot_q[item] <= '0;
        track_pos_q[item]  <= '0;
      end else begin
        unique case (track_q[item])
          TRACK_IDLE: begin
            if (req_accept[req_source_q] && (req_mark[req_source_q] == track_mark[item])) begin
              track_q[item]      <= TRACK_QUEUED;
              track_slot_q[item] <= in_alloc_slot[req_source_q];
              track_pos_q[item]  <= fifo_write[req_source_q][req_dest_q];
            end
          end
          TRACK_QUEUED: begin
            if (in_pop[req_source_q][req_dest_q]
                && (fifo_read[req_source_q][req_dest_q] == track_pos_q[item])) begin
              track_q[item] <= TRACK_GRANTED;
            end
          end
          TRACK_GRANTED: track_q[item] <= TRACK_OUTPUT;
          TRACK_OUTPUT:  track_q[item] <= TRACK_SEEN;
          default:       track_q[item] <= track_q[item];
        endcase
      end
    end
  end

  // Whole-structure checks
  logic shapes_ok;
  logic slots_ok;
  logic marks_ok;
  logic track_ok;
  logic order_ok;

  always_comb begin
    shapes_ok = 1'b1;
    slots_ok  = 1'b1;
    for (int unsigned core = 0; core < CORES; core++) begin
      for (int unsigned slice = 0; slice < SLICES; slice++) begin
        shapes_ok &= (fifo_write[core][slice]
                      == slot_t'(fifo_read[core][slice] + fifo_count[core][slice]))
            && (32'(fifo_count[core][slice]) <= Depth);
      end

      // Every busy slot is named by exactly one queued entry and holds its
      // own source
      for (int unsigned slot = 0; slot < Depth; slot++) begin
        logic [RefW-1:0] refs;
        refs = '0;
        for (int unsigned slice = 0; slice < SLICES; slice++) begin
          for (int unsigned pos = 0; pos < Depth; pos++) begin
            if ((32'(slot_t'(slot_t'(pos) - fifo_read[core][slice])) < 32'(fifo_count[core][slice]))
                && (fifo_slot[core][slice][pos] == slot_t'(slot))) begin
              refs += 1'b1;
            end
          end
        end
        slots_ok &= (refs == RefW'(!in_free[core][slot]));
        slots_ok &= in_free[core][slot] || (in_src[core][slot] == core_id_t'(core));
      end
    end

    // The read register of a granted input holds its own request
    for (int unsigned slice = 0; slice < SLICES; slice++) begin
      if (grant[slice]) begin
        slots_ok &= (in_read_src[grant_source[slice]] == grant_source[slice]);
        for (int unsigned other = 0; other < SLICES; other++) begin
          if ((other != slice) && grant[other]) begin
            slots_ok &= (grant_source[other] != grant_source[slice]);
          end
        end
      end
    end
  end

  // Marks sit only where the ghost says
  always_comb begin
    marks_ok = 1'b1;
    for (int unsigned item = 0; item < 2; item++) begin
      for (int unsigned slot = 0; slot < Depth; slot++) begin
        if (!in_free[req_source_q][slot] && (in_mark[req_source_q][slot] == track_mark[item])) begin
          marks_ok &= (track_q[item] == TRACK_QUEUED) && (track_slot_q[item] == slot_t'(slot));
        end
      end
      for (int unsigned slice = 0; slice < SLICES; slice++) begin
        if (grant[slice] && (grant_source[slice] == req_source_q)
            && (in_read_mark[req_source_q] == track_mark[item])) begin
          marks_ok &= (track_q[item] == TRACK_GRANTED) && (slice_id_t'(slice) == req_dest_q);
        end
        if (out_valid[slice] && (out_src[slice] == req_source_q)
            && (out_mark[slice] == track_mark[item])) begin
          marks_ok &= (track_q[item] == TRACK_OUTPUT) && (slice_id_t'(slice) == req_dest_q);
        end
      end
    end
  end

  // Each tracked request is where its state says
  always_comb begin
    track_ok = 1'b1;
    for (int unsigned item = 0; item < 2; item++) begin
      unique case (track_q[item])
        TRACK_QUEUED: begin
          track_ok &= !in_free[req_source_q][track_slot_q[item]]
              && (in_mark[req_source_q][track_slot_q[item]] == track_mark[item])
              && (fifo_slot[req_source_q][req_dest_q][track_pos_q[item]] == track_slot_q[item])
              && (32'(slot_t'(track_pos_q[item] - fifo_read[req_source_q][req_dest_q]))
                  < 32'(fifo_count[req_source_q][req_dest_q]));
        end
        TRACK_GRANTED: begin
          track_ok &= grant[req_dest_q] && (grant_source[req_dest_q] == req_source_q)
              && (in_read_mark[req_source_q] == track_mark[item]);
        end
        TRACK_OUTPUT: begin
          track_ok &= out_valid[req_dest_q] && (out_src[req_dest_q] == req_source_q)
              && (out_mark[req_dest_q] == track_mark[item]);
        end
        default: begin
        end
      endcase
    end
    track_ok &= (track_q[0] <= TRACK_SEEN) && (track_q[1] <= TRACK_SEEN);
    track_ok &= ((track_q[0] != TRACK_IDLE) == req_first_sent_q)
        && ((track_q[1] != TRACK_IDLE) == req_second_sent_q)
        && ((track_q[0] == TRACK_SEEN) == req_first_seen_q)
        && ((track_q[1] == TRACK_SEEN) == req_second_seen_q);
  end

  // The first request stays ahead of the second
  always_comb begin
    order_ok = 1'b1;
    if (track_q[1] != TRACK_IDLE) begin
      order_ok &= (track_q[0] != TRACK_IDLE);
    end
    if ((track_q[1] == TRACK_QUEUED) && (track_q[0] == TRACK_QUEUED)) begin
      order_ok &= (slot_t'(track_pos_q[0] - fifo_read[req_source_q][req_dest_q])
                   < slot_t'(track_pos_q[1] - fifo_read[req_source_q][req_dest_q]));
    end
    if ((track_q[1] != TRACK_IDLE) && (track_q[1] != TRACK_QUEUED)) begin
      order_ok &= (track_q[0] > track_q[1]) || (track_q[0] == TRACK_SEEN);
    end
  end

  `KD_PROVE(BufferShape_A, shapes_ok)
  `KD_PROVE(SlotsOwned_A, slots_ok)
  `KD_PROVE(MarksPlaced_A, marks_ok)
  `KD_PROVE(TrackPlaced_A, track_ok)
  `KD_PROVE(TrackOrder_A, order_ok)
`endif

endmodule

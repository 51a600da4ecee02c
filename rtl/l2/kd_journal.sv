// ============================================================================
// kd_journal.sv
// Dirty-line journal, release drains and tag walks
// ============================================================================

`include "kd_assert.svh"

module kd_journal
  import kd_pkg::*;
  import kd_l2_pkg::*;
(
  input logic      clk_i,
  input logic      rst_ni,
  input slice_id_t slice_id_i,

  input  journal_count_t journal_limit_i,
  input  journal_count_t journal_watermark_i,
  input  logic           flush_req_i,
  input  logic           inval_req_i,
  output logic           walk_busy_o,
  output logic           mshr_clear_o,

  input logic    append_valid_i,
  input l2_set_t append_set_i,
  input l2_way_t append_way_i,

  input logic     release_valid_i,
  input core_id_t release_src_i,
  input src_tag_t release_tag_i,

  output logic                                  maint_valid_o,
  input  logic                                  maint_ready_i,
  output kd_l2_op_t                             maint_op_o,
  input  logic                                  core_waiting_i,
  input  ops_ahead_t                            ops_ahead_i,
  input  logic       [$clog2(WB_ENTRIES+1)-1:0] wb_credits_i,
  input  logic                                  wb_hold_i,
  output logic                                  wb_reserve_o,
  output logic                                  maint_urgent_o,
  input  logic                                  scan_valid_i,
  input  l2_set_t                               scan_set_i,
  input  way_vec_t                              scan_ways_i,
  input  logic                                  maint_done_i,

  input logic       wb_busy_i      [WB_ENTRIES],
  input logic       wb_done_valid_i,
  input kd_wr_rsp_t wb_done_i,

  output logic     ack_valid_o,
  input  logic     ack_ready_i,
  output kd_xrsp_t ack_o
);

  // verilog_format: off
  localparam int unsigned OfferDepth  = 3;
  localparam int unsigned ResultDepth = 4;
  localparam int unsigned WalkW       = L2_SET_W + 1;
  localparam int unsigned InflightW   = 4;
  // verilog_format: on

  typedef logic [JOURNAL_W-1:0] row_idx_t;
  typedef logic [WalkW-1:0] walk_set_t;
  typedef logic [InflightW-1:0] inflight_t;
  typedef logic [CORES-1:0] core_vec_t;
  typedef logic [WB_ENTRIES-1:0] wb_vec_t;

  typedef struct packed {
    l2_set_t set;
    l2_way_t way;
  } journal_entry_t;

  typedef struct packed {
    l2_set_t  set;
    way_vec_t ways;
  } scan_result_t;

  typedef enum logic [1:0] {
    PASS_IDLE   = 2'd0,
    PASS_OPS    = 2'd1,
    PASS_WRITES = 2'd2
  } pass_state_e;

  localparam journal_count_t Depth = journal_count_t'(JOURNAL_DEPTH);
  localparam walk_set_t WalkEnd = walk_set_t'(L2_SETS);

  function automatic kd_l2_maint_e scan_kind(kd_l2_maint_e mode);
    unique case (mode)
      MAINT_FLUSH: return MAINT_SCAN_FLUSH;
      MAINT_INVAL: return MAINT_SCAN_INVAL;
      default:     return MAINT_SCAN_SYS;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Pass state
  // --------------------------------------------------------------------------

  pass_state_e    state_q;
  logic           walk_q;
  kd_l2_maint_e   mode_q;
  logic           flush_wait_q;
  logic           inval_wait_q;
  logic           overflow_q;
  journal_count_t head_q;
  journal_count_t tail_q;
  journal_count_t drain_end_q;
  journal_count_t count;
  journal_count_t limit;
  logic           watermark_hit;
  logic           start;
  logic           start_walk;
  kd_l2_maint_e   start_mode;
  logic           settle;
  logic           finish;
  wb_vec_t        pending_q;
  wb_vec_t        done_vec;
  wb_vec_t        busy_vec;

  core_vec_t      wait_q;
  core_vec_t      serve_q;
  core_vec_t      ack_q;
  core_vec_t      err_owed_q;
  src_tag_t       tag_q         [CORES];
  core_vec_t      arrive_vec;
  logic           flush_req_q;
  logic           inval_req_q;
  logic           walk_pending;

  assign count = tail_q - head_q;
  assign limit = (journal_limit_i > Depth) ? Depth : journal_limit_i;
  assign watermark_hit = (journal_watermark_i != '0) && (count >= journal_watermark_i);

  // Commands first, because a walk also serves every waiting release
  assign start = (state_q == PASS_IDLE)
      && (inval_wait_q || flush_wait_q || wait_q != '0 || watermark_hit);
  assign start_walk = start && (inval_wait_q || flush_wait_q || overflow_q);

  always_comb begin
    if (inval_wait_q) begin
      start_mode = MAINT_INVAL;
    end else if (flush_wait_q) begin
      start_mode = MAINT_FLUSH;
    end else begin
      start_mode = MAINT_DRAIN;
    end
  end

  for (genvar entry = 0; entry < WB_ENTRIES; entry++) begin : g_busy
    assign busy_vec[entry] = wb_busy_i[entry];
  end

  assign done_vec     = wb_done_valid_i ? (wb_vec_t'(1) << wb_done_i.id) : '0;
  assign finish       = (state_q == PASS_WRITES) && ((pending_q & ~done_vec) == '0);

  // Command pulses are registered, so the current-bit clear reaches kd_epoch
  // from a flop. A walk and its clear then run as if kd_csr had sent the
  // command a cycle later.
  assign walk_pending = flush_req_q || inval_req_q || flush_wait_q || inval_wait_q;
  assign walk_busy_o  = walk_pending || (state_q != PASS_IDLE && mode_q != MAINT_DRAIN);
  assign mshr_clear_o = inval_req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= PASS_IDLE;
      walk_q       <= 1'b0;
      mode_q       <= MAINT_DRAIN;
      flush_req_q  <= 1'b0;
      inval_req_q  <= 1'b0;
      flush_wait_q <= 1'b0;
      inval_wait_q <= 1'b0;
      drain_end_q  <= '0;
      pending_q    <= '0;
    end else begin
      flush_req_q <= flush_req_i;
      inval_req_q <= inval_req_i;

      if (start) begin
        state_q     <= PASS_OPS;
        walk_q      <= start_walk;
        mode_q      <= start_mode;
        drain_end_q <= tail_q;
      end else if (settle) begin
        state_q   <= PASS_WRITES;
        pending_q <= busy_vec & ~done_vec;
      end else if (finish) begin
        state_q   <= PASS_IDLE;
        pending_q <= '0;
      end else begin
        pending_q <= pending_q & ~done_vec;
      end

      // An invalidate walk also does the work of a flush
      flush_wait_q <= (flush_wait_q && !(start && start_mode != MAINT_DRAIN)) || flush_req_q;
      inval_wait_q <= (inval_wait_q && !(start && start_mode == MAINT_INVAL)) || inval_req_q;
    end
  end

  // --------------------------------------------------------------------------
  // Journal
  // --------------------------------------------------------------------------

  logic           append_take;
  logic           append_drop;
  logic           read_go;
  logic           read_pending_q;
  journal_entry_t append_entry;
  journal_entry_t read_entry;

  // Appends in the cycle a walk starts are dropped, because the walk visits
  // every set after them
  assign append_take      = append_valid_i && !start_walk && !overflow_q && count < limit;
  assign append_drop      = append_valid_i && !start_walk && !append_take;

  assign append_entry.set = append_set_i;
  assign append_entry.way = append_way_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q         <= '0;
      tail_q         <= '0;
      overflow_q     <= 1'b0;
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= read_go;
      if (start_walk) begin
        head_q     <= '0;
        tail_q     <= '0;
        overflow_q <= 1'b0;
      end else begin
        if (append_take) begin
          tail_q <= tail_q + 1'b1;
        end
        if (append_drop) begin
          overflow_q <= 1'b1;
        end
        if (read_go) begin
          head_q <= head_q + 1'b1;
        end
      end
    end
  end

  kd_ram_1r1w #(
    .WIDTH($bits(journal_entry_t)),
    .DEPTH(JOURNAL_DEPTH)
  ) u_entries (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .re_i   (read_go),
    .raddr_i(row_idx_t'(head_q)),
    .rdata_o(read_entry),
    .we_i   (append_take),
    .waddr_i(row_idx_t'(tail_q)),
    .wdata_i(append_entry)
  );

  // --------------------------------------------------------------------------
  // Drain reads
  // --------------------------------------------------------------------------

  // A read is started only when its entry is sure of a place in the offer
  // queue a cycle later, so the RAM data is never held
  logic                                      offer_in_ready;
  logic                                      offer_valid;
  logic                                      offer_pop;
  journal_entry_t                            offer_entry;
  logic           [$clog2(OfferDepth+1)-1:0] offer_count;

  assign read_go = (state_q == PASS_OPS) && !walk_q && (head_q != drain_end_q)
      && (32'(offer_count) + 32'(read_pending_q) < OfferDepth);

  kd_fifo #(
    .T    (journal_entry_t),
    .DEPTH(OfferDepth)
  ) u_offers (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (read_pending_q),
    .in_ready_o (offer_in_ready),
    .in_data_i  (read_entry),
    .out_valid_o(offer_valid),
    .out_ready_i(offer_pop),
    .out_data_o (offer_entry),
    .count_o    (offer_count)
  );

  // --------------------------------------------------------------------------
  // Walk scans
  // --------------------------------------------------------------------------

  // Scans are started only while their results fit the result queue
  localparam int unsigned ResultCountW = $clog2(ResultDepth + 1);

  walk_set_t                       scan_next_q;
  logic         [ResultCountW-1:0] scans_out_q;
  logic                            scan_offer;
  logic                            result_push;
  logic                            result_in_ready;
  logic                            result_valid;
  logic                            result_pop;
  scan_result_t                    result_in;
  scan_result_t                    result_head;
  logic         [ResultCountW-1:0] result_count;
  way_vec_t                        taken_q;
  way_vec_t                        head_ways;
  l2_way_t                         head_way;
  logic                            head_found;
  logic                            head_last;

  assign scan_offer = (state_q == PASS_OPS) && walk_q && (scan_next_q != WalkEnd)
      && (32'(scans_out_q) + 32'(result_count) < ResultDepth);

  assign result_push = scan_valid_i && (scan_ways_i != '0);
  assign result_in.set = scan_set_i;
  assign result_in.ways = scan_ways_i;

  kd_fifo #(
    .T    (scan_result_t),
    .DEPTH(ResultDepth)
  ) u_results (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (result_push),
    .in_ready_o (result_in_ready),
    .in_data_i  (result_in),
    .out_valid_o(result_valid),
    .out_ready_i(result_pop),
    .out_data_o (result_head),
    .count_o    (result_count)
  );

  assign head_ways = result_head.ways & ~taken_q;

  kd_prio_enc #(
    .N(L2_WAYS)
  ) u_way_enc (
    .req_i  (head_ways),
    .idx_o  (head_way),
    .valid_o(head_found)
  );

  assign head_last = ((head_ways & ~(way_vec_t'(1) << head_way)) == '0);

  // --------------------------------------------------------------------------
  // Op offer
  // --------------------------------------------------------------------------

  // Ops are formed into a two-entry queue and offered from it, so the ready
  // of kd_l2tag only pops that queue. Way ops go in ahead of scans. A way op
  // is never replayed, so at the head it reserves the write-back credits and
  // is offered only when one is left beyond every marked op ahead of it.
  // After each maintenance op a waiting core request gets a turn.
  typedef struct packed {
    kd_l2_maint_e kind;
    l2_set_t      set;
    l2_way_t      way;
    line_addr_t   addr;
  } maint_entry_t;

  logic         way_offer;
  logic         use_way;
  logic         push;
  logic         push_ready;
  maint_entry_t push_entry;
  logic         head_valid;
  logic         head_writes;
  logic         yield;
  logic         accept;
  logic         head_load;
  logic         maint_last_q;
  inflight_t    inflight_q;

  assign way_offer = walk_q ? result_valid : offer_valid;
  assign use_way   = way_offer;
  assign push      = push_ready && (use_way || scan_offer);

  always_comb begin
    if (use_way && walk_q) begin
      push_entry.kind = mode_q;
      push_entry.set  = result_head.set;
      push_entry.way  = head_way;
    end else if (use_way) begin
      push_entry.kind = MAINT_DRAIN;
      push_entry.set  = offer_entry.set;
      push_entry.way  = offer_entry.way;
    end else begin
      push_entry.kind = scan_kind(mode_q);
      push_entry.set  = l2_set_t'(scan_next_q);
      push_entry.way  = '0;
    end
    push_entry.addr = line_of(slice_id_i, push_entry.set, '0);
  end

  // The head entry has a register of its own and the entry behind it moves
  // up on a pop, so maint_op_o leaves flops
  maint_entry_t op_head_q;
  maint_entry_t op_spare_q;
  logic         op_head_valid_q;
  logic         op_spare_valid_q;

  assign push_ready = !op_spare_valid_q;
  assign head_valid = op_head_valid_q;
  assign head_load  = accept || !op_head_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_head_valid_q  <= 1'b0;
      op_spare_valid_q <= 1'b0;
    end else begin
      op_head_valid_q  <= op_spare_valid_q || push || (op_head_valid_q && !accept);
      op_spare_valid_q <= op_spare_valid_q ? !accept : (push && !head_load);
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_load) begin
      op_head_q <= op_spare_valid_q ? op_spare_q : push_entry;
    end
    if (push && !head_load) begin
      op_spare_q <= push_entry;
    end
  end

  always_comb begin
    maint_op_o        = '0;
    maint_op_o.source = SOURCE_MAINT;
    maint_op_o.maint  = op_head_q.kind;
    maint_op_o.set    = op_head_q.set;
    maint_op_o.way    = op_head_q.way;
    maint_op_o.addr   = op_head_q.addr;
  end

  // Credits less the marked ops ahead fall by at most one per cycle, because
  // P0 marks at most one op and a marked op that takes a credit leaves P3 in
  // that cycle. The compare is registered with a margin of one credit to keep
  // both counts off the path to maint_valid_o.
  logic credit_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_ok_q <= 1'b0;
    end else begin
      credit_ok_q <= (32'(wb_credits_i) > 32'(ops_ahead_i) + 1);
    end
  end

  assign head_writes   = (op_head_q.kind inside {MAINT_DRAIN, MAINT_FLUSH, MAINT_INVAL});
  assign yield         = maint_last_q && core_waiting_i;

  assign maint_valid_o = op_head_valid_q && !yield && (credit_ok_q || !head_writes);
  assign accept        = maint_valid_o && maint_ready_i;
  assign wb_reserve_o  = op_head_valid_q && head_writes;

  assign offer_pop     = push && use_way && !walk_q;
  assign result_pop    = push && use_way && walk_q && head_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_next_q  <= '0;
      scans_out_q  <= '0;
      taken_q      <= '0;
      maint_last_q <= 1'b0;
      inflight_q   <= '0;
    end else begin
      maint_last_q <= accept;
      inflight_q   <= inflight_q + inflight_t'(push) - inflight_t'(maint_done_i);
      scans_out_q  <= scans_out_q + ResultCountW'(push && !use_way) - ResultCountW'(scan_valid_i);
      if (start_walk) begin
        scan_next_q <= '0;
      end else if (push && !use_way) begin
        scan_next_q <= scan_next_q + 1'b1;
      end
      if (result_pop) begin
        taken_q <= '0;
      end else if (push && use_way && walk_q) begin
        taken_q <= taken_q | (way_vec_t'(1) << head_way);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Maintenance wait
  // --------------------------------------------------------------------------

  // The head counts every cycle it is not taken, short of a credit or not,
  // except under the write-back hold, which the scrubber must be free to end
  typedef logic [MAINT_WAIT_W-1:0] wait_count_t;

  wait_count_t head_wait_q;
  logic        head_urgent_q;
  logic        waiting;

  assign waiting = head_valid && !accept && !wb_hold_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_wait_q   <= '0;
      head_urgent_q <= 1'b0;
    end else if (!head_valid || accept) begin
      head_wait_q   <= '0;
      head_urgent_q <= 1'b0;
    end else if (waiting) begin
      if (head_wait_q != wait_count_t'(MAINT_WAIT)) begin
        head_wait_q <= head_wait_q + 1'b1;
      end
      if (head_wait_q == wait_count_t'(MAINT_WAIT - 1)) begin
        head_urgent_q <= 1'b1;
      end
    end
  end

  assign maint_urgent_o = head_urgent_q;

  // Every op of the pass has left D2, so its write-back is in kd_evict
  assign settle = (state_q == PASS_OPS) && (inflight_q == '0)
      && (walk_q ? (scan_next_q == WalkEnd && scans_out_q == '0 && !result_valid)
                 : (head_q == drain_end_q && !read_pending_q && !offer_valid));

  // --------------------------------------------------------------------------
  // Releases and acknowledgements
  // --------------------------------------------------------------------------

  // A write error is owed to the next acknowledgement of every core, because
  // the slice does not know whose bytes the failed write carried
  core_id_t ack_core;
  logic     ack_found;
  logic     ack_fire;
  logic     err_now;

  assign arrive_vec = release_valid_i ? (core_vec_t'(1) << release_src_i) : '0;
  assign err_now    = wb_done_valid_i && wb_done_i.err;

  kd_prio_enc #(
    .N(CORES)
  ) u_ack_enc (
    .req_i  (ack_q),
    .idx_o  (ack_core),
    .valid_o(ack_found)
  );

  assign ack_valid_o = ack_found;
  assign ack_fire    = ack_valid_o && ack_ready_i;

  always_comb begin
    ack_o      = '0;
    ack_o.kind = XRSP_FENCE;
    ack_o.dst  = ack_core;
    ack_o.src  = slice_id_i;
    ack_o.tag  = tag_q[ack_core];
    ack_o.err  = err_owed_q[ack_core] || err_now;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q     <= '0;
      serve_q    <= '0;
      ack_q      <= '0;
      err_owed_q <= '0;
      for (int unsigned core = 0; core < CORES; core++) begin
        tag_q[core] <= '0;
      end
    end else begin
      if (start) begin
        serve_q <= wait_q;
        wait_q  <= arrive_vec;
      end else begin
        wait_q <= wait_q | arrive_vec;
        if (finish) begin
          serve_q <= '0;
        end
      end
      if (release_valid_i) begin
        tag_q[release_src_i] <= release_tag_i;
      end
      ack_q <= (ack_q & ~(ack_fire ? core_vec_t'(1) << ack_core : '0)) | (finish ? serve_q : '0);
      err_owed_q <= (err_owed_q | (err_now ? '1 : '0))
          & ~(ack_fire ? core_vec_t'(1) << ack_core : '0);
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `KD_ASSERT(OnePass_A, start |-> state_q == PASS_IDLE)
  `KD_ASSERT(CountInRange_A, count <= Depth)
  `KD_ASSERT(OfferRoom_A, read_pending_q |-> offer_in_ready)
  `KD_ASSERT(ResultRoom_A, result_push |-> result_in_ready)
  `KD_ASSERT(ResultNotEmpty_A, result_valid |-> head_found)
  `KD_ASSERT(NoRowClash_A, read_go && append_take |-> row_idx_t'(head_q) != row_idx_t'(tail_q))
  `KD_ASSERT(MaintDoneCounted_A, maint_done_i |-> inflight_q != '0)
  `KD_ASSERT(ScanCounted_A, scan_valid_i |-> scans_out_q != '0)
  `KD_ASSERT(OneReleasePerCore_A,
             release_valid_i |-> ((wait_q | serve_q | ack_q) & arrive_vec) == '0)
  `KD_ASSERT(OpsOnlyInPass_A, maint_valid_o |-> state_q == PASS_OPS)
  `KD_ASSERT(AcksAfterPass_A, (ack_q & (wait_q | serve_q)) == '0)
  `KD_ASSERT(UrgentAtHead_A, maint_urgent_o |-> head_valid)
  `KD_ASSERT(UrgentAfterWait_A, maint_urgent_o |-> head_wait_q == wait_count_t'(MAINT_WAIT))
  `KD_ASSERT(ReserveOnWayOp_A, wb_reserve_o |-> head_valid && head_writes)
  `KD_ASSERT(SpareBehindHead_A, op_spare_valid_q |-> op_head_valid_q)
  `KD_ASSERT(OpHeld_A, maint_valid_o && !maint_ready_i |=> op_head_valid_q && $stable(op_head_q))
  `KD_ASSERT(CreditStillFree_A,
             maint_valid_o && head_writes |-> 32'(wb_credits_i) > 32'(ops_ahead_i))

endmodule

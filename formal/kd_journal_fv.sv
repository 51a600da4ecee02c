// ============================================================================
// kd_journal_fv.sv
// Release pass of kd_journal finishes within a bound
// ============================================================================

`include "kd_assert.svh"

module kd_journal_fv
  import kd_pkg::*;
  import kd_l2_pkg::*;
#(
  // Contract of the slice: cycles an op may wait at the head of the offer
  // queue before it is issued, cycles from its issue to its scan report and
  // to its completion at D2, and cycles from a write-back entry's
  // allocation to its retirement
  parameter int unsigned WAIT_MAX    = 11,
  parameter int unsigned DONE_LAT    = 7,
  parameter int unsigned SCAN_LAT    = 4,
  parameter int unsigned RETIRE_MAX  = 8,
  // Claimed bounds of a pass: cycles between issues while ops remain, ops
  // issued, cycles from the last op to idle and cycles from start to idle
  parameter int unsigned GAP_MAX     = 17,
  parameter int unsigned TAIL_MAX    = 16,
  parameter int unsigned PASS_MAX    = 237,
  parameter bit          CHECK_PASS  = 1'b1,
  parameter bit          CHECK_PARTS = 1'b1,
  parameter bit          CHECK_SERVE = 1'b1,
  // Invariants on the state of the unit, for k-induction
  parameter bit          CHECK_STATE = 1'b0
) (
  input logic clk_i,
  input logic rst_ni,

  input journal_count_t                            limit_i,
  input journal_count_t                            watermark_i,
  input logic                                      flush_req_i,
  input logic                                      inval_req_i,
  input logic                                      append_valid_i,
  input l2_set_t                                   append_set_i,
  input l2_way_t                                   append_way_i,
  input logic                                      release_valid_i,
  input core_id_t                                  release_src_i,
  input logic                                      maint_ready_i,
  input logic                                      core_waiting_i,
  input ops_ahead_t                                ops_ahead_i,
  input way_vec_t                                  scan_ways_i,
  input logic           [          WB_ENTRIES-1:0] alloc_i,
  input logic                                      done_pick_i,
  input wb_id_t                                    done_id_i,
  input logic                                      done_err_i,
  input logic           [$clog2(WB_ENTRIES+1)-1:0] credits_i,
  input logic                                      ack_ready_i
);

  localparam int unsigned AgeW = $clog2(PASS_MAX + 2);
  localparam int unsigned GapW = $clog2(WAIT_MAX + GAP_MAX + 2);
  localparam int unsigned TailW = $clog2(TAIL_MAX + 2);
  localparam int unsigned RetireW = $clog2(RETIRE_MAX + 2);

  typedef logic [AgeW-1:0] age_t;
  typedef logic [RetireW-1:0] retire_t;
  typedef logic [GapW-1:0] gap_t;
  typedef logic [TailW-1:0] tail_t;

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
  // Unit under proof
  // --------------------------------------------------------------------------

  logic       walk_busy;
  logic       mshr_clear;
  logic       maint_valid;
  kd_l2_op_t  maint_op;
  logic       scan_valid;
  l2_set_t    scan_set;
  logic       maint_done;
  logic       wb_busy     [WB_ENTRIES];
  logic       done_valid;
  kd_wr_rsp_t done;
  logic       ack_valid;
  kd_xrsp_t   ack;

  kd_journal u_journal (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .slice_id_i         ('0),
    .journal_limit_i    (limit_i),
    .journal_watermark_i(watermark_i),
    .flush_req_i        (flush_req_i),
    .inval_req_i        (inval_req_i),
    .walk_busy_o        (walk_busy),
    .mshr_clear_o       (mshr_clear),
    .append_valid_i     (append_valid_i),
    .append_set_i       (append_set_i),
    .append_way_i       (append_way_i),
    .release_valid_i    (release_valid_i),
    .release_src_i      (release_src_i),
    .release_tag_i      ('0),
    .maint_valid_o      (maint_valid),
    .maint_ready_i      (maint_ready_i),
    .maint_op_o         (maint_op),
    .core_waiting_i     (core_waiting_i),
    .ops_ahead_i        (ops_ahead_i),
    .wb_credits_i       (credits_i),
    .wb_hold_i          (1'b0),
    .wb_reserve_o       (),
    .maint_urgent_o     (),
    .scan_valid_i       (scan_valid),
    .scan_set_i         (scan_set),
    .scan_ways_i        (scan_ways_i),
    .maint_done_i       (maint_done),
    .wb_busy_i          (wb_busy),
    .wb_done_valid_i    (done_valid),
    .wb_done_i          (done),
    .ack_valid_o        (ack_valid),
    .ack_ready_i        (ack_ready_i),
    .ack_o              (ack)
  );

  // --------------------------------------------------------------------------
  // Pipeline contract
  // --------------------------------------------------------------------------

  // The pipeline never stalls, so every op issued reports its scan at P4 and
  // leaves D2 a fixed number of cycles after P0 takes it
  logic                   taken;
  logic                   scan_taken;
  logic    [DONE_LAT-1:0] done_line_q;
  logic    [SCAN_LAT-1:0] scan_line_q;
  l2_set_t                scan_sets_q [SCAN_LAT];

  assign taken = maint_valid && maint_ready_i;
  assign scan_taken = taken && (maint_op.maint inside {MAINT_SCAN_SYS, MAINT_SCAN_FLUSH,
                                                       MAINT_SCAN_INVAL});
  assign maint_done = done_line_q[DONE_LAT-1];
  assign scan_valid = scan_line_q[SCAN_LAT-1];
  assign scan_set = scan_sets_q[SCAN_LAT-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_line_q <= '0;
      scan_line_q <= '0;
      for (int unsigned stage = 0; stage < SCAN_LAT; stage++) begin
        scan_sets_q[stage] <= '0;
      end
    end else begin
      done_line_q    <= {done_line_q[DONE_LAT-2:0], taken};
      scan_line_q    <= {scan_line_q[SCAN_LAT-2:0], scan_taken};
      scan_sets_q[0] <= set_of(maint_op.addr);
      for (int unsigned stage = 1; stage < SCAN_LAT; stage++) begin
        scan_sets_q[stage] <= scan_sets_q[stage-1];
      end
    end
  end

  // An op at the head of the offer queue is issued within WAIT_MAX cycles,
  // however often its credit check or the pipeline refuses it
  gap_t wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      wait_q <= (u_journal.head_valid && !taken) ? wait_q + 1'b1 : '0;
    end
  end

  `KD_PROVE_ASSUME(CreditsInRange_M, 32'(credits_i) <= WB_ENTRIES)
  `KD_PROVE_ASSUME(WaitDue_M, !(u_journal.head_valid && 32'(wait_q) >= WAIT_MAX) || taken)

  // --------------------------------------------------------------------------
  // Write-back buffer contract
  // --------------------------------------------------------------------------

  // Entries are taken freely and each retires within RETIRE_MAX cycles
  logic    [WB_ENTRIES-1:0] busy_q;
  retire_t                  age_q  [WB_ENTRIES];

  assign done_valid = done_pick_i && busy_q[done_id_i];
  assign done.id    = done_id_i;
  assign done.err   = done_err_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      for (int unsigned entry = 0; entry < WB_ENTRIES; entry++) begin
        age_q[entry] <= '0;
      end
    end else begin
      for (int unsigned entry = 0; entry < WB_ENTRIES; entry++) begin
        if (done_valid && done_id_i == wb_id_t'(entry)) begin
          busy_q[entry] <= 1'b0;
          age_q[entry]  <= '0;
        end else if (busy_q[entry]) begin
          age_q[entry] <= age_q[entry] + 1'b1;
        end else if (alloc_i[entry]) begin
          busy_q[entry] <= 1'b1;
        end
      end
    end
  end

  for (genvar entry = 0; entry < WB_ENTRIES; entry++) begin : g_entry
    assign wb_busy[entry] = busy_q[entry];
    `KD_PROVE_ASSUME(RetireInTime_M, !busy_q[entry] || age_q[entry] < retire_t'(RETIRE_MAX))
    `KD_PROVE_ASSUME(RetireDue_M,
                     !(busy_q[entry] && age_q[entry] == retire_t'(RETIRE_MAX - 1))
                     || (done_pick_i && done_id_i == wb_id_t'(entry)))
  end

  // --------------------------------------------------------------------------
  // Releases and pass age
  // --------------------------------------------------------------------------

  // One release per core is open until its acknowledgement
  logic           [CORES-1:0] open_q;
  logic           [CORES-1:0] held;
  age_t                       pass_age_q;
  journal_count_t             limit_q;
  journal_count_t             watermark_q;
  logic                       first_q;

  logic                       idle;

  assign held = u_journal.wait_q | u_journal.serve_q | u_journal.ack_q;
  assign idle = (u_journal.state_q == 2'd0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q      <= '0;
      pass_age_q  <= '0;
      limit_q     <= '0;
      watermark_q <= '0;
      first_q     <= 1'b1;
    end else begin
      first_q     <= 1'b0;
      limit_q     <= limit_i;
      watermark_q <= watermark_i;
      if (idle) begin
        pass_age_q <= '0;
      end else if (pass_age_q <= age_t'(PASS_MAX)) begin
        pass_age_q <= pass_age_q + 1'b1;
      end
      for (int unsigned core = 0; core < CORES; core++) begin
        if (ack_valid && ack_ready_i && ack.dst == core_id_t'(core)) begin
          open_q[core] <= 1'b0;
        end else if (release_valid_i && release_src_i == core_id_t'(core)) begin
          open_q[core] <= 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Parts of a pass
  // --------------------------------------------------------------------------

  // A pass issues its ops one after another and then waits for the last
  // completions and write responses. The tail starts once no op is left to
  // issue, and no op is issued after that.
  localparam int unsigned WalkOps = L2_SETS * (1 + L2_WAYS);
  localparam int unsigned OpsW = $clog2(WalkOps + 2);

  typedef logic [OpsW-1:0] ops_t;

  logic  pass_ops;
  logic  tail;
  logic  tail_q;
  logic  ending;
  gap_t  issue_gap_q;
  ops_t  issued_q;
  tail_t tail_age_q;

  assign pass_ops = (u_journal.state_q == 2'd1);
  assign tail = !u_journal.head_valid && (u_journal.walk_q
      ? (32'(u_journal.scan_next_q) == L2_SETS && u_journal.scans_out_q == '0
         && !u_journal.result_valid)
      : (u_journal.head_q == u_journal.drain_end_q && !u_journal.read_pending_q
         && !u_journal.offer_valid));
  assign ending = (pass_ops && tail) || (u_journal.state_q == 2'd2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_gap_q <= '0;
      issued_q    <= '0;
      tail_age_q  <= '0;
      tail_q      <= 1'b0;
    end else begin
      tail_q <= pass_ops && tail;
      if (u_journal.start || taken || !pass_ops) begin
        issue_gap_q <= '0;
      end else if (issue_gap_q != '1) begin
        issue_gap_q <= issue_gap_q + 1'b1;
      end
      if (u_journal.start) begin
        issued_q <= '0;
      end else if (taken && issued_q != '1) begin
        issued_q <= issued_q + 1'b1;
      end
      if (!ending) begin
        tail_age_q <= '0;
      end else if (tail_age_q != '1) begin
        tail_age_q <= tail_age_q + 1'b1;
      end
    end
  end

  if (CHECK_PARTS) begin : g_parts
    `KD_PROVE(IssueGap_A, !(pass_ops && !tail) || 32'(issue_gap_q) < GAP_MAX)
    `KD_PROVE(IssueCount_A, 32'(issued_q) <= (u_journal.walk_q ? WalkOps : JOURNAL_DEPTH))
    `KD_PROVE(TailHeld_A, !(tail_q && pass_ops) || tail)
    `KD_PROVE(TailBound_A, 32'(tail_age_q) < TAIL_MAX)
  end

  // An acknowledgement offered is taken in that cycle or the next, because
  // it takes turns with the response queue at the slice output
  logic ack_waited_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_waited_q <= 1'b0;
    end else begin
      ack_waited_q <= ack_valid && !ack_ready_i;
    end
  end

  `KD_PROVE_ASSUME(AckDue_M, !(ack_valid && ack_waited_q) || ack_ready_i)

  // --------------------------------------------------------------------------
  // State invariants
  // --------------------------------------------------------------------------

  // Ops still owed by the pass are counted from the queues: a drain entry
  // not yet read, a set not yet scanned (its scan and up to L2_WAYS way ops),
  // a scan in flight (its way ops) and the ways of a reported set not yet
  // offered. With the ops issued and queued they never exceed the pass size.
  localparam int unsigned ScanOps = 1 + L2_WAYS;

  function automatic bit is_scan(kd_l2_maint_e kind);
    return kind inside {MAINT_SCAN_SYS, MAINT_SCAN_FLUSH, MAINT_SCAN_INVAL};
  endfunction

  function automatic int unsigned ones(logic [31:0] bits);
    int unsigned total;
    total = 0;
    for (int unsigned bit_index = 0; bit_index < 32; bit_index++) begin
      total += 32'(bits[bit_index]);
    end
    return total;
  endfunction

  int unsigned ops_count;
  int unsigned ops_scans;
  int unsigned offer_count;
  int unsigned result_count;
  int unsigned ways_left;
  logic        results_nonzero;
  int unsigned done_in_line;
  int unsigned scans_in_line;
  int unsigned drain_left;
  int unsigned sets_left;

  always_comb begin
    way_vec_t    slot_ways;
    int unsigned slot_index;

    ops_count     = 32'(u_journal.op_head_valid_q) + 32'(u_journal.op_spare_valid_q);
    offer_count   = 32'(u_journal.u_offers.count_q);
    result_count  = 32'(u_journal.u_results.count_q);
    done_in_line  = ones(32'(done_line_q));
    scans_in_line = ones(32'(scan_line_q));
    drain_left    = 32'(journal_count_t'(u_journal.drain_end_q - u_journal.head_q));
    sets_left     = L2_SETS - 32'(u_journal.scan_next_q);

    ops_scans     = 0;
    if (u_journal.op_head_valid_q && is_scan(u_journal.op_head_q.kind)) begin
      ops_scans++;
    end
    if (u_journal.op_spare_valid_q && is_scan(u_journal.op_spare_q.kind)) begin
      ops_scans++;
    end

    ways_left       = 0;
    results_nonzero = 1'b1;
    for (int unsigned slot = 0; slot < 4; slot++) begin
      slot_index = (32'(u_journal.u_results.read_ptr_q) + slot) % 4;
      slot_ways  = u_journal.u_results.storage_q[slot_index].ways;
      if (slot == 0) begin
        slot_ways &= ~u_journal.taken_q;
      end
      if (slot < result_count) begin
        ways_left += ones(32'(slot_ways));
        if (slot_ways == '0) begin
          results_nonzero = 1'b0;
        end
      end
    end
  end

  if (CHECK_STATE) begin : g_state
    // Queues
    `KD_PROVE(StateLegal_A,
              u_journal.state_q != 2'd3
              && u_journal.mode_q inside {MAINT_DRAIN, MAINT_FLUSH, MAINT_INVAL})
    `KD_PROVE(OpsOrder_A, !u_journal.op_spare_valid_q || u_journal.op_head_valid_q)
    `KD_PROVE(OfferPtrs_A,
              offer_count <= 3 && 32'(u_journal.u_offers.read_ptr_q) < 3
              && 32'(u_journal.u_offers.write_ptr_q)
                 == (32'(u_journal.u_offers.read_ptr_q) + offer_count) % 3)
    `KD_PROVE(ResultPtrs_A,
              result_count <= 4
              && 32'(u_journal.u_results.write_ptr_q)
                 == (32'(u_journal.u_results.read_ptr_q) + result_count) % 4)
    `KD_PROVE(OfferRoom_A, offer_count + 32'(u_journal.read_pending_q) <= 3)
    `KD_PROVE(JournalCount_A, 32'(u_journal.count) <= JOURNAL_DEPTH)

    // Ops in flight
    `KD_PROVE(Inflight_A, 32'(u_journal.inflight_q) == ops_count + done_in_line)
    `KD_PROVE(ScansOut_A, 32'(u_journal.scans_out_q) == ops_scans + scans_in_line)
    `KD_PROVE(ScanRoom_A, 32'(u_journal.scans_out_q) + result_count <= 4)
    `KD_PROVE(ScanNext_A, 32'(u_journal.scan_next_q) <= L2_SETS)
    `KD_PROVE(ResultWays_A, results_nonzero && (result_count != 0 || u_journal.taken_q == '0))
    `KD_PROVE(WaitRange_A, 32'(wait_q) <= WAIT_MAX && (u_journal.head_valid || wait_q == '0))

    // Quiet outside the ops of a pass and outside the mode
    `KD_PROVE(QuietOutsideOps_A,
              pass_ops || (ops_count == 0 && offer_count == 0
              && result_count == 0 && !u_journal.read_pending_q
              && u_journal.scans_out_q == '0 && done_line_q == '0))
    `KD_PROVE(DrainQuiet_A, u_journal.walk_q || (result_count == 0 && u_journal.scans_out_q == '0))
    `KD_PROVE(WalkQuiet_A, !u_journal.walk_q || (offer_count == 0 && !u_journal.read_pending_q))

    // Ops owed by the pass
    `KD_PROVE(DrainOps_A,
              !pass_ops || u_journal.walk_q
              || 32'(issued_q) + ops_count + offer_count + 32'(u_journal.read_pending_q)
                 + drain_left <= JOURNAL_DEPTH)
    `KD_PROVE(WalkOps_A,
              !pass_ops || !u_journal.walk_q
              || 32'(issued_q) + ops_count + ScanOps * sets_left
                 + L2_WAYS * 32'(u_journal.scans_out_q) + ways_left <= WalkOps)

    // Write-back snapshot
    `KD_PROVE(PendingBusy_A,
              (u_journal.pending_q & ~busy_q) == '0
              && (u_journal.state_q == 2'd2 || u_journal.pending_q == '0))

    // Pass age against ops issued. Every op taken adds at most GAP_MAX
    // cycles and the tail at most TAIL_MAX, which bounds the age by the op
    // count without a proof as deep as the pass.
    `KD_PROVE(AgeInOps_A,
              !(pass_ops && !tail) || 32'(pass_age_q) <= 32'(issued_q) * GAP_MAX + 32'(issue_gap_q))
    `KD_PROVE(AgeInTail_A,
              !ending || 32'(pass_age_q) <= 32'(issued_q) * GAP_MAX + GAP_MAX + 32'(tail_age_q))
    `KD_PROVE(AgeAtIdle_A, !idle || 32'(pass_age_q) <= 32'(issued_q) * GAP_MAX + GAP_MAX + TAIL_MAX)
  end

  // --------------------------------------------------------------------------
  // Assumptions
  // --------------------------------------------------------------------------

  `KD_PROVE_ASSUME(OneOpen_M, !release_valid_i || !open_q[release_src_i])
  `KD_PROVE_ASSUME(ThresholdsHeld_M, first_q || (limit_i == limit_q && watermark_i == watermark_q))

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  // A pass ends in time, every open release is waiting, in the running pass
  // or being acknowledged, and an idle unit starts a pass for a waiting one
  if (CHECK_PASS) begin : g_pass
    `KD_PROVE(PassBound_A, pass_age_q <= age_t'(PASS_MAX))
  end
  if (CHECK_SERVE) begin : g_serve
    `KD_PROVE(OpenHeld_A, open_q == held)
    `KD_PROVE(IdleStarts_A, !(idle && u_journal.wait_q != '0) || u_journal.start)
    `KD_PROVE(AckEachCycle_A, u_journal.ack_q == '0 || ack_valid)
  end

endmodule

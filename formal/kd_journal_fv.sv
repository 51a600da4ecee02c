// ============================================================================
// kd_journal_fv.sv
// Release pass of kd_journal finishes within a bound
// ============================================================================

`include "kd_assert.svh"

module kd_journal_fv
  import kd_pkg::*;
  import kd_l2_pkg::*;
#(
  // Contract of the pipeline and the write-back buffer: cycles the next op
  // of a pass may wait, for a write-back credit or while refused, longest
  // gap between op completions at D2 and between scan reports while any is
  // owed, and cycles from a write-back entry's allocation to its retirement
  parameter int unsigned WAIT_MAX   = 8,
  parameter int unsigned DONE_MAX   = 7,
  parameter int unsigned SCAN_MAX   = 4,
  parameter int unsigned RETIRE_MAX = 4,
  // Claimed bound on one pass, from its start to idle, checked when set
  parameter int unsigned PASS_MAX   = 64,
  parameter bit          CHECK_PASS = 1'b1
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
  input logic                                      op_done_i,
  input logic                                      scan_done_i
);

  localparam int unsigned AgeW = $clog2(PASS_MAX + 2);
  localparam int unsigned GapW = $clog2(WAIT_MAX + DONE_MAX + SCAN_MAX + 2);
  localparam int unsigned RetireW = $clog2(RETIRE_MAX + 2);

  typedef logic [AgeW-1:0] age_t;
  typedef logic [RetireW-1:0] retire_t;
  typedef logic [GapW-1:0] gap_t;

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
    .ack_ready_i        (1'b1),
    .ack_o              (ack)
  );

  // --------------------------------------------------------------------------
  // Pipeline contract
  // --------------------------------------------------------------------------

  // Ops leave D2 while any is in flight, at least one every DONE_MAX cycles,
  // and scans report in the order they were taken, at least one every
  // SCAN_MAX cycles while any is owed. Either may come sooner.
  localparam int unsigned ScanSlots = 4;

  typedef logic [$clog2(ScanSlots)-1:0] scan_ptr_t;

  l2_set_t   scan_sets_q [ScanSlots];
  scan_ptr_t scan_head_q;
  scan_ptr_t scan_tail_q;
  gap_t      done_gap_q;
  gap_t      scan_gap_q;
  logic      taken;
  logic      scan_taken;
  logic      ops_owed;
  logic      scans_owed;

  assign taken = maint_valid && maint_ready_i;
  assign scan_taken = taken && (maint_op.maint inside {MAINT_SCAN_SYS, MAINT_SCAN_FLUSH,
                                                       MAINT_SCAN_INVAL});
  assign ops_owed = (u_journal.inflight_q != '0);
  assign scans_owed = (u_journal.scans_out_q != '0);
  assign maint_done = op_done_i;
  assign scan_valid = scan_done_i;
  assign scan_set = scan_sets_q[scan_head_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_head_q <= '0;
      scan_tail_q <= '0;
      done_gap_q  <= '0;
      scan_gap_q  <= '0;
      for (int unsigned slot = 0; slot < ScanSlots; slot++) begin
        scan_sets_q[slot] <= '0;
      end
    end else begin
      if (scan_taken) begin
        scan_sets_q[scan_tail_q] <= set_of(maint_op.addr);
        scan_tail_q              <= scan_tail_q + 1'b1;
      end
      if (scan_done_i) begin
        scan_head_q <= scan_head_q + 1'b1;
      end
      done_gap_q <= (op_done_i || !ops_owed) ? '0 : done_gap_q + 1'b1;
      scan_gap_q <= (scan_done_i || !scans_owed) ? '0 : scan_gap_q + 1'b1;
    end
  end

  `KD_PROVE_ASSUME(DoneOwed_M, !op_done_i || ops_owed)
  `KD_PROVE_ASSUME(DoneDue_M, !(ops_owed && 32'(done_gap_q) >= DONE_MAX - 1) || op_done_i)
  `KD_PROVE_ASSUME(ScanOwed_M, !scan_done_i || scans_owed)
  `KD_PROVE_ASSUME(ScanDue_M, !(scans_owed && 32'(scan_gap_q) >= SCAN_MAX - 1) || scan_done_i)

  // The next op of a pass is taken within WAIT_MAX cycles of being ready,
  // however often its credit check or the pipeline refuses it
  logic offer_ready;
  gap_t wait_q;

  assign offer_ready = u_journal.way_offer || u_journal.scan_offer;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      wait_q <= (offer_ready && !taken) ? wait_q + 1'b1 : '0;
    end
  end

  `KD_PROVE_ASSUME(CreditsInRange_M, 32'(credits_i) <= WB_ENTRIES)
  `KD_PROVE_ASSUME(WaitDue_M, !(offer_ready && 32'(wait_q) >= WAIT_MAX) || taken)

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
        if (ack_valid && ack.dst == core_id_t'(core)) begin
          open_q[core] <= 1'b0;
        end else if (release_valid_i && release_src_i == core_id_t'(core)) begin
          open_q[core] <= 1'b1;
        end
      end
    end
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
  `KD_PROVE(OpenHeld_A, open_q == held)
  `KD_PROVE(IdleStarts_A, !(idle && u_journal.wait_q != '0) || u_journal.start)
  `KD_PROVE(AckEachCycle_A, u_journal.ack_q == '0 || ack_valid)

endmodule

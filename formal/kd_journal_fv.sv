// ============================================================================
// kd_journal_fv.sv
// Release pass of kd_journal finishes within a bound
// ============================================================================

`include "kd_assert.svh"

module kd_journal_fv
  import kd_pkg::*;
  import kd_l2_pkg::*;
#(
  // Cycles a maintenance op may be refused while offered
  parameter int unsigned REFUSE_MAX = 1,
  // Cycles from P0 to D2 and from P0 to P4
  parameter int unsigned PIPE_DEPTH = 7,
  parameter int unsigned SCAN_DEPTH = 4,
  // Cycles from a write-back entry's allocation to its retirement
  parameter int unsigned RETIRE_MAX = 4,
  // Claimed bound on the cycles of one pass, from its start to idle
  parameter int unsigned PASS_MAX   = 64
) (
  input logic clk_i,
  input logic rst_ni,

  input journal_count_t                  limit_i,
  input journal_count_t                  watermark_i,
  input logic                            flush_req_i,
  input logic                            inval_req_i,
  input logic                            append_valid_i,
  input l2_set_t                         append_set_i,
  input l2_way_t                         append_way_i,
  input logic                            release_valid_i,
  input core_id_t                        release_src_i,
  input logic                            maint_ready_i,
  input logic                            core_waiting_i,
  input ops_ahead_t                      ops_ahead_i,
  input way_vec_t                        scan_ways_i,
  input logic           [WB_ENTRIES-1:0] alloc_i,
  input logic                            done_pick_i,
  input wb_id_t                          done_id_i,
  input logic                            done_err_i
);

  localparam int unsigned CreditW = $clog2(WB_ENTRIES + 1);
  localparam int unsigned AgeW = $clog2(PASS_MAX + 2);
  localparam int unsigned RetireW = $clog2(RETIRE_MAX + 2);

  typedef logic [AgeW-1:0] age_t;
  typedef logic [RetireW-1:0] retire_t;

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
    .wb_credits_i       (CreditW'(WB_ENTRIES)),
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
  // Pipeline stand-in
  // --------------------------------------------------------------------------

  // Every taken op leaves D2 a fixed time later, and a scan reports at P4
  logic    [PIPE_DEPTH-1:0] done_line_q;
  logic    [SCAN_DEPTH-1:0] scan_line_q;
  l2_set_t                  scan_sets_q [SCAN_DEPTH];
  logic                     taken;
  logic                     scan_taken;

  assign taken = maint_valid && maint_ready_i;
  assign scan_taken = taken && (maint_op.maint inside {MAINT_SCAN_SYS, MAINT_SCAN_FLUSH,
                                                       MAINT_SCAN_INVAL});
  assign maint_done = done_line_q[PIPE_DEPTH-1];
  assign scan_valid = scan_line_q[SCAN_DEPTH-1];
  assign scan_set = scan_sets_q[SCAN_DEPTH-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_line_q <= '0;
      scan_line_q <= '0;
      for (int unsigned stage = 0; stage < SCAN_DEPTH; stage++) begin
        scan_sets_q[stage] <= '0;
      end
    end else begin
      done_line_q    <= {done_line_q[PIPE_DEPTH-2:0], taken};
      scan_line_q    <= {scan_line_q[SCAN_DEPTH-2:0], scan_taken};
      scan_sets_q[0] <= set_of(maint_op.addr);
      for (int unsigned stage = 1; stage < SCAN_DEPTH; stage++) begin
        scan_sets_q[stage] <= scan_sets_q[stage-1];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Write-back buffer stand-in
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
  logic           [      1:0] refuse_q;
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
      refuse_q    <= '0;
      limit_q     <= '0;
      watermark_q <= '0;
      first_q     <= 1'b1;
    end else begin
      first_q     <= 1'b0;
      limit_q     <= limit_i;
      watermark_q <= watermark_i;
      refuse_q    <= (maint_valid && !maint_ready_i) ? refuse_q + 1'b1 : '0;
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
  `KD_PROVE_ASSUME(RefuseBounded_M, !(maint_valid && 32'(refuse_q) >= REFUSE_MAX) || maint_ready_i)
  `KD_PROVE_ASSUME(ThresholdsHeld_M, first_q || (limit_i == limit_q && watermark_i == watermark_q))

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  // A pass ends in time, every open release is waiting, in the running pass
  // or being acknowledged, and an idle unit starts a pass for a waiting one
  `KD_PROVE(PassBound_A, pass_age_q <= age_t'(PASS_MAX))
  `KD_PROVE(OpenHeld_A, open_q == held)
  `KD_PROVE(IdleStarts_A, !(idle && u_journal.wait_q != '0) || u_journal.start)
  `KD_PROVE(AckEachCycle_A, u_journal.ack_q == '0 || ack_valid)

endmodule

// ============================================================================
// kd_l2slice_fv.sv
// Slice proof environment with memory and core stand-ins
// ============================================================================

`include "kd_assert.svh"

module kd_l2slice_fv
  import kd_pkg::*;
  import kd_l2_pkg::*;
#(
  // Byte lane of the tracked byte, fixed so that other lanes drop out
  parameter int unsigned TRACK_LANE     = 37,
  // Requests and walk commands of one trace
  parameter int unsigned REQ_MAX        = 6,
  parameter int unsigned WALK_MAX       = 1,
  // Memory answers every write and read in the cycle after it is owed
  parameter bit          PROMPT         = 1'b0,
  // Claimed cycles from a release at the ingress to its acknowledgement
  parameter int unsigned RELEASE_BOUND  = 64,
  // Narrow scenario of fixed timing: 0 for free requests, 1 for a store then
  // a release, 2 for a store then a walk command, 3 for a pair of requests
  // at most PAIR_GAP cycles apart
  parameter int unsigned SCENARIO       = 0,
  parameter int unsigned PAIR_GAP       = 4,
  // Step by which every trace of the scenario has finished
  parameter int unsigned DONE_BY        = 127,
  // Contract of the journal proof: cycles an offered maintenance op may
  // wait to issue and cycles a write-back entry may stay busy
  parameter int unsigned MAINT_WAIT_MAX = 11,
  parameter int unsigned RETIRE_MAX     = 8
) (
  input logic clk_i,
  input logic rst_ni,

  input logic            req_valid_i,
  input kd_xop_e         req_op_i,
  input kd_scope_e       req_scope_i,
  input core_id_t        req_src_i,
  input logic            req_mark_i,
  input logic            req_mark2_i,
  input logic      [1:0] req_line_i,
  input logic      [1:0] req_bytes_i,
  input logic      [7:0] req_byte_i,
  input logic            rsp_ready_i,

  input logic              aw_ready_i,
  input logic              w_ready_i,
  input logic              b_valid_i,
  input logic [  WB_W-1:0] b_id_i,
  input logic [       1:0] b_resp_i,
  input logic              ar_ready_i,
  input logic              r_valid_i,
  input logic [MSHR_W-1:0] r_id_i,
  input logic [       7:0] r_byte_i,
  input logic [       1:0] r_resp_i,

  input journal_count_t limit_i,
  input journal_count_t watermark_i,
  input logic           flush_req_i,
  input logic           inval_req_i,

  input logic [1:0] track_index_i,
  input logic [7:0] marker_i
);

  localparam int unsigned HalfBytes = AXI_STRB_W;
  localparam logic [OFFSET_W-1:0] Lane = OFFSET_W'(TRACK_LANE);
  localparam int unsigned LaneInHalf = TRACK_LANE % HalfBytes;
  localparam logic LaneUpper = (TRACK_LANE >= HalfBytes);
  localparam int unsigned OtherLane = (TRACK_LANE + HalfBytes) % LINE_BYTES;
  localparam int unsigned CreditW = $clog2(INGRESS_DEPTH + 2);
  localparam int unsigned OutW = 4;
  localparam int unsigned AgeW = 4;

  typedef logic [AgeW-1:0] age_t;

  // Three lines share one set, so that a fourth op of the set must evict, and
  // one line sits in another set
  function automatic line_addr_t pool_line(logic [1:0] index);
    if (index == 2'd3) begin
      return line_of('0, l2_set_t'(2), '0);
    end
    return line_of('0, l2_set_t'(1), l2_tag_t'(index));
  endfunction

  // Stores write the tracked lane, another lane of the other half, both or
  // the whole line, which covers partial, one-beat and full-line writes
  function automatic byte_mask_t pool_bytes(logic [1:0] index);
    byte_mask_t bytes;
    bytes = '0;
    case (index)
      2'd0:    bytes[TRACK_LANE] = 1'b1;
      2'd1:    bytes[OtherLane] = 1'b1;
      2'd2: begin
        bytes[TRACK_LANE] = 1'b1;
        bytes[OtherLane]  = 1'b1;
      end
      default: bytes = '1;
    endcase
    return bytes;
  endfunction

  // --------------------------------------------------------------------------
  // Reset and held choices
  // --------------------------------------------------------------------------

  logic                 first_cycle_q = 1'b1;
  logic           [1:0] track_index_q;
  line_addr_t           track_line_i;
  line_addr_t           req_addr_i;
  logic           [7:0] marker_q;
  journal_count_t       limit_q;
  journal_count_t       watermark_q;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
    track_index_q <= track_index_i;
    marker_q      <= marker_i;
    limit_q       <= limit_i;
    watermark_q   <= watermark_i;
  end

  always_comb begin
    assume (rst_ni == !first_cycle_q);
  end

  assign track_line_i = pool_line(track_index_i);
  assign req_addr_i   = (req_op_i == XOP_SYS_REL) ? '0 : pool_line(req_line_i);

  `KD_PROVE_ASSUME(
      ChoiceHeld_M,
      track_index_i == track_index_q && marker_i == marker_q && limit_i == limit_q && watermark_i == watermark_q)

  // --------------------------------------------------------------------------
  // Slice under proof
  // --------------------------------------------------------------------------

  logic        req_valid;
  kd_xreq_t    req;
  logic        req_credit;
  logic        rsp_valid;
  kd_xrsp_t    rsp;
  logic        aw_valid;
  kd_axi_aw_t  aw;
  logic        w_valid;
  kd_axi_w_t   w;
  logic        b_ready;
  kd_axi_b_t   b;
  logic        ar_valid;
  kd_axi_ar_t  ar;
  logic        r_valid;
  logic        r_ready;
  kd_axi_r_t   r;
  logic        far_req_valid;
  kd_far_req_t far_req;
  logic        far_rsp_ready;
  logic        init_done;
  logic        walk_busy;
  logic        stat_hit;
  logic        stat_miss;
  logic        stat_wb;
  logic        err_valid;
  kd_err_e     err_kind;
  paddr_t      err_addr;
  logic        aw_ready;
  logic        w_ready;
  logic        ar_ready;
  logic        b_valid;
  logic        rsp_ready;

  kd_l2slice u_slice (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .slice_id_i         ('0),
    .req_valid_i        (req_valid),
    .req_i              (req),
    .req_credit_o       (req_credit),
    .rsp_valid_o        (rsp_valid),
    .rsp_ready_i        (rsp_ready),
    .rsp_o              (rsp),
    .m_axi_aw_valid_o   (aw_valid),
    .m_axi_aw_ready_i   (aw_ready),
    .m_axi_aw_o         (aw),
    .m_axi_w_valid_o    (w_valid),
    .m_axi_w_ready_i    (w_ready),
    .m_axi_w_o          (w),
    .m_axi_b_valid_i    (b_valid),
    .m_axi_b_ready_o    (b_ready),
    .m_axi_b_i          (b),
    .m_axi_ar_valid_o   (ar_valid),
    .m_axi_ar_ready_i   (ar_ready),
    .m_axi_ar_o         (ar),
    .m_axi_r_valid_i    (r_valid),
    .m_axi_r_ready_o    (r_ready),
    .m_axi_r_i          (r),
    .far_req_valid_o    (far_req_valid),
    .far_req_ready_i    (1'b0),
    .far_req_o          (far_req),
    .far_rsp_valid_i    (1'b0),
    .far_rsp_ready_o    (far_rsp_ready),
    .far_rsp_i          ('0),
    .init_done_o        (init_done),
    .journal_limit_i    (limit_i),
    .journal_watermark_i(watermark_i),
    .flush_req_i        (flush_req_i),
    .inval_req_i        (inval_req_i),
    .walk_busy_o        (walk_busy),
    .stat_hit_o         (stat_hit),
    .stat_miss_o        (stat_miss),
    .stat_wb_o          (stat_wb),
    .err_valid_o        (err_valid),
    .err_kind_o         (err_kind),
    .err_addr_o         (err_addr)
  );

  // --------------------------------------------------------------------------
  // Core requests
  // --------------------------------------------------------------------------

  // Loads, stores and releases of the two cores to a pool of lines homed
  // here. Only the tracked lane carries data, and a mark in the tag names a
  // tracked request.
  logic [CreditW-1:0] credits_q;
  logic [        3:0] sent_q;
  logic [        1:0] walks_q;
  logic [  CORES-1:0] rel_open_q;
  logic               track_byte;
  logic               rel_done   [CORES];

  always_comb begin
    req                 = '0;
    req.op              = req_op_i;
    req.scope           = req_scope_i;
    req.src             = req_src_i;
    req.tag             = src_tag_t'({req_mark2_i, req_mark_i});
    req.addr            = req_addr_i;
    req.be              = (req_op_i == XOP_WRITE) ? pool_bytes(req_bytes_i) : '0;
    req.data[8*Lane+:8] = req_byte_i;
  end

  assign req_valid = req_valid_i;
  assign track_byte = req_valid && (req.op == XOP_WRITE) && (req.addr == track_line_i)
      && req.be[Lane];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q  <= '0;
      rel_open_q <= '0;
      sent_q     <= '0;
      walks_q    <= '0;
    end else begin
      credits_q <= credits_q + CreditW'(req_credit) - CreditW'(req_valid);
      sent_q    <= sent_q + 4'(req_valid);
      walks_q   <= walks_q + 2'(flush_req_i) + 2'(inval_req_i);
      for (int unsigned core = 0; core < CORES; core++) begin
        if (rel_done[core]) begin
          rel_open_q[core] <= 1'b0;
        end else if (req_valid && req.op == XOP_SYS_REL && req.src == core_id_t'(core)) begin
          rel_open_q[core] <= 1'b1;
        end
      end
    end
  end

  for (genvar core = 0; core < CORES; core++) begin : g_core
    assign rel_done[core] = rsp_valid && rsp_ready && (rsp.kind == XRSP_FENCE)
        && (rsp.dst == core_id_t'(core));
  end

  `KD_PROVE_ASSUME(ReqCredit_M, !req_valid || credits_q != '0)
  `KD_PROVE_ASSUME(ReqCount_M, !req_valid || 32'(sent_q) < REQ_MAX)
  `KD_PROVE_ASSUME(
      WalkCount_M,
      !(flush_req_i || inval_req_i) || (32'(walks_q) < WALK_MAX && !(flush_req_i && inval_req_i)))
  `KD_PROVE_ASSUME(ReqOp_M, req_op_i inside {XOP_READ, XOP_WRITE, XOP_SYS_REL})
  `KD_PROVE_ASSUME(ReqScope_M, req_scope_i != SCOPE_RSVD)
  `KD_PROVE_ASSUME(ReleaseOpen_M, !(req_valid && req.op == XOP_SYS_REL) || !rel_open_q[req.src])
  `KD_PROVE_ASSUME(ReleaseUnmarked_M, req_op_i != XOP_SYS_REL || (!req_mark_i && !req_mark2_i))

  // --------------------------------------------------------------------------
  // Narrow scenarios
  // --------------------------------------------------------------------------

  // Each request is sent in the first cycle it may be and the response port
  // is always ready, so the scenario has a longest trace. ScenarioDone_A
  // shows that every trace has finished by DONE_BY, and a bounded run deeper
  // than DONE_BY then covers the scenario.
  localparam int unsigned StepW = 7;

  logic [StepW-1:0] step_q;
  logic [StepW-1:0] gap_q;
  logic             lead_sent_q;
  logic             lead_acked_q;
  logic             follow_sent_q;
  logic             follow_done_q;
  logic             lead_acked;
  logic             walk_seen_q;
  logic             follow_done;
  logic             credit_free;

  assign credit_free = (credits_q != '0);
  assign lead_acked  = lead_acked_q || (rsp_valid && rsp_ready && rsp.kind == XRSP_ACK);

  always_comb begin
    unique case (SCENARIO)
      1:       follow_done = rsp_valid && rsp_ready && rsp.kind == XRSP_FENCE;
      2:       follow_done = follow_sent_q && walk_seen_q && !walk_busy;
      3:       follow_done = follow_sent_q && rsp_valid && rsp_ready && rsp.tag[1];
      default: follow_done = 1'b0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q        <= '0;
      gap_q         <= '0;
      lead_sent_q   <= 1'b0;
      lead_acked_q  <= 1'b0;
      follow_sent_q <= 1'b0;
      follow_done_q <= 1'b0;
      walk_seen_q   <= 1'b0;
    end else begin
      if (step_q != '1) begin
        step_q <= step_q + 1'b1;
      end
      if (lead_sent_q && !follow_sent_q && gap_q != '1) begin
        gap_q <= gap_q + 1'b1;
      end
      lead_sent_q   <= lead_sent_q || req_valid;
      lead_acked_q  <= lead_sent_q && lead_acked;
      follow_sent_q <= follow_sent_q || (lead_sent_q && (req_valid || flush_req_i || inval_req_i));
      follow_done_q <= follow_done_q || follow_done;
      walk_seen_q   <= walk_seen_q || (follow_sent_q && walk_busy);
    end
  end

  if (SCENARIO == 1 || SCENARIO == 2) begin : g_store_first
    // The lead is a system store of the tracked byte, sent at the first free
    // credit. The release or the walk command follows in the first cycle
    // after its acknowledgement, with a credit for the release.
    logic follow_now;

    assign follow_now = lead_acked_q && !follow_sent_q;

    `KD_PROVE_ASSUME(LeadStore_M,
                     !(req_valid && !lead_sent_q) || (track_byte && req_scope_i == SCOPE_SYS))
    if (SCENARIO == 1) begin : g_release
      `KD_PROVE_ASSUME(ScenarioSends_M,
                       req_valid_i == (credit_free && (!lead_sent_q || follow_now)))
      `KD_PROVE_ASSUME(FollowRelease_M, !(req_valid && lead_sent_q) || req_op_i == XOP_SYS_REL)
      `KD_PROVE_ASSUME(ScenarioNoWalk_M, !flush_req_i && !inval_req_i)
    end else begin : g_walk
      `KD_PROVE_ASSUME(ScenarioSends_M, req_valid_i == (credit_free && !lead_sent_q))
      `KD_PROVE_ASSUME(ScenarioWalk_M, (flush_req_i || inval_req_i) == follow_now)
    end
  end else if (SCENARIO == 3) begin : g_pair
    // The first of the pair goes at the first free credit and the second
    // within PAIR_GAP cycles after it
    `KD_PROVE_ASSUME(ScenarioSends_M,
                     !req_valid_i || (credit_free && (!lead_sent_q ? req_mark_i : (req_mark2_i && !follow_sent_q))))
    `KD_PROVE_ASSUME(LeadFirst_M, !(credit_free && !lead_sent_q) || req_valid_i)
    `KD_PROVE_ASSUME(SecondInGap_M,
                     !(lead_sent_q && !follow_sent_q && 32'(gap_q) >= PAIR_GAP - 1 && credit_free) || req_valid_i)
    `KD_PROVE_ASSUME(ScenarioNoWalk_M, !flush_req_i && !inval_req_i)
  end

  // Memory answers OKAY and the watermark is off, so that a pass starts only
  // for the release or the walk command of the scenario
  if (SCENARIO != 0) begin : g_done
    `KD_PROVE_ASSUME(ScenarioRspReady_M, rsp_ready_i)
    `KD_PROVE_ASSUME(ScenarioOkay_M, b_resp_i == AXI_RESP_OKAY && r_resp_i == AXI_RESP_OKAY)
    `KD_PROVE_ASSUME(ScenarioWatermark_M, watermark_i == '0)
    `KD_PROVE(ScenarioDone_A, 32'(step_q) < DONE_BY || follow_done_q)
  end

  // --------------------------------------------------------------------------
  // Memory
  // --------------------------------------------------------------------------

  // Writes are taken behind their AW and land at their B response. Reads
  // return two beats per id, possibly interleaved. Memory holds one value of
  // the tracked byte, which reads of its half must return.
  logic [      OutW-1:0] aw_ahead_q;
  logic [ AXI_WID_W-1:0] aw_id_q         [WB_ENTRIES];
  logic [      WB_W-1:0] aw_order_head_q;
  logic [      WB_W-1:0] aw_order_tail_q;
  logic [WB_ENTRIES-1:0] b_owed_q;
  logic [WB_ENTRIES-1:0] b_track_q;
  logic [           7:0] b_byte_q        [WB_ENTRIES];
  age_t                  b_age_q         [WB_ENTRIES];
  logic [  L2_MSHRS-1:0] r_owed_q;
  logic [  L2_MSHRS-1:0] r_second_q;
  logic [  L2_MSHRS-1:0] r_track_q;
  age_t                  r_age_q         [  L2_MSHRS];
  logic [           7:0] memory_byte_q;
  logic                  aw_fire;
  logic                  w_fire;
  logic                  ar_fire;
  logic                  r_fire;
  logic                  b_fire;
  logic [      WB_W-1:0] w_id;
  logic                  byte_write;
  logic [           7:0] byte_data;
  logic [ AXI_WID_W-1:0] byte_id;
  logic                  r_track_half;
  logic                  dirty_picked;
  logic [           7:0] dirty_marker;

  assign aw_ready  = aw_ready_i;
  assign w_ready   = w_ready_i;
  assign ar_ready  = ar_ready_i;
  assign b_valid   = b_valid_i;
  assign rsp_ready = rsp_ready_i;
  assign aw_fire   = aw_valid && aw_ready;
  assign w_fire    = w_valid && w_ready;
  assign ar_fire   = ar_valid && ar_ready;
  assign r_fire    = r_valid && r_ready;
  assign b_fire    = b_valid && b_ready;
  assign w_id      = WB_W'(aw_id_q[aw_order_head_q]);

  always_comb begin
    b                       = '0;
    b.id                    = AXI_WID_W'(b_id_i);
    b.resp                  = b_resp_i;
    r                       = '0;
    r.id                    = AXI_RID_W'(r_id_i);
    r.resp                  = r_resp_i;
    r.last                  = r_second_q[r_id_i];
    r.data[8*LaneInHalf+:8] = r_byte_i;
  end

  assign r_valid      = r_valid_i;
  assign r_track_half = r_track_q[r_id_i] && (r_second_q[r_id_i] == LaneUpper);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_ahead_q      <= '0;
      aw_order_head_q <= '0;
      aw_order_tail_q <= '0;
      b_owed_q        <= '0;
      b_track_q       <= '0;
      r_owed_q        <= '0;
      r_second_q      <= '0;
      r_track_q       <= '0;
      memory_byte_q   <= '0;
      for (int unsigned entry = 0; entry < WB_ENTRIES; entry++) begin
        aw_id_q[entry]  <= '0;
        b_byte_q[entry] <= '0;
        b_age_q[entry]  <= '0;
      end
      for (int unsigned entry = 0; entry < L2_MSHRS; entry++) begin
        r_age_q[entry] <= '0;
      end
    end else begin
      aw_ahead_q <= aw_ahead_q + OutW'(aw_fire) - OutW'(w_fire && w.last);
      if (aw_fire) begin
        aw_id_q[aw_order_tail_q] <= aw.id;
        aw_order_tail_q          <= aw_order_tail_q + 1'b1;
      end
      if (w_fire && w.last) begin
        aw_order_head_q <= aw_order_head_q + 1'b1;
      end
      for (int unsigned entry = 0; entry < WB_ENTRIES; entry++) begin
        if (b_fire && b_id_i == WB_W'(entry)) begin
          b_owed_q[entry]  <= 1'b0;
          b_track_q[entry] <= 1'b0;
          b_age_q[entry]   <= '0;
        end else if (b_owed_q[entry] && b_age_q[entry] != '1) begin
          b_age_q[entry] <= b_age_q[entry] + 1'b1;
        end
        if (w_fire && w.last && w_id == WB_W'(entry)) begin
          b_owed_q[entry] <= 1'b1;
        end
        if (byte_write && WB_W'(byte_id) == WB_W'(entry)) begin
          b_track_q[entry] <= 1'b1;
          b_byte_q[entry]  <= byte_data;
        end
      end
      if (b_fire && b_track_q[b_id_i]) begin
        memory_byte_q <= b_byte_q[b_id_i];
      end
      for (int unsigned entry = 0; entry < L2_MSHRS; entry++) begin
        if (r_fire && r_id_i == MSHR_W'(entry)) begin
          r_second_q[entry] <= !r_second_q[entry];
          if (r_second_q[entry]) begin
            r_owed_q[entry] <= 1'b0;
            r_age_q[entry]  <= '0;
          end
        end else if (r_owed_q[entry] && r_age_q[entry] != '1) begin
          r_age_q[entry] <= r_age_q[entry] + 1'b1;
        end
        if (ar_fire && ar.id == AXI_RID_W'(entry)) begin
          r_owed_q[entry]  <= 1'b1;
          r_track_q[entry] <= (ar.addr[PADDR_W-1:OFFSET_W] == track_line_i);
        end
      end
    end
  end

  if (PROMPT) begin : g_prompt
    `KD_PROVE_ASSUME(AwReady_M, aw_ready_i)
    `KD_PROVE_ASSUME(WReady_M, w_ready_i == (aw_ahead_q != '0))
    `KD_PROVE_ASSUME(BPrompt_M, b_owed_q == '0 || b_valid_i)
    `KD_PROVE_ASSUME(ArReady_M, ar_ready_i)
    `KD_PROVE_ASSUME(RPrompt_M, r_owed_q == '0 || r_valid_i)
  end

  `KD_PROVE_ASSUME(WBehindAw_M, !w_ready_i || aw_ahead_q != '0)
  `KD_PROVE_ASSUME(BOwed_M, !b_valid_i || b_owed_q[b_id_i])
  `KD_PROVE_ASSUME(ROwed_M, !r_valid_i || r_owed_q[r_id_i])
  `KD_PROVE_ASSUME(RTrackedByte_M, !(r_valid_i && r_track_half) || r_byte_i == memory_byte_q)
  `KD_PROVE_ASSUME(MarkerNotReset_M, marker_i != '0)

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  logic pick;

`ifdef KD_FV_ORDER

  // The request marked first and the one marked second come from one source
  // to one line, once each. Stores of the tracked byte carry the marker only
  // in the second, so a load before it cannot read the marker elsewhere.
  logic     first_open;
  logic     second_open;
  logic     first_done;
  logic     second_done;
  logic     first_pick;
  logic     second_pick;
  logic     order_first_q;
  logic     order_second_q;
  core_id_t order_src_q;

  assign first_pick  = req_valid && req_mark_i;
  assign second_pick = req_valid && req_mark2_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_first_q  <= 1'b0;
      order_second_q <= 1'b0;
      order_src_q    <= '0;
    end else begin
      if (first_pick) begin
        order_first_q <= 1'b1;
        order_src_q   <= req.src;
      end
      if (second_pick) begin
        order_second_q <= 1'b1;
      end
    end
  end

  `KD_PROVE_ASSUME(FirstOnce_M,
                   !req_mark_i || (!order_first_q && !req_mark2_i && req_addr_i == track_line_i))
  `KD_PROVE_ASSUME(
      SecondOnce_M,
      !req_mark2_i || (order_first_q && !order_second_q && req_addr_i == track_line_i && req_src_i == order_src_q))
  `KD_PROVE_ASSUME(
      MarkerOnSecond_M,
      !track_byte || ((req_byte_i == marker_i) == (req_mark2_i && req_op_i == XOP_WRITE)))

  kd_slice_order_sva u_order (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .first_pick_i (first_pick),
    .second_pick_i(second_pick),
    .track_lane_i (Lane),
    .unique_i     (1'b1),
    .req_valid_i  (req_valid),
    .req_i        (req),
    .rsp_valid_i  (rsp_valid),
    .rsp_ready_i  (rsp_ready),
    .rsp_i        (rsp),
    .write_error_i(b_fire && (b_resp_i != AXI_RESP_OKAY)),
    .first_open_o (first_open),
    .second_open_o(second_open),
    .first_done_o (first_done),
    .second_done_o(second_done)
  );

  // Each tracked request is answered once, with its own kind
  logic tracked_rsp;

  assign tracked_rsp = rsp_valid && rsp_ready && (rsp.kind != XRSP_FENCE) && (rsp.tag != '0);

  `KD_PROVE(FirstAnsweredOnce_A, !(tracked_rsp && rsp.tag[0]) || (first_open && !first_done))
  `KD_PROVE(SecondAnsweredOnce_A, !(tracked_rsp && rsp.tag[1]) || (second_open && !second_done))

  assign pick = 1'b0;

`elsif KD_FV_BOUND

  // Memory answers promptly (PROMPT set by the proof script), in any order
  // among the responses owed, and the response port is always ready
  logic [CORES-1:0] bound_open;

  `KD_PROVE_ASSUME(RspReady_M, rsp_ready_i)
  `KD_PROVE_ASSUME(NoMarks_M, !req_mark_i && !req_mark2_i)

  kd_release_bound_sva #(
    .BOUND(RELEASE_BOUND)
  ) u_release_bound (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_valid_i(req_valid),
    .req_i      (req),
    .rsp_valid_i(rsp_valid),
    .rsp_ready_i(rsp_ready),
    .rsp_i      (rsp),
    .open_o     (bound_open)
  );

  assign pick = 1'b0;

`ifdef KD_FV_CONTRACT

  // The contract under which kd_journal_bound proves the pass bound, checked
  // on the real slice
  localparam int unsigned DoneLat = 7;
  localparam int unsigned ScanLat = 4;
  localparam int unsigned WaitW = $clog2(MAINT_WAIT_MAX + 2);

  typedef logic [WaitW-1:0] wait_t;

  logic                      maint_taken;
  logic                      scan_taken;
  logic                      head_valid;
  wait_t                     wait_q;
  logic     [   DoneLat-1:0] done_line_q;
  logic     [   ScanLat-1:0] scan_line_q;
  l2_set_t                   scan_sets_q    [   ScanLat];
  logic     [WB_ENTRIES-1:0] wb_busy;
  age_t                      wb_age_q       [WB_ENTRIES];
  logic                      ack_taken_q;
  logic                      ack_waited_q;
  core_id_t                  ack_dst_q;
  logic                      ack_shown;
  logic                      ack_late_q;
  core_id_t                  ack_late_dst_q;

  assign maint_taken = u_slice.maint_valid && u_slice.maint_ready;
  assign scan_taken  = maint_taken && (u_slice.maint_op.maint inside {MAINT_SCAN_SYS,
      MAINT_SCAN_FLUSH, MAINT_SCAN_INVAL});
  assign head_valid = u_slice.u_journal.head_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q         <= '0;
      done_line_q    <= '0;
      scan_line_q    <= '0;
      ack_taken_q    <= 1'b0;
      ack_waited_q   <= 1'b0;
      ack_dst_q      <= '0;
      ack_late_q     <= 1'b0;
      ack_late_dst_q <= '0;
      for (int unsigned stage = 0; stage < ScanLat; stage++) begin
        scan_sets_q[stage] <= '0;
      end
      for (int unsigned entry = 0; entry < WB_ENTRIES; entry++) begin
        wb_age_q[entry] <= '0;
      end
    end else begin
      wait_q         <= (head_valid && !maint_taken && wait_q != '1) ? wait_q + 1'b1 : '0;
      done_line_q    <= {done_line_q[DoneLat-2:0], maint_taken};
      scan_line_q    <= {scan_line_q[ScanLat-2:0], scan_taken};
      scan_sets_q[0] <= set_of(u_slice.maint_op.addr);
      for (int unsigned stage = 1; stage < ScanLat; stage++) begin
        scan_sets_q[stage] <= scan_sets_q[stage-1];
      end
      ack_taken_q    <= u_slice.ack_valid && u_slice.ack_ready;
      ack_waited_q   <= u_slice.ack_valid && !u_slice.ack_ready;
      ack_dst_q      <= u_slice.ack.dst;
      ack_late_q     <= ack_taken_q && !ack_shown;
      ack_late_dst_q <= ack_dst_q;
      for (int unsigned entry = 0; entry < WB_ENTRIES; entry++) begin
        wb_age_q[entry] <= (wb_busy[entry] && wb_age_q[entry] != '1) ? wb_age_q[entry] + 1'b1 : '0;
      end
    end
  end

  for (genvar entry = 0; entry < WB_ENTRIES; entry++) begin : g_wb
    assign wb_busy[entry] = u_slice.wb_busy[entry];
    `KD_PROVE(ContractRetire_A, !wb_busy[entry] || 32'(wb_age_q[entry]) < RETIRE_MAX)
  end

  `KD_PROVE(ContractWait_A, !(head_valid && 32'(wait_q) >= MAINT_WAIT_MAX) || maint_taken)
  `KD_PROVE(ContractDone_A, u_slice.maint_done == done_line_q[DoneLat-1])
  `KD_PROVE(ContractScan_A, u_slice.scan_valid == scan_line_q[ScanLat-1])
  `KD_PROVE(ContractScanSet_A, !u_slice.scan_valid || u_slice.scan_set == scan_sets_q[ScanLat-1])
  `KD_PROVE(ContractAck_A, !(u_slice.ack_valid && ack_waited_q) || u_slice.ack_ready)

  // An acknowledgement taken while the queue side has the output register
  // waits one cycle in the answer register of kd_l2rspq
  assign ack_shown = rsp_valid && rsp.kind == XRSP_FENCE && rsp.dst == ack_dst_q;

  `KD_PROVE(ContractAnswer_A,
            !ack_late_q || (rsp_valid && rsp.kind == XRSP_FENCE && rsp.dst == ack_late_dst_q))

  // The write-back credits less the marked ops ahead fall by at most one per
  // cycle, which the registered credit compare of kd_journal relies on
  typedef logic signed [7:0] gap_t;

  gap_t credit_gap;
  gap_t credit_gap_q;

  assign credit_gap = gap_t'(u_slice.wb_credit_count) - gap_t'(u_slice.ops_ahead);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_gap_q <= '0;
    end else begin
      credit_gap_q <= credit_gap;
    end
  end

  `KD_PROVE(ContractCredits_A, credit_gap >= credit_gap_q - gap_t'(1))

`endif

`else

  // The store marked first is the newest store of the tracked byte. Earlier
  // stores of the byte carry other values, and no store of it follows.
  assign pick = req_valid && req_mark_i;

  `KD_PROVE_ASSUME(MarkIsTrackedStore_M, !req_mark_i || (track_byte && !dirty_picked))
  `KD_PROVE_ASSUME(MarkerOnTracked_M, !track_byte || ((req_byte_i == marker_i) == req_mark_i))
  `KD_PROVE_ASSUME(NoStoreAfterTracked_M, !(dirty_picked && track_byte))
  `KD_PROVE_ASSUME(NoSecondMark_M, !req_mark2_i)
  if (SCENARIO == 1 || SCENARIO == 2) begin : g_lead_marked
    `KD_PROVE_ASSUME(LeadMarked_M, !(req_valid && !lead_sent_q) || req_mark_i)
  end


`endif

  // The W channel view of the tracked byte feeds the memory stand-in in every
  // proof, and its checks are live only once a store is picked
  kd_dirty_once_sva u_dirty_once (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .track_line_i(track_line_i),
    .track_lane_i(Lane),
    .pick_i      (pick),
    .superseded_i(1'b0),
    .req_valid_i (req_valid),
    .req_i       (req),
    .rsp_valid_i (rsp_valid),
    .rsp_ready_i (rsp_ready),
    .rsp_i       (rsp),
    .aw_valid_i  (aw_valid),
    .aw_ready_i  (aw_ready),
    .aw_i        (aw),
    .w_valid_i   (w_valid),
    .w_ready_i   (w_ready),
    .w_i         (w),
    .flush_req_i (flush_req_i),
    .inval_req_i (inval_req_i),
    .walk_busy_i (walk_busy),
    .byte_write_o(byte_write),
    .byte_data_o (byte_data),
    .byte_id_o   (byte_id),
    .picked_o    (dirty_picked),
    .marker_o    (dirty_marker)
  );

endmodule

// ============================================================================
// kd_l2slice_sva.sv
// Slice proof properties bound into simulation
// ============================================================================

`include "kd_assert.svh"

// Checkers watch a few fields of wide port structs
/* verilator lint_off UNUSEDSIGNAL */

module kd_l2slice_sva
  import kd_pkg::*;
#(
  // Release bound in simulation, where memory answers far more slowly than
  // in the proof environment. A release that falls back to the tag walk may
  // write back every way of the slice, so the bound grows with its size.
  parameter int unsigned RELEASE_BOUND = 4000 + 4 * L2_SETS * L2_WAYS
) (
  input logic clk_i,
  input logic rst_ni,

  input logic     req_valid_i,
  input kd_xreq_t req_i,
  input logic     rsp_valid_i,
  input logic     rsp_ready_i,
  input kd_xrsp_t rsp_i,

  input logic       aw_valid_i,
  input logic       aw_ready_i,
  input kd_axi_aw_t aw_i,
  input logic       w_valid_i,
  input logic       w_ready_i,
  input kd_axi_w_t  w_i,
  input logic       b_valid_i,
  input logic       b_ready_i,
  input kd_axi_b_t  b_i,

  input logic flush_req_i,
  input logic inval_req_i,
  input logic walk_busy_i
);

  typedef logic [OFFSET_W-1:0] lane_t;

  function automatic lane_t lowest_lane(byte_mask_t be);
    lane_t lane;
    lane = '0;
    for (int index = LINE_BYTES - 1; index >= 0; index--) begin
      if (be[index]) begin
        lane = lane_t'(index);
      end
    end
    return lane;
  endfunction

  logic line_write;

  assign line_write = req_valid_i && (req_i.op inside {XOP_WRITE, XOP_ATOMIC}) && (req_i.be != '0);

  // --------------------------------------------------------------------------
  // Dirty byte written once
  // --------------------------------------------------------------------------

  // The first store the slice takes picks the tracked byte, its lowest
  // enabled lane. A later store or atomic to that byte ends the tracking,
  // since older values may then still be owed to memory.
  logic                       dirty_chosen_q;
  line_addr_t                 dirty_line_q;
  lane_t                      dirty_lane_q;
  logic                       superseded_q;
  line_addr_t                 dirty_line;
  lane_t                      dirty_lane;
  logic                       dirty_pick;
  logic                       byte_write;
  logic       [          7:0] byte_data;
  logic       [AXI_WID_W-1:0] byte_id;
  logic                       dirty_picked;
  logic       [          7:0] dirty_marker;

  assign dirty_pick = line_write && (req_i.op == XOP_WRITE) && !dirty_chosen_q;
  assign dirty_line = dirty_chosen_q ? dirty_line_q : req_i.addr;
  assign dirty_lane = dirty_chosen_q ? dirty_lane_q : lowest_lane(req_i.be);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dirty_chosen_q <= 1'b0;
      dirty_line_q   <= '0;
      dirty_lane_q   <= '0;
      superseded_q   <= 1'b0;
    end else begin
      if (dirty_pick) begin
        dirty_chosen_q <= 1'b1;
        dirty_line_q   <= dirty_line;
        dirty_lane_q   <= dirty_lane;
      end
      if (dirty_chosen_q && line_write && (req_i.addr == dirty_line_q) && req_i.be[dirty_lane_q])
      begin
        superseded_q <= 1'b1;
      end
    end
  end

  kd_dirty_once_sva u_dirty_once (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .track_line_i(dirty_line),
    .track_lane_i(dirty_lane),
    .pick_i      (dirty_pick),
    .superseded_i(superseded_q),
    .req_valid_i (req_valid_i),
    .req_i       (req_i),
    .rsp_valid_i (rsp_valid_i),
    .rsp_ready_i (rsp_ready_i),
    .rsp_i       (rsp_i),
    .aw_valid_i  (aw_valid_i),
    .aw_ready_i  (aw_ready_i),
    .aw_i        (aw_i),
    .w_valid_i   (w_valid_i),
    .w_ready_i   (w_ready_i),
    .w_i         (w_i),
    .flush_req_i (flush_req_i),
    .inval_req_i (inval_req_i),
    .walk_busy_i (walk_busy_i),
    .byte_write_o(byte_write),
    .byte_data_o (byte_data),
    .byte_id_o   (byte_id),
    .picked_o    (dirty_picked),
    .marker_o    (dirty_marker)
  );

  // --------------------------------------------------------------------------
  // Same-address order
  // --------------------------------------------------------------------------

  // Pairs of requests of one source to one line are tracked one pair at a
  // time. The next request of the source to the line is the second of the
  // pair, and any request starts a new pair once the last one is settled.
  logic       first_open;
  logic       second_open;
  logic       first_done;
  logic       second_done;
  logic       line_op;
  logic       same_pair;
  logic       pair_idle;
  logic       first_pick;
  logic       second_pick;
  core_id_t   order_src_q;
  line_addr_t order_line_q;
  lane_t      order_lane_q;
  lane_t      order_lane;

  assign line_op     = req_valid_i && (req_i.op inside {XOP_READ, XOP_WRITE, XOP_ATOMIC});
  assign same_pair   = (req_i.src == order_src_q) && (req_i.addr == order_line_q);
  assign pair_idle   = !first_open || second_done || (first_done && !second_open);
  assign second_pick = line_op && first_open && !second_open && same_pair;
  assign first_pick  = line_op && !second_pick && pair_idle;
  assign order_lane  = first_pick ? lowest_lane(req_i.be) : order_lane_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_src_q  <= '0;
      order_line_q <= '0;
      order_lane_q <= '0;
    end else if (first_pick) begin
      order_src_q  <= req_i.src;
      order_line_q <= req_i.addr;
      order_lane_q <= order_lane;
    end
  end

  kd_slice_order_sva u_order (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .first_pick_i (first_pick),
    .second_pick_i(second_pick),
    .track_lane_i (order_lane),
    .unique_i     (1'b0),
    .req_valid_i  (req_valid_i),
    .req_i        (req_i),
    .rsp_valid_i  (rsp_valid_i),
    .rsp_ready_i  (rsp_ready_i),
    .rsp_i        (rsp_i),
    .write_error_i(b_valid_i && b_ready_i && (b_i.resp != AXI_RESP_OKAY)),
    .first_open_o (first_open),
    .second_open_o(second_open),
    .first_done_o (first_done),
    .second_done_o(second_done)
  );

  // --------------------------------------------------------------------------
  // Release bound
  // --------------------------------------------------------------------------

  logic [CORES-1:0] release_open;

  kd_release_bound_sva #(
    .BOUND(RELEASE_BOUND)
  ) u_release_bound (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_valid_i(req_valid_i),
    .req_i      (req_i),
    .rsp_valid_i(rsp_valid_i),
    .rsp_ready_i(rsp_ready_i),
    .rsp_i      (rsp_i),
    .open_o     (release_open)
  );

  logic unused_sva;

  assign unused_sva = ^{byte_write, byte_data, byte_id, dirty_picked, dirty_marker, release_open};

endmodule

bind kd_l2slice kd_l2slice_sva u_proof_sva (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .req_valid_i(req_valid_i),
  .req_i      (req_i),
  .rsp_valid_i(rsp_valid_o),
  .rsp_ready_i(rsp_ready_i),
  .rsp_i      (rsp_o),
  .aw_valid_i (m_axi_aw_valid_o),
  .aw_ready_i (m_axi_aw_ready_i),
  .aw_i       (m_axi_aw_o),
  .w_valid_i  (m_axi_w_valid_o),
  .w_ready_i  (m_axi_w_ready_i),
  .w_i        (m_axi_w_o),
  .b_valid_i  (m_axi_b_valid_i),
  .b_ready_i  (m_axi_b_ready_o),
  .b_i        (m_axi_b_i),
  .flush_req_i(flush_req_i),
  .inval_req_i(inval_req_i),
  .walk_busy_i(walk_busy_o)
);

/* verilator lint_on UNUSEDSIGNAL */

// The ghost is cleared by acquires only, in the cycle they pass P3. An
// invalidate command clears the current bits too, but leaves the epoch, and
// its walk removes the lines. A current bit read in the cycle of the clear
// pulse may still be older than the acquire before it, so it is not new.
bind kd_l2slice kd_epoch_fresh_sva u_epoch_fresh_sva (
  .clk_i          (clk_i),
  .rst_ni         (rst_ni),
  .tag_we_i       (u_tag.tag_we),
  .tag_waddr_i    (u_tag.tag_waddr),
  .tag_wdata_i    (u_tag.tag_wdata),
  .fill_write_i   (u_tag.tag_we && u_tag.p4_valid_q && u_tag.p4_action_q.fill),
  .fill_way_i     (u_tag.p4_action_q.way),
  .fill_new_i     (mshr_current[u_tag.p4_action_q.cmd.id] && !clear_current),
  .clear_current_i(u_epoch.advance || u_epoch.acquire_clear),
  .epoch_i        (epoch)
);

// A way op counts toward its wait only while it has its write-back credit
bind kd_l2slice kd_maint_wait_sva u_maint_wait_sva (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .head_valid_i(u_journal.head_valid),
  .head_ready_i(u_journal.credit_ok_q || !u_journal.head_writes),
  .hold_i      (wb_hold),
  .taken_i     (maint_valid && maint_ready),
  .op_i        (maint_op),
  .done_i      (maint_done),
  .scan_valid_i(scan_valid),
  .scan_set_i  (scan_set)
);

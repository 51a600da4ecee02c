// ============================================================================
// kd_dirty_once_sva.sv
// Tracked dirty byte reaches memory once, never lost
// ============================================================================

`include "kd_assert.svh"

// Checkers watch a few fields of wide port structs
/* verilator lint_off UNUSEDSIGNAL */

module kd_dirty_once_sva
  import kd_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Tracked byte and the store picked as its newest value
  input line_addr_t                track_line_i,
  input logic       [OFFSET_W-1:0] track_lane_i,
  input logic                      pick_i,
  input logic                      superseded_i,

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

  input logic flush_req_i,
  input logic inval_req_i,
  input logic walk_busy_i,

  // Writes of the tracked byte to memory, for the environment
  output logic                 byte_write_o,
  output logic [          7:0] byte_data_o,
  output logic [AXI_WID_W-1:0] byte_id_o,
  output logic                 picked_o,
  output logic [          7:0] marker_o
);

  localparam int unsigned Depth = 8;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned HalfBytes = AXI_STRB_W;

  typedef logic [PtrW-1:0] ptr_t;

  typedef struct packed {
    logic                 track;
    logic                 upper;
    logic                 two_beats;
    logic [AXI_WID_W-1:0] id;
  } aw_info_t;

  typedef struct packed {
    logic       lower_strb;
    logic [7:0] lower_byte;
    logic       upper_strb;
    logic [7:0] upper_byte;
  } w_info_t;

  // --------------------------------------------------------------------------
  // Write bursts matched to their AW
  // --------------------------------------------------------------------------

  // W bursts follow the AW order but may come first, so each side waits in
  // its own queue and a burst is matched once both have arrived. One side is
  // always empty.
  aw_info_t                         aw_queue_q    [Depth];
  w_info_t                          w_queue_q     [Depth];
  ptr_t                             aw_head_q;
  ptr_t                             aw_tail_q;
  ptr_t                             w_head_q;
  ptr_t                             w_tail_q;
  logic                             first_strb_q;
  logic     [                  7:0] first_byte_q;
  logic                             second_beat_q;
  logic                             aw_fire;
  logic                             w_fire;
  logic                             burst_end;
  logic                             aw_waiting;
  logic                             w_waiting;
  logic                             match;
  aw_info_t                         aw_now;
  w_info_t                          w_now;
  aw_info_t                         aw_match;
  w_info_t                          w_match;
  logic                             lane_upper;
  logic     [$clog2(HalfBytes)-1:0] lane_in_half;
  logic                             beat_strb;
  logic     [                  7:0] beat_byte;

  assign aw_fire      = aw_valid_i && aw_ready_i;
  assign w_fire       = w_valid_i && w_ready_i;
  assign burst_end    = w_fire && w_i.last;
  assign lane_upper   = track_lane_i[OFFSET_W-1];
  assign lane_in_half = track_lane_i[OFFSET_W-2:0];
  assign beat_strb    = w_i.strb[lane_in_half];
  assign beat_byte    = w_i.data[8*lane_in_half+:8];
  assign aw_waiting   = (aw_head_q != aw_tail_q);
  assign w_waiting    = (w_head_q != w_tail_q);

  always_comb begin
    aw_now           = '0;
    aw_now.track     = (aw_i.addr[PADDR_W-1:OFFSET_W] == track_line_i);
    aw_now.upper     = aw_i.addr[OFFSET_W-1];
    aw_now.two_beats = (aw_i.len != '0);
    aw_now.id        = aw_i.id;
    w_now            = '0;
    if (second_beat_q) begin
      w_now.lower_strb = first_strb_q;
      w_now.lower_byte = first_byte_q;
      w_now.upper_strb = beat_strb;
      w_now.upper_byte = beat_byte;
    end else begin
      w_now.lower_strb = beat_strb;
      w_now.lower_byte = beat_byte;
    end
    aw_match = aw_waiting ? aw_queue_q[aw_head_q] : aw_now;
    w_match  = w_waiting ? w_queue_q[w_head_q] : w_now;
  end

  assign match = (aw_waiting && burst_end) || (w_waiting && aw_fire)
      || (!aw_waiting && !w_waiting && aw_fire && burst_end);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_head_q     <= '0;
      aw_tail_q     <= '0;
      w_head_q      <= '0;
      w_tail_q      <= '0;
      first_strb_q  <= 1'b0;
      first_byte_q  <= '0;
      second_beat_q <= 1'b0;
      for (int unsigned slot = 0; slot < Depth; slot++) begin
        aw_queue_q[slot] <= '0;
        w_queue_q[slot]  <= '0;
      end
    end else begin
      if (w_fire) begin
        second_beat_q <= !w_i.last;
        first_strb_q  <= beat_strb;
        first_byte_q  <= beat_byte;
      end
      if (aw_fire && !(match && !aw_waiting)) begin
        aw_queue_q[aw_tail_q] <= aw_now;
        aw_tail_q             <= aw_tail_q + 1'b1;
      end
      if (burst_end && !(match && !w_waiting)) begin
        w_queue_q[w_tail_q] <= w_now;
        w_tail_q            <= w_tail_q + 1'b1;
      end
      if (match && aw_waiting) begin
        aw_head_q <= aw_head_q + 1'b1;
      end
      if (match && w_waiting) begin
        w_head_q <= w_head_q + 1'b1;
      end
    end
  end

  // A one-beat burst carries the half named by its address
  always_comb begin
    byte_write_o = 1'b0;
    byte_data_o  = w_match.lower_byte;
    if (match && aw_match.track) begin
      if (aw_match.two_beats) begin
        byte_write_o = lane_upper ? w_match.upper_strb : w_match.lower_strb;
        byte_data_o  = lane_upper ? w_match.upper_byte : w_match.lower_byte;
      end else begin
        byte_write_o = (aw_match.upper == lane_upper) && w_match.lower_strb;
      end
    end
  end

  assign byte_id_o = aw_match.id;

  // --------------------------------------------------------------------------
  // Tracked store
  // --------------------------------------------------------------------------

  logic           picked_q;
  logic           sys_q;
  core_id_t       src_q;
  src_tag_t       tag_q;
  logic     [7:0] marker_q;
  logic           acked_q;
  logic           refused_q;
  logic           written_q;
  logic           tracking;
  logic           ack_fire;
  logic           marker_write;

  // A store answered with err has no effect, so nothing is owed for it
  assign tracking = picked_q && !superseded_i && !refused_q;
  assign ack_fire = rsp_valid_i && rsp_ready_i && (rsp_i.kind == XRSP_ACK) && picked_q
      && (rsp_i.dst == src_q) && (rsp_i.tag == tag_q);
  assign marker_write = byte_write_o && (byte_data_o == marker_q);
  assign picked_o = picked_q;
  assign marker_o = marker_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      picked_q  <= 1'b0;
      sys_q     <= 1'b0;
      src_q     <= '0;
      tag_q     <= '0;
      marker_q  <= '0;
      acked_q   <= 1'b0;
      refused_q <= 1'b0;
      written_q <= 1'b0;
    end else begin
      if (pick_i && !picked_q) begin
        picked_q <= 1'b1;
        sys_q    <= (req_i.scope == SCOPE_SYS);
        src_q    <= req_i.src;
        tag_q    <= req_i.tag;
        marker_q <= req_i.data[8*track_lane_i+:8];
      end
      if (ack_fire && !rsp_i.err) begin
        acked_q <= 1'b1;
      end
      if (ack_fire && rsp_i.err) begin
        refused_q <= 1'b1;
      end
      if (picked_q && marker_write) begin
        written_q <= 1'b1;
      end
    end
  end

  // The newest value reaches memory at most once, and once it has, no write
  // of the byte is owed to any store
  `KD_PROVE(MarkerOnce_A, !(tracking && written_q && marker_write))
  `KD_PROVE(NoWriteAfterNewest_A, !(tracking && written_q && byte_write_o))

  // --------------------------------------------------------------------------
  // Release and walk completion
  // --------------------------------------------------------------------------

  // A release or a walk command that arrives after the tracked store was
  // acknowledged must not finish before the newest value is written
  logic [CORES-1:0] rel_armed_q;
  logic             walk_armed_q;
  logic             walk_seen_q;
  logic             walk_busy_q;
  logic             rel_fire     [CORES];
  logic             rel_done     [CORES];
  logic             walk_done;

  for (genvar core = 0; core < CORES; core++) begin : g_core
    assign rel_fire[core] = req_valid_i && (req_i.op == XOP_SYS_REL)
        && (req_i.src == core_id_t'(core));
    assign rel_done[core] = rsp_valid_i && rsp_ready_i && (rsp_i.kind == XRSP_FENCE)
        && (rsp_i.dst == core_id_t'(core));

    `KD_PROVE(ReleaseWrites_A, !(tracking && rel_armed_q[core] && rel_done[core] && !written_q))
  end

  assign walk_done = walk_armed_q && walk_seen_q && walk_busy_q && !walk_busy_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_armed_q  <= '0;
      walk_armed_q <= 1'b0;
      walk_seen_q  <= 1'b0;
      walk_busy_q  <= 1'b0;
    end else begin
      walk_busy_q <= walk_busy_i;
      for (int unsigned core = 0; core < CORES; core++) begin
        if (rel_done[core]) begin
          rel_armed_q[core] <= 1'b0;
        end
        if (rel_fire[core]) begin
          rel_armed_q[core] <= sys_q && acked_q;
        end
      end
      if (walk_done) begin
        walk_armed_q <= 1'b0;
        walk_seen_q  <= 1'b0;
      end else if (walk_armed_q && walk_busy_i) begin
        walk_seen_q <= 1'b1;
      end
      if ((flush_req_i || inval_req_i) && acked_q && !walk_armed_q) begin
        walk_armed_q <= 1'b1;
        walk_seen_q  <= 1'b0;
      end
    end
  end

  `KD_PROVE(WalkWrites_A, !(tracking && walk_done && !written_q))

  // Reach of the checks, for the cover task of the proof
`ifdef FORMAL
  logic rel_checked;

  always_comb begin
    rel_checked = 1'b0;
    for (int unsigned core = 0; core < CORES; core++) begin
      rel_checked |= rel_armed_q[core] && rel_done[core];
    end
  end

  // With KD_FV_REACH each cover is stated as an assertion of its negation,
  // so that a bounded run reports the shortest trace that reaches it
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
`ifdef KD_FV_REACH
`ifndef KD_FV_REACH_LATE
      MarkerWritten_R : assert (!(tracking && marker_write));
`endif
      ReleaseChecked_R : assert (!(tracking && rel_checked));
`ifndef KD_FV_REACH_RELEASE
      WalkChecked_R : assert (!(tracking && walk_done));
`endif
`else
      MarkerWritten_C : cover (tracking && marker_write);
      ReleaseChecked_C : cover (tracking && rel_checked);
      WalkChecked_C : cover (tracking && walk_done);
`endif
    end
  end
`endif

endmodule

/* verilator lint_on UNUSEDSIGNAL */

// ============================================================================
// kd_evict_fv.sv
// Dirty byte reaches memory once through kd_evict and kd_axi
// ============================================================================

`include "kd_assert.svh"

module kd_evict_fv
  import kd_pkg::*;
#(
  // Lines the write-backs may name, enough for combining and holding
  parameter int unsigned LINES = 4
) (
  input logic clk_i,
  input logic rst_ni,

  // Tracked line and half, held constant
  input line_addr_t track_line_i,
  input logic       track_upper_i,

  // Picks the tracked store among the write-backs of the tracked line
  input logic track_pick_i,

  // Free stimulus
  input logic         alloc_valid_i,
  input kd_wb_alloc_t alloc_i,
  input line_addr_t   lookup_addr_i,
  input line_addr_t   check_addr_i,
  input logic         fwd_req_valid_i,
  input kd_fwd_req_t  fwd_req_i,
  input logic         epoch_adv_i,
  input logic         aw_ready_i,
  input logic         w_ready_i,
  input logic         b_valid_i,
  input kd_axi_b_t    b_i
);

  // The tracked store writes this value into the tracked byte, and no other
  // write-back carries it there unless it repeats the newest value.
  localparam logic [7:0] Marker = 8'ha5;
  localparam int unsigned HalfBytes = LINE_BYTES / 2;

  // One byte lane per half is tracked. Both units treat the lanes of a beat
  // alike, and only the tracked lanes stay in the model.
  localparam int unsigned LowerByte = 3;
  localparam int unsigned UpperByte = 44;
  localparam int unsigned LowerLane = LowerByte;
  localparam int unsigned UpperLane = UpperByte - HalfBytes;
  localparam int unsigned AwSlots = 2;
  localparam int unsigned CreditW = $clog2(WB_ENTRIES + 1) + 1;
  localparam logic [AXI_WID_W-1:0] MaxWriteId = AXI_WID_W'(WB_ENTRIES - 1);

  // --------------------------------------------------------------------------
  // Units under proof
  // --------------------------------------------------------------------------

  logic         alloc_credit;
  logic         lookup_hit;
  kd_wb_match_t lookup;
  logic         check_hit;
  logic         fwd_req_ready;
  logic         fwd_rsp_valid;
  kd_fill_t     fwd_rsp;
  logic         fwd_rsp_ok;
  logic         wr_req_valid;
  logic         wr_req_ready;
  kd_wr_req_t   wr_req;
  logic         wr_rsp_valid;
  kd_wr_rsp_t   wr_rsp;
  logic         busy          [WB_ENTRIES];
  logic         done_valid;
  kd_wr_rsp_t   done;
  line_addr_t   done_addr;

  logic         rd_req_ready;
  logic         fill_valid;
  kd_fill_t     fill;
  logic         rd_err_valid;
  mshr_id_t     rd_err_id;
  logic         aw_valid;
  kd_axi_aw_t   aw;
  logic         w_valid;
  kd_axi_w_t    w;
  logic         b_ready;
  logic         ar_valid;
  kd_axi_ar_t   ar;
  logic         r_ready;

  kd_evict u_evict (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .alloc_valid_i  (alloc_valid_i),
    .alloc_i        (alloc_i),
    .alloc_credit_o (alloc_credit),
    .lookup_addr_i  (lookup_addr_i),
    .lookup_hit_o   (lookup_hit),
    .lookup_o       (lookup),
    .check_addr_i   (check_addr_i),
    .check_hit_o    (check_hit),
    .fwd_req_valid_i(fwd_req_valid_i),
    .fwd_req_ready_o(fwd_req_ready),
    .fwd_req_i      (fwd_req_i),
    .fwd_rsp_valid_o(fwd_rsp_valid),
    .fwd_rsp_o      (fwd_rsp),
    .fwd_rsp_ok_o   (fwd_rsp_ok),
    .epoch_adv_i    (epoch_adv_i),
    .wr_req_valid_o (wr_req_valid),
    .wr_req_ready_i (wr_req_ready),
    .wr_req_o       (wr_req),
    .wr_rsp_valid_i (wr_rsp_valid),
    .wr_rsp_i       (wr_rsp),
    .busy_o         (busy),
    .done_valid_o   (done_valid),
    .done_o         (done),
    .done_addr_o    (done_addr)
  );

  // Reads are idle, since fills do not write memory
  kd_axi u_axi (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .rd_req_valid_i  (1'b0),
    .rd_req_ready_o  (rd_req_ready),
    .rd_req_i        ('0),
    .fill_valid_o    (fill_valid),
    .fill_ready_i    (1'b1),
    .fill_o          (fill),
    .rd_err_valid_o  (rd_err_valid),
    .rd_err_id_o     (rd_err_id),
    .wr_req_valid_i  (wr_req_valid),
    .wr_req_ready_o  (wr_req_ready),
    .wr_req_i        (wr_req),
    .wr_rsp_valid_o  (wr_rsp_valid),
    .wr_rsp_o        (wr_rsp),
    .m_axi_aw_valid_o(aw_valid),
    .m_axi_aw_ready_i(aw_ready_i),
    .m_axi_aw_o      (aw),
    .m_axi_w_valid_o (w_valid),
    .m_axi_w_ready_i (w_ready_i),
    .m_axi_w_o       (w),
    .m_axi_b_valid_i (b_valid_i),
    .m_axi_b_ready_o (b_ready),
    .m_axi_b_i       (b_i),
    .m_axi_ar_valid_o(ar_valid),
    .m_axi_ar_ready_i(1'b0),
    .m_axi_ar_o      (ar),
    .m_axi_r_valid_i (1'b0),
    .m_axi_r_ready_o (r_ready),
    .m_axi_r_i       ('0)
  );

  // --------------------------------------------------------------------------
  // Reset and constant choices
  // --------------------------------------------------------------------------

  logic       first_cycle_q = 1'b1;
  line_addr_t track_line_q;
  logic       track_upper_q;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
    track_line_q  <= track_line_i;
    track_upper_q <= track_upper_i;
  end

  always_comb begin
    assume (rst_ni == !first_cycle_q);
    if (!first_cycle_q) begin
      assume (track_line_i == track_line_q);
      assume (track_upper_i == track_upper_q);
    end
  end

  // --------------------------------------------------------------------------
  // Write-back source
  // --------------------------------------------------------------------------

  logic [CreditW-1:0] credits_q;
  logic               alloc_tracked_line;
  logic               alloc_dirty;
  logic [        7:0] alloc_byte;
  logic               track_alloc;
  logic               track_taken_q;
  logic               track_dirty_q;
  logic [        7:0] newest_q;

  assign alloc_tracked_line = alloc_valid_i && (alloc_i.addr == track_line_q);
  assign alloc_dirty = track_upper_q ? alloc_i.mask[UpperByte] : alloc_i.mask[LowerByte];
  assign alloc_byte = track_upper_q ? alloc_i.data[UpperByte*8+:8] : alloc_i.data[LowerByte*8+:8];
  assign track_alloc = alloc_tracked_line && track_pick_i && !track_taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= '0;
    end else begin
      credits_q <= credits_q + CreditW'(alloc_credit) - CreditW'(alloc_valid_i);
    end
  end

  // The slice takes a credit per write-back and never sends a clean line. A
  // full line carries the newest value in its clean bytes, and a partial one
  // carries anything there but the marker.
  `KD_PROVE_ASSUME(AllocCredit_M, !alloc_valid_i || (credits_q != '0))
  `KD_PROVE_ASSUME(AllocDirty_M, !alloc_valid_i || (alloc_i.mask != '0))
  `KD_PROVE_ASSUME(AllocFewLines_M, alloc_i.addr < line_addr_t'(LINES))
  `KD_PROVE_ASSUME(TrackFewLines_M, track_line_q < line_addr_t'(LINES))
  `KD_PROVE_ASSUME(FullCarriesNewest_M,
                   !alloc_tracked_line || !alloc_i.full || alloc_dirty || (alloc_byte == newest_q))
  `KD_PROVE_ASSUME(
      MarkerTracked_M,
      !alloc_tracked_line || track_alloc || (alloc_byte != Marker) || (alloc_i.full && !alloc_dirty))
  `KD_PROVE_ASSUME(MarkerPicked_M, !track_alloc || (alloc_byte == Marker))

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_taken_q <= 1'b0;
      track_dirty_q <= 1'b0;
    end else if (track_alloc) begin
      track_taken_q <= 1'b1;
      track_dirty_q <= alloc_dirty;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && alloc_tracked_line && alloc_dirty) begin
      newest_q <= alloc_byte;
    end
  end

  // --------------------------------------------------------------------------
  // AXI memory
  // --------------------------------------------------------------------------

  // Bursts whose W beats are owed, oldest first. W is taken only behind its
  // AW, which AXI allows. A write lands in memory when its B response is
  // given, so two writes of one line on different ids may land in either
  // order.
  logic       [   AwSlots-1:0] aw_busy_q;
  kd_axi_aw_t                  aw_q          [   AwSlots];
  logic                        aw_head_q;
  logic                        aw_tail_q;
  logic                        w_beat_q;
  logic                        aw_fire;
  logic                        w_fire;
  logic                        b_fire;
  kd_axi_aw_t                  w_burst;
  logic                        w_upper;
  logic                        w_hits_byte;
  logic                        w_lane_strobe;
  logic       [           7:0] w_byte;

  logic       [WB_ENTRIES-1:0] b_owed_q;
  logic       [WB_ENTRIES-1:0] pend_has_q;
  logic       [           7:0] pend_byte_q   [WB_ENTRIES];
  logic       [           7:0] memory_q;
  logic                        marker_sent_q;
  wb_id_t                      b_id;

  assign aw_fire = aw_valid && aw_ready_i;
  assign w_fire = w_valid && w_ready_i;
  assign b_fire = b_valid_i && b_ready;
  assign b_id = wb_id_t'(b_i.id);
  assign w_burst = aw_q[aw_head_q];
  assign w_upper = (w_burst.len == 8'd1) ? w_beat_q : w_burst.addr[OFFSET_W-1];
  assign w_hits_byte = (w_burst.addr[PADDR_W-1:OFFSET_W] == track_line_q)
      && (w_upper == track_upper_q) && w_lane_strobe;
  assign w_lane_strobe = track_upper_q ? w.strb[UpperLane] : w.strb[LowerLane];
  assign w_byte = track_upper_q ? w.data[UpperLane*8+:8] : w.data[LowerLane*8+:8];

  `KD_PROVE_ASSUME(AwRoom_M, !aw_ready_i || !aw_busy_q[aw_tail_q])
  `KD_PROVE_ASSUME(WBehindAw_M, !w_ready_i || aw_busy_q[aw_head_q])
  `KD_PROVE_ASSUME(BOwed_M, !b_valid_i || ((b_i.id <= MaxWriteId) && b_owed_q[b_id]))

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_busy_q <= '0;
      aw_head_q <= 1'b0;
      aw_tail_q <= 1'b0;
      w_beat_q  <= 1'b0;
    end else begin
      if (aw_fire) begin
        aw_busy_q[aw_tail_q] <= 1'b1;
        aw_tail_q            <= !aw_tail_q;
      end
      if (w_fire) begin
        w_beat_q <= !w.last;
        if (w.last) begin
          aw_busy_q[aw_head_q] <= 1'b0;
          aw_head_q            <= !aw_head_q;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_fire) begin
      aw_q[aw_tail_q] <= aw;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_owed_q      <= '0;
      pend_has_q    <= '0;
      marker_sent_q <= 1'b0;
    end else begin
      if (b_fire) begin
        b_owed_q[b_id]   <= 1'b0;
        pend_has_q[b_id] <= 1'b0;
      end
      if (w_fire && w.last) begin
        b_owed_q[wb_id_t'(w_burst.id)] <= 1'b1;
      end
      if (w_fire && w_hits_byte) begin
        pend_has_q[wb_id_t'(w_burst.id)] <= 1'b1;
        if (w_byte == Marker) begin
          marker_sent_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_fire && w_hits_byte) begin
      pend_byte_q[wb_id_t'(w_burst.id)] <= w_byte;
    end
    if (b_fire && pend_has_q[b_id]) begin
      memory_q <= pend_byte_q[b_id];
    end
  end

  // Memory starts with anything but the marker, and that is the newest value
  always_comb begin
    if (first_cycle_q) begin
      assume (memory_q != Marker);
      assume (newest_q == memory_q);
    end
  end

  // Writes of the tracked line between their AW and their B response
  logic [WB_ENTRIES-1:0] line_open_q;
  logic [WB_ENTRIES-1:0] line_open_after_b;
  logic                  aw_tracked;

  assign aw_tracked = aw_fire && (aw.addr[PADDR_W-1:OFFSET_W] == track_line_q);

  always_comb begin
    line_open_after_b = line_open_q;
    if (b_fire) begin
      line_open_after_b[b_id] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_open_q <= '0;
    end else begin
      line_open_q <= line_open_after_b;
      if (aw_tracked) begin
        line_open_q[wb_id_t'(aw.id)] <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  // One write of a line on AXI at a time, since two may land in either order
  `KD_PROVE(OneWritePerLine_A, !aw_tracked || (line_open_after_b == '0))

  logic drained;

  always_comb begin
    drained = (b_owed_q == '0) && (aw_busy_q == '0);
    for (int unsigned i = 0; i < WB_ENTRIES; i++) begin
      drained &= !busy[i];
    end
  end

  // The marker goes out once, only after its store and only if dirty
  `KD_PROVE(MarkerOnce_A, !(w_fire && w_hits_byte && (w_byte == Marker)) || !marker_sent_q)
  `KD_PROVE(MarkerFromStore_A,
            !(w_fire && w_hits_byte && (w_byte == Marker)) || (track_taken_q && track_dirty_q))

  // Once every write has its response, memory holds the newest store's byte
  `KD_PROVE(NewestInMemory_A, !drained || (memory_q == newest_q))

endmodule

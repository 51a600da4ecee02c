// ============================================================================
// kd_axi.sv
// AXI4 memory master of one L2 slice
// ============================================================================

`include "kd_assert.svh"

module kd_axi
  import kd_pkg::*;
(
  input  logic       clk_i,
  input  logic       rst_ni,
  input  logic       rd_req_valid_i,
  output logic       rd_req_ready_o,
  input  kd_rd_req_t rd_req_i,
  output logic       fill_valid_o,
  input  logic       fill_ready_i,
  output kd_fill_t   fill_o,
  output logic       rd_err_valid_o,
  output mshr_id_t   rd_err_id_o,
  input  logic       wr_req_valid_i,
  output logic       wr_req_ready_o,
  input  kd_wr_req_t wr_req_i,
  output logic       wr_rsp_valid_o,
  output kd_wr_rsp_t wr_rsp_o,
  output logic       m_axi_aw_valid_o,
  input  logic       m_axi_aw_ready_i,
  output kd_axi_aw_t m_axi_aw_o,
  output logic       m_axi_w_valid_o,
  input  logic       m_axi_w_ready_i,
  output kd_axi_w_t  m_axi_w_o,
  input  logic       m_axi_b_valid_i,
  output logic       m_axi_b_ready_o,
  input  kd_axi_b_t  m_axi_b_i,
  output logic       m_axi_ar_valid_o,
  input  logic       m_axi_ar_ready_i,
  output kd_axi_ar_t m_axi_ar_o,
  input  logic       m_axi_r_valid_i,
  output logic       m_axi_r_ready_o,
  input  kd_axi_r_t  m_axi_r_i
);

  localparam int unsigned ArDepth = 2;
  localparam int unsigned AwDepth = 2;
  localparam int unsigned WDepth = 2;
  localparam int unsigned FillDepth = 3;
  localparam int unsigned FillCountWidth = $clog2(FillDepth + 1);
  localparam int unsigned HalfBytes = LINE_BYTES / 2;
  localparam int unsigned HalfBits = LINE_W / 2;

  // Normal non-cacheable bufferable memory
  localparam logic [3:0] AxiCache = 4'b0011;
  localparam logic [7:0] LenOneBeat = 8'd0;
  localparam logic [7:0] LenTwoBeats = 8'd1;
  localparam paddr_t UpperHalfOffset = paddr_t'(HalfBytes);

  typedef struct packed {
    line_data_t data;
    byte_mask_t strb;
    logic       two_beats;
    logic       upper_only;
  } w_line_t;

  typedef logic [L2_MSHRS-1:0] read_vec_t;
  typedef logic [WB_ENTRIES-1:0] write_vec_t;

  // Ready outputs toward memory stay low until the first cycle out of reset
  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // ----------------------------------------------------------------------------
  // Read address
  // ----------------------------------------------------------------------------

  // AR leaves from a register. The queue behind it holds one more request,
  // and a request that finds the queue empty is loaded straight into the
  // register, so it shows on AR in the cycle after it is accepted.
  kd_axi_ar_t                       ar_push;
  kd_axi_ar_t                       ar_queued;
  logic                             ar_queued_valid;
  logic                             ar_load;
  logic                             ar_bypass;
  logic       [$clog2(ArDepth)-1:0] ar_count;

  always_comb begin
    ar_push       = '0;
    ar_push.id    = AXI_RID_W'(rd_req_i.id);
    ar_push.addr  = {rd_req_i.addr, OFFSET_W'(0)};
    ar_push.len   = LenTwoBeats;
    ar_push.size  = AXI_SIZE_BEAT;
    ar_push.burst = AXI_BURST_INCR;
    ar_push.cache = AxiCache;
  end

  assign ar_load   = !m_axi_ar_valid_o || m_axi_ar_ready_i;
  assign ar_bypass = ar_load && !ar_queued_valid;

  kd_fifo #(
    .T    (kd_axi_ar_t),
    .DEPTH(ArDepth - 1)
  ) u_ar_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (rd_req_valid_i && !ar_bypass),
    .in_ready_o (rd_req_ready_o),
    .in_data_i  (ar_push),
    .out_valid_o(ar_queued_valid),
    .out_ready_i(ar_load),
    .out_data_o (ar_queued),
    .count_o    (ar_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_axi_ar_valid_o <= 1'b0;
      m_axi_ar_o       <= '0;
    end else if (ar_load) begin
      m_axi_ar_valid_o <= ar_queued_valid || rd_req_valid_i;
      m_axi_ar_o       <= ar_queued_valid ? ar_queued : ar_push;
    end
  end

  // ----------------------------------------------------------------------------
  // Read data collection
  // ----------------------------------------------------------------------------

  // The first beat of each line waits in a RAM row named by its ID. The
  // second beat reads that row, and the two meet one cycle later.
  logic                           r_beat;
  mshr_id_t                       r_id;
  logic                           r_bad;
  logic                           r_second;
  read_vec_t                      first_seen_q;
  read_vec_t                      first_err_q;
  read_vec_t                      rd_pending_q;
  logic                           rd_accept;
  logic                           join_valid_q;
  mshr_id_t                       join_id_q;
  logic      [    AXI_DATA_W-1:0] join_beat_q;
  logic                           join_err_q;
  logic      [    AXI_DATA_W-1:0] first_beat;
  kd_fill_t                       join_fill;
  logic      [FillCountWidth-1:0] fill_count;
  logic      [FillCountWidth-1:0] fill_held;

  assign rd_accept = rd_req_valid_i && rd_req_ready_o;

  assign r_beat    = m_axi_r_valid_i && m_axi_r_ready_o;
  assign r_id      = mshr_id_t'(m_axi_r_i.id);
  assign r_bad     = (m_axi_r_i.resp != AXI_RESP_OKAY);
  assign r_second  = first_seen_q[r_id];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_seen_q <= '0;
      first_err_q  <= '0;
      rd_pending_q <= '0;
      join_valid_q <= 1'b0;
      join_id_q    <= '0;
      join_err_q   <= 1'b0;
    end else begin
      join_valid_q <= r_beat && r_second;
      if (rd_accept) begin
        rd_pending_q[rd_req_i.id] <= 1'b1;
      end
      if (r_beat) begin
        first_seen_q[r_id] <= !r_second;
        if (r_second) begin
          rd_pending_q[r_id] <= 1'b0;
          join_id_q          <= r_id;
          join_err_q         <= first_err_q[r_id] || r_bad;
        end else begin
          first_err_q[r_id] <= r_bad;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_beat && r_second) begin
      join_beat_q <= m_axi_r_i.data;
    end
  end

  kd_ram_1r1w #(
    .WIDTH(AXI_DATA_W),
    .DEPTH(L2_MSHRS)
  ) u_first_beat (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .re_i   (r_beat && r_second),
    .raddr_i(r_id),
    .rdata_o(first_beat),
    .we_i   (r_beat && !r_second),
    .waddr_i(r_id),
    .wdata_i(m_axi_r_i.data)
  );

  assign join_fill.id   = join_id_q;
  assign join_fill.data = {join_beat_q, first_beat};
  assign join_fill.err  = join_err_q;

  // ----------------------------------------------------------------------------
  // Fill queue
  // ----------------------------------------------------------------------------

  // The places are written from registered state alone, and fill_o is picked
  // by a one-hot read pointer held in flops. The late fill_ready_i only moves
  // that pointer and the place flags.
  typedef logic [FillDepth-1:0] place_vec_t;

  kd_fill_t   [FillDepth-1:0] place_q;
  place_vec_t                 place_valid_q;
  place_vec_t                 write_sel_q;
  place_vec_t                 read_sel_q;
  logic                       fill_take;

  assign fill_valid_o = (place_valid_q != '0);
  assign fill_take    = fill_valid_o && fill_ready_i;

  always_comb begin
    fill_o     = '0;
    fill_count = '0;
    for (int unsigned k = 0; k < FillDepth; k++) begin
      if (read_sel_q[k]) begin
        fill_o = fill_o | place_q[k];
      end
      fill_count = fill_count + FillCountWidth'(place_valid_q[k]);
    end
  end

  // The joined line always finds its place free, because RREADY leaves room
  // for it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      place_valid_q <= '0;
      write_sel_q   <= place_vec_t'(1);
      read_sel_q    <= place_vec_t'(1);
    end else begin
      if (join_valid_q) begin
        write_sel_q <= {write_sel_q[FillDepth-2:0], write_sel_q[FillDepth-1]};
      end
      if (fill_take) begin
        read_sel_q <= {read_sel_q[FillDepth-2:0], read_sel_q[FillDepth-1]};
      end
      place_valid_q <= (place_valid_q & ~(fill_take ? read_sel_q : '0))
          | (join_valid_q ? write_sel_q : '0);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < FillDepth; k++) begin
      if (join_valid_q && write_sel_q[k]) begin
        place_q[k] <= join_fill;
      end
    end
  end

  // RREADY is registered from the occupancy of the next cycle. A line in the
  // join stage holds its place, and the third place covers the line being
  // taken, so two last beats in a row do not lower RREADY. Both outcomes of
  // a take are worked out ahead, so the late fill_ready_i only selects one.
  logic [FillCountWidth:0] held_next;
  logic                    ready_if_kept;
  logic                    ready_if_taken;
  logic                    r_ready_q;

  assign fill_held      = FillCountWidth'(join_valid_q) + fill_count;
  assign held_next      = {1'b0, fill_held} + (FillCountWidth + 1)'(r_beat && r_second);
  assign ready_if_kept  = (held_next < (FillCountWidth + 1)'(FillDepth));
  assign ready_if_taken = (held_next < (FillCountWidth + 1)'(FillDepth + 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_ready_q <= 1'b0;
    end else begin
      r_ready_q <= fill_take ? ready_if_taken : ready_if_kept;
    end
  end

  assign m_axi_r_ready_o = r_ready_q;

  // ----------------------------------------------------------------------------
  // Read error event
  // ----------------------------------------------------------------------------

  // A read error is reported at its first failing beat. Waiting for the
  // fill would let a held-back second beat delay the log without bound.
  logic     rd_err_valid_q;
  mshr_id_t rd_err_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_err_valid_q <= 1'b0;
      rd_err_id_q    <= '0;
    end else begin
      rd_err_valid_q <= r_beat && r_bad && !(r_second && first_err_q[r_id]);
      if (r_beat) begin
        rd_err_id_q <= r_id;
      end
    end
  end

  assign rd_err_valid_o = rd_err_valid_q;
  assign rd_err_id_o    = rd_err_id_q;

  // ----------------------------------------------------------------------------
  // Write address and data
  // ----------------------------------------------------------------------------

  // AW and W run as independent queues, so W may lead or trail its AW. Both
  // leave from registers loaded in the same way as AR.
  logic                             aw_push_ready;
  logic                             w_push_ready;
  logic                             wr_accept;
  logic                             lower_dirty;
  logic                             upper_dirty;
  kd_axi_aw_t                       aw_push;
  kd_axi_aw_t                       aw_queued;
  logic                             aw_queued_valid;
  logic                             aw_load;
  logic                             aw_bypass;
  w_line_t                          w_push;
  w_line_t                          w_queued;
  w_line_t                          w_next_line;
  logic                             w_queued_valid;
  logic                             w_load;
  logic                             w_take_line;
  logic                             w_bypass;
  logic                             w_rest_valid_q;
  logic       [       HalfBits-1:0] w_rest_data_q;
  logic       [      HalfBytes-1:0] w_rest_strb_q;
  logic       [$clog2(AwDepth)-1:0] aw_count;
  logic       [ $clog2(WDepth)-1:0] w_count;
  logic                             unused_counts;

  assign wr_req_ready_o = aw_push_ready && w_push_ready;
  assign unused_counts  = ^{ar_count, aw_count, w_count};
  assign wr_accept      = wr_req_valid_i && wr_req_ready_o;

  assign lower_dirty    = (wr_req_i.strb[HalfBytes-1:0] != '0);
  assign upper_dirty    = (wr_req_i.strb[LINE_BYTES-1:HalfBytes] != '0);

  // A clean half is not sent. The single beat goes to that half's address,
  // which is an OR because the base is line aligned.
  always_comb begin
    aw_push       = '0;
    aw_push.id    = AXI_WID_W'(wr_req_i.id);
    aw_push.addr  = {wr_req_i.addr, OFFSET_W'(0)};
    aw_push.len   = (lower_dirty && upper_dirty) ? LenTwoBeats : LenOneBeat;
    aw_push.size  = AXI_SIZE_BEAT;
    aw_push.burst = AXI_BURST_INCR;
    aw_push.cache = AxiCache;
    if (!lower_dirty) begin
      aw_push.addr = aw_push.addr | UpperHalfOffset;
    end
  end

  assign w_push.data       = wr_req_i.data;
  assign w_push.strb       = wr_req_i.strb;
  assign w_push.two_beats  = lower_dirty && upper_dirty;
  assign w_push.upper_only = !lower_dirty;

  // Write address
  assign aw_load           = !m_axi_aw_valid_o || m_axi_aw_ready_i;
  assign aw_bypass         = aw_load && !aw_queued_valid;

  kd_fifo #(
    .T    (kd_axi_aw_t),
    .DEPTH(AwDepth - 1)
  ) u_aw_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (wr_accept && !aw_bypass),
    .in_ready_o (aw_push_ready),
    .in_data_i  (aw_push),
    .out_valid_o(aw_queued_valid),
    .out_ready_i(aw_load),
    .out_data_o (aw_queued),
    .count_o    (aw_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_axi_aw_valid_o <= 1'b0;
      m_axi_aw_o       <= '0;
    end else if (aw_load) begin
      m_axi_aw_valid_o <= aw_queued_valid || wr_accept;
      m_axi_aw_o       <= aw_queued_valid ? aw_queued : aw_push;
    end
  end

  // Write data. The W register holds one beat. A line of two beats leaves
  // its upper half in the rest register, which is sent before the next line.
  assign w_load      = !m_axi_w_valid_o || m_axi_w_ready_i;
  assign w_take_line = w_load && !w_rest_valid_q;
  assign w_bypass    = w_take_line && !w_queued_valid;
  assign w_next_line = w_queued_valid ? w_queued : w_push;

  kd_fifo #(
    .T    (w_line_t),
    .DEPTH(WDepth - 1)
  ) u_w_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (wr_accept && !w_bypass),
    .in_ready_o (w_push_ready),
    .in_data_i  (w_push),
    .out_valid_o(w_queued_valid),
    .out_ready_i(w_take_line),
    .out_data_o (w_queued),
    .count_o    (w_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_axi_w_valid_o <= 1'b0;
      w_rest_valid_q  <= 1'b0;
    end else if (w_load) begin
      if (w_rest_valid_q) begin
        m_axi_w_valid_o <= 1'b1;
        w_rest_valid_q  <= 1'b0;
      end else begin
        m_axi_w_valid_o <= w_queued_valid || wr_accept;
        w_rest_valid_q  <= (w_queued_valid || wr_accept) && w_next_line.two_beats;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_load) begin
      if (w_rest_valid_q) begin
        m_axi_w_o.data <= w_rest_data_q;
        m_axi_w_o.strb <= w_rest_strb_q;
        m_axi_w_o.last <= 1'b1;
      end else if (w_next_line.upper_only) begin
        m_axi_w_o.data <= w_next_line.data[LINE_W-1:HalfBits];
        m_axi_w_o.strb <= w_next_line.strb[LINE_BYTES-1:HalfBytes];
        m_axi_w_o.last <= 1'b1;
      end else begin
        m_axi_w_o.data <= w_next_line.data[HalfBits-1:0];
        m_axi_w_o.strb <= w_next_line.strb[HalfBytes-1:0];
        m_axi_w_o.last <= !w_next_line.two_beats;
      end
    end
    if (w_take_line) begin
      w_rest_data_q <= w_next_line.data[LINE_W-1:HalfBits];
      w_rest_strb_q <= w_next_line.strb[LINE_BYTES-1:HalfBytes];
    end
  end

  // ----------------------------------------------------------------------------
  // Write response
  // ----------------------------------------------------------------------------

  write_vec_t wr_pending_q;
  logic       b_beat;

  assign m_axi_b_ready_o = running_q;
  assign b_beat          = m_axi_b_valid_i && m_axi_b_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_rsp_valid_o <= 1'b0;
      wr_rsp_o       <= '0;
      wr_pending_q   <= '0;
    end else begin
      wr_rsp_valid_o <= b_beat;
      if (b_beat) begin
        wr_rsp_o.id                          <= wb_id_t'(m_axi_b_i.id);
        wr_rsp_o.err                         <= (m_axi_b_i.resp != AXI_RESP_OKAY);
        wr_pending_q[wb_id_t'(m_axi_b_i.id)] <= 1'b0;
      end
      if (wr_accept) begin
        wr_pending_q[wr_req_i.id] <= 1'b1;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------

  // Valid held until ready, payload stable meanwhile, on all five channels
  `KD_ASSERT(ArHeld_A, m_axi_ar_valid_o && !m_axi_ar_ready_i |=> m_axi_ar_valid_o && $stable
                       (m_axi_ar_o))
  `KD_ASSERT(AwHeld_A, m_axi_aw_valid_o && !m_axi_aw_ready_i |=> m_axi_aw_valid_o && $stable
                       (m_axi_aw_o))
  `KD_ASSERT(WHeld_A, m_axi_w_valid_o && !m_axi_w_ready_i |=> m_axi_w_valid_o && $stable(m_axi_w_o))
  `KD_ASSERT(RHeld_A, m_axi_r_valid_i && !m_axi_r_ready_o |=> m_axi_r_valid_i && $stable(m_axi_r_i))
  `KD_ASSERT(BHeld_A, m_axi_b_valid_i && !m_axi_b_ready_o |=> m_axi_b_valid_i && $stable(m_axi_b_i))
  `KD_ASSERT(FillHeld_A, fill_valid_o && !fill_ready_i |=> fill_valid_o && $stable(fill_o))

  // Nothing leaves while in reset. The check starts at the second edge in
  // reset because a simulation that begins with rst_ni low has seen no edge.
  logic quiet;

  assign quiet = !m_axi_ar_valid_o && !m_axi_aw_valid_o && !m_axi_w_valid_o && !m_axi_r_ready_o
      && !m_axi_b_ready_o;

  `KD_ASSERT_CLK(QuietInReset_A, !rst_ni ##1 !rst_ni |-> quiet, clk_i, 1'b1)

  // ID use
  `KD_ASSERT(ReadIdFree_A, rd_accept |-> !rd_pending_q[rd_req_i.id])
  `KD_ASSERT(ReadIdInRange_A, rd_req_valid_i |-> 32'(rd_req_i.id) < L2_MSHRS)
  `KD_ASSERT(RBeatExpected_A, r_beat |-> 32'(m_axi_r_i.id) < L2_MSHRS && rd_pending_q[r_id])
  `KD_ASSERT(RLastOnSecond_A, r_beat |-> m_axi_r_i.last == r_second)
  `KD_ASSERT(WriteIdFree_A, wr_accept |-> !wr_pending_q[wr_req_i.id])
  `KD_ASSERT(WriteHasStrobe_A, wr_req_valid_i |-> wr_req_i.strb != '0)
  `KD_ASSERT(BExpected_A,
             b_beat |-> 32'(m_axi_b_i.id) < WB_ENTRIES && wr_pending_q[wb_id_t'(m_axi_b_i.id)])
  `KD_ASSERT(FillRoom_A, join_valid_q |-> (place_valid_q & write_sel_q) == '0)
  `KD_ASSERT(FillPointers_A, $onehot(read_sel_q) && $onehot(write_sel_q))
  `KD_ASSERT(FillHeadValid_A, fill_valid_o |-> (place_valid_q & read_sel_q) != '0)
  `KD_ASSERT(RReadyRoom_A, m_axi_r_ready_o |-> fill_held < FillCountWidth'(FillDepth))

  // A queued request or a second beat always has a loaded register ahead of it
  `KD_ASSERT(ArQueuedBehind_A, ar_queued_valid |-> m_axi_ar_valid_o)
  `KD_ASSERT(AwQueuedBehind_A, aw_queued_valid |-> m_axi_aw_valid_o)
  `KD_ASSERT(WQueuedBehind_A, (w_queued_valid || w_rest_valid_q) |-> m_axi_w_valid_o)
  `KD_ASSERT(WRestIsLast_A, w_rest_valid_q |-> !m_axi_w_o.last)

endmodule

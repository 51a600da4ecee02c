// ============================================================================
// kd_l1d.sv
// Write-through L1 data cache with epoch-tagged fills
// ============================================================================

`include "kd_assert.svh"

module kd_l1d
  import kd_pkg::*;
#(
  parameter int unsigned CORE_ID = 0
) (
  input logic clk_i,
  input logic rst_ni,

  // Loads, stores and atomics from kd_scope
  input  logic         req_valid_i,
  output logic         req_ready_o,
  input  kd_core_req_t req_i,

  // Flash clear and epoch advance
  input  logic inval_valid_i,
  output logic inval_ready_o,

  // System fence messages and their acknowledgements
  input  logic     msg_valid_i,
  output logic     msg_ready_o,
  input  kd_xreq_t msg_i,
  output logic     ack_valid_o,
  output logic     ack_err_o,

  // Fence completion
  input  logic    fence_rsp_valid_i,
  output logic    fence_rsp_ready_o,
  input  req_id_t fence_rsp_id_i,
  input  logic    fence_rsp_err_i,

  // Core response
  output logic         core_rsp_valid_o,
  output kd_core_rsp_t core_rsp_o,
  output slice_id_t    rsp_slice_o,

  // Crossbar
  output logic     xreq_valid_o,
  input  logic     xreq_ready_i,
  output kd_xreq_t xreq_o,
  input  logic     xrsp_valid_i,
  input  kd_xrsp_t xrsp_i,
  output logic     xrsp_credit_o
);

  // --------------------------------------------------------------------------
  // Local types
  // --------------------------------------------------------------------------

  localparam int unsigned Rows = L1_SETS * L1_WAYS;
  localparam int unsigned RowWidth = $clog2(Rows);
  localparam int unsigned WayWidth = (L1_WAYS > 1) ? L1_WAY_W : 1;
  localparam int unsigned CountWidth = $clog2(L1_TARGETS + 1);
  localparam int unsigned XreqDepth = 4;
  localparam int unsigned XreqCountW = $clog2(XreqDepth + 1);
  localparam int unsigned XreqPtrW = $clog2(XreqDepth);

  typedef logic [L1_SET_W-1:0] set_t;
  typedef logic [WayWidth-1:0] way_t;
  typedef logic [L1_TAG_W-1:0] tag_t;
  typedef logic [RowWidth-1:0] row_t;
  typedef logic [L1_MSHR_W-1:0] mshr_idx_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef tag_t [L1_WAYS-1:0] tag_set_t;
  typedef logic [XreqPtrW-1:0] xreq_ptr_t;

  // Request fields kept by the lookup stage
  typedef struct packed {
    kd_op_e       op;
    kd_scope_e    scope;
    kd_amo_e      amo;
    kd_amo_size_e size;
    logic         amo_ok;
    req_id_t      id;
    line_addr_t   addr;
  } l1_req_t;

  // Crossbar request, control part in the queue FIFO
  typedef struct packed {
    kd_xop_e      op;
    kd_scope_e    scope;
    kd_amo_e      amo;
    kd_amo_size_e size;
    core_id_t     src;
    src_tag_t     tag;
    line_addr_t   addr;
  } l1_xctl_t;

  // Crossbar request, payload part written at acceptance
  typedef struct packed {
    byte_mask_t be;
    line_data_t data;
    amo_data_t  compare;
  } l1_xdata_t;

  // --------------------------------------------------------------------------
  // Declarations
  // --------------------------------------------------------------------------

  // Tag array and epoch
  logic         [   L1_WAYS-1:0] valid_q            [   L1_SETS];
  l1_epoch_t                     epoch_q;
  way_t                          victim_q;
  logic                          tag_re;
  set_t                          tag_raddr;
  tag_set_t                      tag_rdata;
  logic                          tag_we;
  tag_set_t                      tag_wdata;
  logic                          tag_written_q;
  set_t                          tag_written_set_q;
  tag_set_t                      tag_written_row_q;

  // Stage 1: lookup
  logic                          s1_valid_q;
  l1_req_t                       s1_req_q;
  set_t                          s1_set;
  tag_t                          s1_tag;
  logic                          s1_tag_bypass;
  tag_set_t                      s1_tags;
  logic         [   L1_WAYS-1:0] s1_way_hit;
  logic                          s1_hit;
  way_t                          s1_hit_way;
  logic                          s1_bad;
  logic                          s1_cacheable;
  logic                          s1_reject;
  logic                          s1_hit_load;
  logic                          s1_miss;
  logic                          s1_join;
  logic                          s1_alloc;
  logic                          s1_no_alloc;
  logic                          s1_evict;
  logic                          s1_send;
  logic                          s1_local;
  kd_rsp_kind_e                  s1_kind;
  kd_xop_e                       s1_xop;
  kd_l1_tag_t                    s1_xtag;
  l1_xctl_t                      s1_xreq;

  // Stage 2: local response
  logic                          s2_valid_q;
  logic                          s2_hit_q;
  kd_rsp_kind_e                  s2_kind_q;
  req_id_t                       s2_id_q;
  slice_id_t                     s2_slice_q;

  // MSHR file
  logic                          mshr_open_hit;
  logic                          mshr_open_full;
  logic                          mshr_free_valid;
  mshr_idx_t                     mshr_free_idx;
  logic                          mshr_retire_valid;
  logic                          mshr_retire_closed;
  l1_epoch_t                     mshr_retire_epoch;
  line_addr_t                    mshr_retire_addr;
  count_t                        mshr_retire_count;
  req_id_t                       mshr_retire_ids    [L1_TARGETS];
  logic                          epoch_busy;

  // Data array
  logic                          ram_req;
  logic                          ram_we;
  row_t                          ram_addr;
  line_data_t                    ram_rdata;

  // Core request ready
  logic                          req_ready_d;
  logic                          req_ready_q;

  // Crossbar request queue and register
  logic                          xq_in_ready;
  logic                          xq_valid;
  l1_xctl_t                      xq_data;
  logic         [XreqCountW-1:0] xq_count;
  logic                          xq_push;
  logic                          xq_pop;
  xreq_ptr_t                     xq_write_ptr_q;
  xreq_ptr_t                     xq_read_ptr_q;
  xreq_ptr_t                     xdata_slot;
  l1_xdata_t    [ XreqDepth-1:0] xdata_q;
  l1_xdata_t                     xdata_head;
  kd_xreq_t                      xq_head;
  logic                          xreq_take;
  logic                          msg_take;
  logic                          xreq_valid_q;
  kd_xreq_t                      xreq_q;

  // Fill and response buffer
  logic                          fill_valid;
  l1_epoch_t                     fill_epoch;
  mshr_idx_t                     fill_mshr;
  logic                          fill_err;
  line_data_t                    fill_data;
  logic                          fill_wait;
  logic                          fill_lookup;
  logic                          fill_read_q;
  logic                          fill_start;
  logic                          fill_current;
  logic                          fill_install;
  set_t                          fill_set;
  way_t                          fill_way;
  logic         [   L1_WAYS-1:0] fill_free_ways;
  logic                          fill_has_free;
  way_t                          fill_free_way;
  logic                          fill_line_present;
  logic                          drain_rsp_valid;
  logic                          drain_rsp_ready;
  kd_core_rsp_t                  drain_rsp;
  slice_id_t                     drain_slice;

  // Output
  logic                          inval_fire;
  logic                          rsp_valid_d;
  kd_core_rsp_t                  rsp_d;
  slice_id_t                     rsp_slice_d;
  logic                          rsp_valid_q;
  kd_core_rsp_t                  rsp_q;
  slice_id_t                     rsp_slice_q;

  // --------------------------------------------------------------------------
  // Request acceptance
  // --------------------------------------------------------------------------

  // Ready leaves a flop, so it is decided one cycle ahead from the state
  // of this cycle. The room check counts the lookup stage as sending and the
  // queue as not popped, which keeps it clear of xreq_ready_i. The core is
  // also held off from the second cycle of a waiting clear, for one cycle
  // before a waiting fill reads its tag row, and for one cycle when a hit
  // would take the response port from a waiting buffered response again.
  always_comb begin
    req_ready_d = (XreqCountW'(xq_count) + XreqCountW'(s1_valid_q) + 1'b1 < XreqCountW'(XreqDepth));
    if (inval_valid_i && !inval_fire) begin
      req_ready_d = 1'b0;
    end
    if (fill_wait && req_ready_q) begin
      req_ready_d = 1'b0;
    end
    if (drain_rsp_valid && s1_local && req_ready_q) begin
      req_ready_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_ready_q <= 1'b1;
    end else begin
      req_ready_q <= req_ready_d;
    end
  end

  assign req_ready_o = req_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= req_valid_i && req_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_valid_i && req_ready_o) begin
      s1_req_q.op     <= req_i.op;
      s1_req_q.scope  <= req_i.scope;
      s1_req_q.amo    <= req_i.amo;
      s1_req_q.size   <= req_i.size;
      s1_req_q.amo_ok <= amo_be_ok(req_i.be, req_i.size) && amo_op_ok(req_i.amo);
      s1_req_q.id     <= req_i.id;
      s1_req_q.addr   <= req_i.addr;
    end
  end

  // The payload goes straight into the queue slot the request will take if
  // the lookup sends it. That slot is free, because the core is held off
  // while the queue and the lookup stage together could fill it.
  assign xdata_slot = xq_push ? xq_write_ptr_q + 1'b1 : xq_write_ptr_q;

  always_ff @(posedge clk_i) begin
    if (req_valid_i && req_ready_o) begin
      xdata_q[xdata_slot].be      <= req_i.be;
      xdata_q[xdata_slot].data    <= req_i.data;
      xdata_q[xdata_slot].compare <= req_i.compare;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1: tag and MSHR lookup
  // --------------------------------------------------------------------------

  assign s1_set        = l1_set_of(s1_req_q.addr);
  assign s1_tag        = l1_tag_of(s1_req_q.addr);

  // A request accepted in the cycle of a fill install read its set while the
  // row was being written, so a lookup in the same set takes the written row.
  assign s1_tag_bypass = tag_written_q && (tag_written_set_q == s1_set);
  assign s1_tags       = s1_tag_bypass ? tag_written_row_q : tag_rdata;

  always_comb begin
    s1_hit_way = '0;
    for (int unsigned w = 0; w < L1_WAYS; w++) begin
      s1_way_hit[w] = valid_q[s1_set][w] && (s1_tags[w] == s1_tag);
      if (s1_way_hit[w]) begin
        s1_hit_way = s1_hit_way | way_t'(w);
      end
    end
  end

  assign s1_hit = (s1_way_hit != '0);

  // Malformed requests are answered here with err set and change nothing
  always_comb begin
    s1_bad = (s1_req_q.scope == SCOPE_RSVD);
    if (s1_req_q.op == OP_ATOMIC) begin
      s1_bad = s1_bad || !s1_req_q.amo_ok;
    end
  end

  // Action decode
  assign s1_cacheable = (s1_req_q.op == OP_LOAD) && (s1_req_q.scope == SCOPE_WG);
  assign s1_reject    = s1_valid_q && s1_bad;
  assign s1_hit_load  = s1_valid_q && !s1_bad && s1_cacheable && s1_hit;
  assign s1_miss      = s1_valid_q && !s1_bad && s1_cacheable && !s1_hit;
  assign s1_join      = s1_miss && mshr_open_hit && !mshr_open_full;
  assign s1_alloc     = s1_miss && !mshr_open_hit && mshr_free_valid;
  assign s1_no_alloc  = s1_miss && !s1_join && !s1_alloc;
  assign s1_evict     = s1_valid_q && !s1_bad && !s1_cacheable;
  assign s1_send      = s1_alloc || s1_no_alloc || s1_evict;
  assign s1_local     = s1_hit_load || s1_reject;

  always_comb begin
    unique case (s1_req_q.op)
      OP_STORE: begin
        s1_kind = RSP_STORE;
        s1_xop  = XOP_WRITE;
      end
      OP_ATOMIC: begin
        s1_kind = RSP_ATOMIC;
        s1_xop  = XOP_ATOMIC;
      end
      default: begin
        s1_kind = RSP_LOAD;
        s1_xop  = XOP_READ;
      end
    endcase
  end

  // Crossbar request
  always_comb begin
    s1_xtag       = '0;
    s1_xtag.fill  = s1_alloc;
    s1_xtag.epoch = epoch_q;
    s1_xtag.kind  = s1_kind;
    s1_xtag.mshr  = mshr_free_idx;
    s1_xtag.id    = s1_req_q.id;

    s1_xreq       = '0;
    s1_xreq.op    = s1_xop;
    s1_xreq.scope = s1_req_q.scope;
    s1_xreq.amo   = s1_req_q.amo;
    s1_xreq.size  = s1_req_q.size;
    s1_xreq.src   = core_id_t'(CORE_ID);
    s1_xreq.tag   = src_tag_t'(s1_xtag);
    s1_xreq.addr  = s1_req_q.addr;
  end

  kd_l1_mshr u_mshr (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .lookup_addr_i  (s1_req_q.addr),
    .epoch_i        (epoch_q),
    .open_hit_o     (mshr_open_hit),
    .open_full_o    (mshr_open_full),
    .free_valid_o   (mshr_free_valid),
    .free_idx_o     (mshr_free_idx),
    .alloc_i        (s1_alloc),
    .join_i         (s1_join),
    .close_i        (s1_evict),
    .target_id_i    (s1_req_q.id),
    .retire_i       (fill_start),
    .retire_idx_i   (fill_mshr),
    .retire_valid_o (mshr_retire_valid),
    .retire_closed_o(mshr_retire_closed),
    .retire_epoch_o (mshr_retire_epoch),
    .retire_addr_o  (mshr_retire_addr),
    .retire_count_o (mshr_retire_count),
    .retire_ids_o   (mshr_retire_ids),
    .next_epoch_i   (epoch_q + l1_epoch_t'(inval_fire ? 2 : 1)),
    .epoch_busy_o   (epoch_busy)
  );

  // --------------------------------------------------------------------------
  // Tag array, flash clear and epoch
  // --------------------------------------------------------------------------

  // Lookup, fill start and flash clear never share a cycle, so each cycle has
  // at most one writer of the tags, valid bits and MSHRs. The clear waits
  // out a fill start rather than cancel it, so that inval_valid_i does not
  // reach the MSHR retire and the drain.
  assign inval_ready_o = !s1_valid_q && !epoch_busy && !fill_read_q;
  assign inval_fire    = inval_valid_i && inval_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < L1_SETS; s++) begin
        valid_q[s] <= '0;
      end
      epoch_q  <= '0;
      victim_q <= '0;
    end else if (inval_fire) begin
      for (int unsigned s = 0; s < L1_SETS; s++) begin
        valid_q[s] <= '0;
      end
      epoch_q <= epoch_q + 1'b1;
    end else if (fill_install) begin
      valid_q[fill_set][fill_way] <= 1'b1;
      if (!fill_has_free) begin
        victim_q <= victim_q + 1'b1;
      end
    end else if (s1_evict && s1_hit) begin
      valid_q[s1_set][s1_hit_way] <= 1'b0;
    end
  end

  // Tag RAM, one row of every way per set
  assign tag_re    = req_valid_i || fill_lookup;
  assign tag_raddr = fill_lookup ? fill_set : l1_set_of(req_i.addr);
  assign tag_we    = fill_install;

  // The fill read its own row a cycle earlier, so the install writes that row
  // back with the new tag in the chosen way.
  always_comb begin
    tag_wdata           = tag_rdata;
    tag_wdata[fill_way] = l1_tag_of(mshr_retire_addr);
  end

  kd_ram_1r1w #(
    .WIDTH($bits(tag_set_t)),
    .DEPTH(L1_SETS)
  ) u_tags (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .re_i   (tag_re),
    .raddr_i(tag_raddr),
    .rdata_o(tag_rdata),
    .we_i   (tag_we),
    .waddr_i(fill_set),
    .wdata_i(tag_wdata)
  );

  // Written row, kept one cycle for the lookup bypass
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_written_q <= 1'b0;
    end else begin
      tag_written_q <= tag_we;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tag_we) begin
      tag_written_set_q <= fill_set;
      tag_written_row_q <= tag_wdata;
    end
  end

  // --------------------------------------------------------------------------
  // Data array
  // --------------------------------------------------------------------------

  assign ram_req  = s1_hit_load || fill_install;
  assign ram_we   = fill_install;
  assign ram_addr = fill_install ? row_t'({fill_set, fill_way}) : row_t'({s1_set, s1_hit_way});

  kd_ram_sp #(
    .WIDTH(LINE_W),
    .DEPTH(Rows)
  ) u_data (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (ram_req),
    .we_i   (ram_we),
    .addr_i (ram_addr),
    .wdata_i(fill_data),
    .rdata_o(ram_rdata)
  );

  // --------------------------------------------------------------------------
  // Stage 2: local responses
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_local;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_local) begin
      s2_hit_q   <= s1_hit_load;
      s2_kind_q  <= s1_kind;
      s2_id_q    <= s1_req_q.id;
      s2_slice_q <= slice_of(s1_req_q.addr);
    end
  end

  // --------------------------------------------------------------------------
  // Crossbar request queue and fence messages
  // --------------------------------------------------------------------------

  kd_fifo #(
    .T    (l1_xctl_t),
    .DEPTH(XreqDepth)
  ) u_xreq_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (s1_send),
    .in_ready_o (xq_in_ready),
    .in_data_i  (s1_xreq),
    .out_valid_o(xq_valid),
    .out_ready_i(xreq_take),
    .out_data_o (xq_data),
    .count_o    (xq_count)
  );

  assign xq_push = s1_send && xq_in_ready;
  assign xq_pop  = xq_valid && xreq_take;

  // Payload pointers, in step with the queue FIFO
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xq_write_ptr_q <= '0;
      xq_read_ptr_q  <= '0;
    end else begin
      if (xq_push) begin
        xq_write_ptr_q <= xq_write_ptr_q + 1'b1;
      end
      if (xq_pop) begin
        xq_read_ptr_q <= xq_read_ptr_q + 1'b1;
      end
    end
  end

  assign xdata_head = xdata_q[xq_read_ptr_q];

  always_comb begin
    xq_head         = '0;
    xq_head.op      = xq_data.op;
    xq_head.scope   = xq_data.scope;
    xq_head.amo     = xq_data.amo;
    xq_head.size    = xq_data.size;
    xq_head.src     = xq_data.src;
    xq_head.tag     = xq_data.tag;
    xq_head.addr    = xq_data.addr;
    xq_head.be      = xdata_head.be;
    xq_head.data    = xdata_head.data;
    xq_head.compare = xdata_head.compare;
  end

  // The request leaves from a register that xreq_ready_i only empties. A
  // fence message enters it when the queue and the register are empty, so
  // msg_ready_o does not depend on xreq_ready_i, and the queue keeps
  // priority over messages.
  assign xreq_take   = !xreq_valid_q || xreq_ready_i;
  assign msg_ready_o = !xq_valid && !xreq_valid_q;
  assign msg_take    = msg_valid_i && msg_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xreq_valid_q <= 1'b0;
    end else if (xreq_take) begin
      xreq_valid_q <= xq_valid || msg_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (xq_pop || msg_take) begin
      xreq_q <= xq_valid ? xq_head : msg_i;
    end
  end

  assign xreq_valid_o = xreq_valid_q;
  assign xreq_o       = xreq_q;

  // --------------------------------------------------------------------------
  // Response buffer and drain
  // --------------------------------------------------------------------------

  kd_l1_rspbuf #(
    .CORE_ID(CORE_ID)
  ) u_rspbuf (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .xrsp_valid_i (xrsp_valid_i),
    .xrsp_i       (xrsp_i),
    .xrsp_credit_o(xrsp_credit_o),
    .ack_valid_o  (ack_valid_o),
    .ack_err_o    (ack_err_o),
    .fill_valid_o (fill_valid),
    .fill_epoch_o (fill_epoch),
    .fill_mshr_o  (fill_mshr),
    .fill_err_o   (fill_err),
    .fill_data_o  (fill_data),
    .fill_start_i (fill_start),
    .fill_count_i (mshr_retire_count),
    .fill_ids_i   (mshr_retire_ids),
    .rsp_valid_o  (drain_rsp_valid),
    .rsp_ready_i  (drain_rsp_ready),
    .rsp_o        (drain_rsp),
    .rsp_slice_o  (drain_slice)
  );

  // Local responses first
  assign drain_rsp_ready = !s2_valid_q;

  // --------------------------------------------------------------------------
  // Fill start and install
  // --------------------------------------------------------------------------

  // A fill reads its set from the tag array in a cycle in which the core is
  // held off, which the registered ready announces one cycle ahead. It
  // starts in the next cycle, when the lookup stage is empty, so no load can
  // join its MSHR while the target list is copied out and the entry freed.
  assign fill_wait       = fill_valid && !fill_read_q;
  assign fill_lookup     = fill_wait && !req_ready_q;
  assign fill_start      = fill_read_q;
  assign fill_current    = (fill_epoch == epoch_q) && !mshr_retire_closed && !fill_err;
  assign fill_install    = fill_start && fill_current;
  assign fill_set        = l1_set_of(mshr_retire_addr);

  always_comb begin
    for (int unsigned w = 0; w < L1_WAYS; w++) begin
      fill_free_ways[w] = !valid_q[fill_set][w];
    end
  end

  kd_prio_enc #(
    .N(L1_WAYS)
  ) u_way_enc (
    .req_i  (fill_free_ways),
    .idx_o  (fill_free_way),
    .valid_o(fill_has_free)
  );

  assign fill_way = fill_has_free ? fill_free_way : victim_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_read_q <= 1'b0;
    end else begin
      fill_read_q <= fill_lookup;
    end
  end

  always_comb begin
    fill_line_present = 1'b0;
    for (int unsigned w = 0; w < L1_WAYS; w++) begin
      fill_line_present |= valid_q[fill_set][w] && (tag_rdata[w] == l1_tag_of(mshr_retire_addr));
    end
  end

  // --------------------------------------------------------------------------
  // Core response register
  // --------------------------------------------------------------------------

  assign fence_rsp_ready_o = !s2_valid_q && !drain_rsp_valid;

  always_comb begin
    rsp_valid_d = 1'b1;
    rsp_d       = '0;
    rsp_slice_d = '0;
    if (s2_valid_q) begin
      rsp_d.kind  = s2_kind_q;
      rsp_d.id    = s2_id_q;
      rsp_d.err   = !s2_hit_q;
      rsp_d.data  = s2_hit_q ? ram_rdata : '0;
      rsp_slice_d = s2_slice_q;
    end else if (drain_rsp_valid) begin
      rsp_d       = drain_rsp;
      rsp_slice_d = drain_slice;
    end else if (fence_rsp_valid_i) begin
      rsp_d.kind = RSP_FENCE;
      rsp_d.id   = fence_rsp_id_i;
      rsp_d.err  = fence_rsp_err_i;
    end else begin
      rsp_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= rsp_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_valid_d) begin
      rsp_q       <= rsp_d;
      rsp_slice_q <= rsp_slice_d;
    end
  end

  assign core_rsp_valid_o = rsp_valid_q;
  assign core_rsp_o       = rsp_q;
  assign rsp_slice_o      = rsp_slice_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  logic [5:0] s1_actions;
  logic       fence_rsp_wait;

  assign s1_actions     = {s1_reject, s1_hit_load, s1_join, s1_alloc, s1_no_alloc, s1_evict};
  assign fence_rsp_wait = fence_rsp_valid_i && !fence_rsp_ready_o;

  // Handshakes
  `KD_ASSERT(ReqHeld_A, req_valid_i && !req_ready_o |=> req_valid_i && $stable(req_i))
  `KD_ASSERT(ReqNotFence_A, req_valid_i |-> req_i.op != OP_FENCE)
  `KD_ASSERT(InvalHeld_A, inval_valid_i && !inval_ready_o |=> inval_valid_i)
  `KD_ASSERT(MsgHeld_A, msg_valid_i && !msg_ready_o |=> msg_valid_i && $stable(msg_i))
  `KD_ASSERT(FenceRspHeld_A, fence_rsp_wait |=> fence_rsp_valid_i)
  `KD_ASSERT(FenceRspStable_A, fence_rsp_wait |=> $stable({fence_rsp_id_i, fence_rsp_err_i}))
  `KD_ASSERT(XreqHeld_A, xreq_valid_o && !xreq_ready_i |=> xreq_valid_o && $stable(xreq_o))
  `KD_ASSERT(ReleaseMsgOnlyWhenIdle_A,
             msg_valid_i && msg_i.op == XOP_SYS_REL |-> !s1_valid_q && !xq_valid)
  `KD_ASSERT(MsgAfterQueue_A, msg_take |-> !xq_valid && !xreq_valid_q)

  // Queues and credits
  `KD_ASSERT(XreqNoOverflow_A, s1_send |-> xq_in_ready)
  `KD_ASSERT(XreqPointersAgree_A,
             xreq_ptr_t'(xq_write_ptr_q - xq_read_ptr_q) == xreq_ptr_t'(xq_count))
  `KD_ASSERT(XdataSlotFree_A,
             req_valid_i && req_ready_o |-> 32'(xq_count) + 32'(xq_push) < XreqDepth)
  `KD_PROVE(ReadyLeavesRoom_A, !req_ready_q || (32'(xq_count) + 1 < XreqDepth))

  // Pipeline and MSHRs
  `KD_ASSERT(OneAction_A, $onehot0(s1_actions))
  `KD_ASSERT(LookupAction_A, s1_valid_q |-> s1_actions != '0)
  `KD_ASSERT(OneWayHit_A, s1_valid_q |-> $onehot0(s1_way_hit))
  `KD_ASSERT(FillHasMshr_A, fill_start |-> mshr_retire_valid)
  `KD_ASSERT(FillEpochMatchesMshr_A, fill_start |-> fill_epoch == mshr_retire_epoch)
  `KD_ASSERT(FillLineAbsent_A, fill_install |-> !fill_line_present)
  `KD_PROVE(FillStartIdle_A, !fill_read_q || (fill_valid && !s1_valid_q))
  `KD_ASSERT(FillReadNotWritten_A, fill_lookup |-> !tag_we)
  `KD_ASSERT(FillLookupExclusive_A, fill_lookup |-> !req_ready_o)
  `KD_ASSERT(FillWaitsOneCycle_A, fill_wait && req_ready_q |=> fill_lookup)
  `KD_ASSERT(ClearNotInFillStart_A, fill_start |-> !inval_fire)

  // Responses
  `KD_ASSERT(RspHitData_A, s2_valid_q && s2_hit_q |-> s2_kind_q == RSP_LOAD)

`ifndef SYNTHESIS
  // Tags as written, to check the RAM read and its same-cycle bypass
  tag_set_t shadow_tags_q[L1_SETS];

  always_ff @(posedge clk_i) begin
    if (tag_we) begin
      shadow_tags_q[fill_set][fill_way] <= l1_tag_of(mshr_retire_addr);
    end
  end

  for (genvar w = 0; w < L1_WAYS; w++) begin : g_tag_checks
    `KD_ASSERT(LookupTagCurrent_A,
               s1_valid_q && valid_q[s1_set][w] |-> s1_tags[w] == shadow_tags_q[s1_set][w])
  end

  // Every accepted request gets one response: the count of requests without
  // a response never goes negative.
  int unsigned open_requests_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_requests_q <= 0;
    end else begin
      open_requests_q <= open_requests_q + 32'(req_valid_i && req_ready_o)
                       - 32'(rsp_valid_q && (rsp_q.kind != RSP_FENCE));
    end
  end

  `KD_ASSERT(NoExtraResponse_A, rsp_valid_q && rsp_q.kind != RSP_FENCE |-> open_requests_q != 0)
`endif

endmodule

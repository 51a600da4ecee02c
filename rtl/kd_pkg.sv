// ============================================================================
// kd_pkg.sv
// Kaduna-L2 parameters, types and address map
// ============================================================================

package kd_pkg;

  // --------------------------------------------------------------------------
  // Build configuration
  // --------------------------------------------------------------------------

  // The configuration is chosen by a define, because packed struct widths in
  // this package follow it. One RTL source serves every build. The layouts of
  // kd_mshr and kd_evict alone set KD_LAYOUT_MSHRS and KD_LAYOUT_WBS, because
  // those units at their reduced-build sizes are past one layout block.
  // verilog_format: off
`ifdef KD_CFG_FORMAL
  localparam string       CFG_NAME        = "formal";
  localparam int unsigned CORES           = 2;
  localparam int unsigned SLICES          = 2;
  localparam int unsigned L1_SETS         = 4;
  localparam int unsigned L1_WAYS         = 2;
  localparam int unsigned L1_MSHRS        = 2;
  localparam int unsigned L2_SETS         = 4;
  localparam int unsigned L2_WAYS         = 2;
  localparam int unsigned L2_MSHRS        = 4;
  localparam int unsigned L2_TARGETS      = 4;
  localparam int unsigned WB_ENTRIES      = 4;
  localparam int unsigned JOURNAL_DEPTH   = 4;
  localparam int unsigned EPOCH_W         = 2;
  localparam int unsigned L1_EPOCH_W      = 2;
`elsif KD_CFG_REDUCED
  localparam string       CFG_NAME        = "reduced";
  localparam int unsigned CORES           = 1;
  localparam int unsigned SLICES          = 1;
  localparam int unsigned L1_SETS         = 64;
  localparam int unsigned L1_WAYS         = 4;
  localparam int unsigned L1_MSHRS        = 16;
  localparam int unsigned L2_SETS         = 64;
  localparam int unsigned L2_WAYS         = 16;
`ifdef KD_LAYOUT_MSHRS
  localparam int unsigned L2_MSHRS        = `KD_LAYOUT_MSHRS;
`else
  localparam int unsigned L2_MSHRS        = 48;
`endif
  localparam int unsigned L2_TARGETS      = 8;
`ifdef KD_LAYOUT_WBS
  localparam int unsigned WB_ENTRIES      = `KD_LAYOUT_WBS;
`else
  localparam int unsigned WB_ENTRIES      = 32;
`endif
  localparam int unsigned JOURNAL_DEPTH   = 1024;
  localparam int unsigned EPOCH_W         = 4;
  localparam int unsigned L1_EPOCH_W      = 4;
`else
  localparam string       CFG_NAME        = "full";
  localparam int unsigned CORES           = 8;
  localparam int unsigned SLICES          = 4;
  localparam int unsigned L1_SETS         = 64;
  localparam int unsigned L1_WAYS         = 4;
  localparam int unsigned L1_MSHRS        = 16;
  localparam int unsigned L2_SETS         = 512;
  localparam int unsigned L2_WAYS         = 16;
  localparam int unsigned L2_MSHRS        = 48;
  localparam int unsigned L2_TARGETS      = 8;
  localparam int unsigned WB_ENTRIES      = 32;
  localparam int unsigned JOURNAL_DEPTH   = 1024;
  localparam int unsigned EPOCH_W         = 4;
  localparam int unsigned L1_EPOCH_W      = 4;
`endif

  // --------------------------------------------------------------------------
  // Fixed sizes
  // --------------------------------------------------------------------------

  localparam int unsigned PADDR_W         = 40;
  localparam int unsigned LINE_BYTES      = 64;
  localparam int unsigned OFFSET_W        = 6;
  localparam int unsigned LINE_ADDR_W     = PADDR_W - OFFSET_W;
  localparam int unsigned LINE_W          = LINE_BYTES * 8;
  localparam int unsigned REQ_ID_W        = 8;
  localparam int unsigned L1_TARGETS      = 4;
  localparam int unsigned L1_RSP_DEPTH    = 8;
  localparam int unsigned XBAR_IN_DEPTH   = 8;
  localparam int unsigned INGRESS_DEPTH   = 16;
  localparam int unsigned SCOPE_CNT_MAX   = 63;
  localparam int unsigned AMO_W           = 64;

  // AXI4 master, one per slice
  localparam int unsigned AXI_DATA_W      = 256;
  localparam int unsigned AXI_STRB_W      = AXI_DATA_W / 8;
  localparam int unsigned AXI_BEATS       = LINE_W / AXI_DATA_W;
  localparam int unsigned AXI_RID_W       = 6;
  localparam int unsigned AXI_WID_W       = 5;
  localparam logic [2:0]  AXI_SIZE_BEAT   = 3'd5;
  localparam logic [1:0]  AXI_BURST_INCR  = 2'b01;
  localparam logic [1:0]  AXI_RESP_OKAY   = 2'b00;
  localparam logic [1:0]  AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0]  AXI_RESP_DECERR = 2'b11;

  // APB4 slave
  localparam int unsigned APB_ADDR_W      = 12;
  localparam int unsigned APB_DATA_W      = 32;
  localparam int unsigned COUNTER_W       = 48;

  // --------------------------------------------------------------------------
  // Derived widths
  // --------------------------------------------------------------------------

  localparam int unsigned SLICE_BITS      = $clog2(SLICES);
  localparam int unsigned SLICE_W         = (SLICES > 1) ? SLICE_BITS : 1;
  localparam int unsigned CORE_W          = (CORES > 1) ? $clog2(CORES) : 1;
  localparam int unsigned L1_SET_W        = $clog2(L1_SETS);
  localparam int unsigned L1_WAY_W        = $clog2(L1_WAYS);
  localparam int unsigned L1_MSHR_W       = $clog2(L1_MSHRS);
  localparam int unsigned L1_TAG_W        = LINE_ADDR_W - L1_SET_W;
  localparam int unsigned L2_SET_W        = $clog2(L2_SETS);
  localparam int unsigned L2_WAY_W        = $clog2(L2_WAYS);
  localparam int unsigned L2_TAG_W        = LINE_ADDR_W - SLICE_BITS - L2_SET_W;
  localparam int unsigned MSHR_W          = $clog2(L2_MSHRS);
  localparam int unsigned TARGET_W        = $clog2(L2_TARGETS);
  localparam int unsigned WB_W            = $clog2(WB_ENTRIES);
  localparam int unsigned JOURNAL_W       = $clog2(JOURNAL_DEPTH);
  localparam int unsigned SRC_TAG_W       = 24;
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Basic types
  // --------------------------------------------------------------------------

  // verilog_format: off
  typedef logic [PADDR_W-1:0]     paddr_t;
  typedef logic [LINE_ADDR_W-1:0] line_addr_t;
  typedef logic [LINE_W-1:0]      line_data_t;
  typedef logic [LINE_BYTES-1:0]  byte_mask_t;
  typedef logic [AMO_W-1:0]       amo_data_t;
  typedef logic [REQ_ID_W-1:0]    req_id_t;
  typedef logic [CORE_W-1:0]      core_id_t;
  typedef logic [SLICE_W-1:0]     slice_id_t;
  typedef logic [SRC_TAG_W-1:0]   src_tag_t;
  typedef logic [L1_EPOCH_W-1:0]  l1_epoch_t;
  typedef logic [L2_SET_W-1:0]    l2_set_t;
  typedef logic [L2_WAY_W-1:0]    l2_way_t;
  typedef logic [L2_TAG_W-1:0]    l2_tag_t;
  typedef logic [EPOCH_W-1:0]     epoch_t;
  typedef logic [MSHR_W-1:0]      mshr_id_t;
  typedef logic [WB_W-1:0]        wb_id_t;
  typedef logic [JOURNAL_W:0]     journal_count_t;
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Request encodings
  // --------------------------------------------------------------------------

  typedef enum logic [1:0] {
    OP_LOAD   = 2'd0,
    OP_STORE  = 2'd1,
    OP_ATOMIC = 2'd2,
    OP_FENCE  = 2'd3
  } kd_op_e;

  typedef enum logic [1:0] {
    SCOPE_WG   = 2'd0,
    SCOPE_DEV  = 2'd1,
    SCOPE_SYS  = 2'd2,
    SCOPE_RSVD = 2'd3
  } kd_scope_e;

  typedef enum logic [1:0] {
    FENCE_RSVD   = 2'd0,
    FENCE_ACQ    = 2'd1,
    FENCE_REL    = 2'd2,
    FENCE_ACQREL = 2'd3
  } kd_fence_e;

  typedef enum logic [3:0] {
    AMO_ADD  = 4'd0,
    AMO_AND  = 4'd1,
    AMO_OR   = 4'd2,
    AMO_XOR  = 4'd3,
    AMO_SMIN = 4'd4,
    AMO_SMAX = 4'd5,
    AMO_UMIN = 4'd6,
    AMO_UMAX = 4'd7,
    AMO_XCHG = 4'd8,
    AMO_CAS  = 4'd9
  } kd_amo_e;

  typedef enum logic {
    AMO_SIZE_32 = 1'b0,
    AMO_SIZE_64 = 1'b1
  } kd_amo_size_e;

  typedef enum logic [1:0] {
    RSP_LOAD   = 2'd0,
    RSP_STORE  = 2'd1,
    RSP_ATOMIC = 2'd2,
    RSP_FENCE  = 2'd3
  } kd_rsp_kind_e;

  // --------------------------------------------------------------------------
  // Core port
  // --------------------------------------------------------------------------

  // An atomic's byte enable selects its aligned 4 or 8 bytes. The operand sits
  // in data at those byte lanes, and compare holds the CAS compare value.
  typedef struct packed {
    kd_op_e       op;
    kd_scope_e    scope;
    kd_fence_e    fence;
    kd_amo_e      amo;
    kd_amo_size_e size;
    req_id_t      id;
    line_addr_t   addr;
    byte_mask_t   be;
    line_data_t   data;
    amo_data_t    compare;
  } kd_core_req_t;

  typedef struct packed {
    kd_rsp_kind_e kind;
    req_id_t      id;
    logic         err;
    line_data_t   data;
  } kd_core_rsp_t;

  // --------------------------------------------------------------------------
  // Crossbar messages
  // --------------------------------------------------------------------------

  typedef enum logic [2:0] {
    XOP_READ    = 3'd0,
    XOP_WRITE   = 3'd1,
    XOP_ATOMIC  = 3'd2,
    XOP_SYS_REL = 3'd3,
    XOP_SYS_ACQ = 3'd4
  } kd_xop_e;

  typedef enum logic [1:0] {
    XRSP_DATA  = 2'd0,
    XRSP_ACK   = 2'd1,
    XRSP_FENCE = 2'd2
  } kd_xrsp_kind_e;

  // The source tag is opaque to the crossbar and the slice and returns
  // unchanged with the response. A system fence message names its slice in
  // the low address bits instead of hashing.
  typedef struct packed {
    kd_xop_e      op;
    kd_scope_e    scope;
    kd_amo_e      amo;
    kd_amo_size_e size;
    core_id_t     src;
    src_tag_t     tag;
    line_addr_t   addr;
    byte_mask_t   be;
    line_data_t   data;
    amo_data_t    compare;
  } kd_xreq_t;

  typedef struct packed {
    kd_xrsp_kind_e kind;
    core_id_t      dst;
    slice_id_t     src;
    src_tag_t      tag;
    logic          err;
    line_data_t    data;
  } kd_xrsp_t;

  // Low bits of the L1 source tag, the rest sent as zero. The layout is
  // shared by kd_l1d and its response buffer only.
  typedef struct packed {
    logic                 fill;
    l1_epoch_t            epoch;
    kd_rsp_kind_e         kind;
    logic [L1_MSHR_W-1:0] mshr;
    req_id_t              id;
  } kd_l1_tag_t;

  // --------------------------------------------------------------------------
  // AXI4 channels
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic [AXI_WID_W-1:0] id;
    paddr_t               addr;
    logic [7:0]           len;
    logic [2:0]           size;
    logic [1:0]           burst;
    logic                 lock;
    logic [3:0]           cache;
    logic [2:0]           prot;
    logic [3:0]           qos;
  } kd_axi_aw_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } kd_axi_w_t;

  typedef struct packed {
    logic [AXI_WID_W-1:0] id;
    logic [1:0]           resp;
  } kd_axi_b_t;

  typedef struct packed {
    logic [AXI_RID_W-1:0] id;
    paddr_t               addr;
    logic [7:0]           len;
    logic [2:0]           size;
    logic [1:0]           burst;
    logic                 lock;
    logic [3:0]           cache;
    logic [2:0]           prot;
    logic [3:0]           qos;
  } kd_axi_ar_t;

  typedef struct packed {
    logic [AXI_RID_W-1:0]  id;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0]            resp;
    logic                  last;
  } kd_axi_r_t;

  // --------------------------------------------------------------------------
  // Far-atomic channel
  // --------------------------------------------------------------------------

  typedef struct packed {
    mshr_id_t     id;
    paddr_t       addr;
    kd_amo_e      amo;
    kd_amo_size_e size;
    amo_data_t    operand;
    amo_data_t    compare;
  } kd_far_req_t;

  typedef struct packed {
    mshr_id_t  id;
    amo_data_t data;
    logic      err;
  } kd_far_rsp_t;

  // --------------------------------------------------------------------------
  // APB4
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic                    psel;
    logic                    penable;
    logic                    pwrite;
    logic [APB_ADDR_W-1:0]   paddr;
    logic [2:0]              pprot;
    logic [APB_DATA_W-1:0]   pwdata;
    logic [APB_DATA_W/8-1:0] pstrb;
  } kd_apb_req_t;

  typedef struct packed {
    logic [APB_DATA_W-1:0] prdata;
    logic                  pready;
    logic                  pslverr;
  } kd_apb_rsp_t;

  // --------------------------------------------------------------------------
  // L2 line state
  // --------------------------------------------------------------------------

  typedef struct packed {
    l2_tag_t tag;
    logic    valid;
    logic    full;
    logic    sys;
    logic    dirty;
    logic    journaled;
    epoch_t  epoch;
  } kd_l2_tag_entry_t;

  // --------------------------------------------------------------------------
  // Slice-internal messages
  // --------------------------------------------------------------------------

  // MSHR target; store data, byte enable and compare value are held in the
  // target payload array beside it
  typedef struct packed {
    kd_xop_e      op;
    kd_scope_e    scope;
    kd_amo_e      amo;
    kd_amo_size_e size;
    core_id_t     src;
    src_tag_t     tag;
    logic         refetch;
  } kd_mshr_target_t;

  // MSHR to kd_axi
  typedef struct packed {
    mshr_id_t   id;
    line_addr_t addr;
  } kd_rd_req_t;

  // kd_axi or forward to the fill op source
  typedef struct packed {
    mshr_id_t   id;
    line_data_t data;
    logic       err;
  } kd_fill_t;

  // Pipeline to kd_evict
  typedef struct packed {
    line_addr_t addr;
    line_data_t data;
    byte_mask_t mask;
    logic       full;
    logic       sys;
  } kd_wb_alloc_t;

  // kd_evict to kd_axi
  typedef struct packed {
    wb_id_t     id;
    line_addr_t addr;
    line_data_t data;
    byte_mask_t strb;
  } kd_wr_req_t;

  // kd_axi write response, and kd_evict entry retirement
  typedef struct packed {
    wb_id_t id;
    logic   err;
  } kd_wr_rsp_t;

  // State of the youngest write-back entry that holds a line
  typedef struct packed {
    wb_id_t id;
    logic   full;
    logic   sys;
    logic   current;
    logic   issued;
  } kd_wb_match_t;

  // MSHR forward request to kd_evict (sys marks a system-scope request)
  typedef struct packed {
    mshr_id_t   mshr;
    wb_id_t     id;
    line_addr_t addr;
    logic       sys;
  } kd_fwd_req_t;

  // --------------------------------------------------------------------------
  // Register map (byte offsets)
  // --------------------------------------------------------------------------

  // verilog_format: off
  localparam logic [APB_ADDR_W-1:0] CSR_ID           = 12'h000;
  localparam logic [APB_ADDR_W-1:0] CSR_CTRL         = 12'h004;
  localparam logic [APB_ADDR_W-1:0] CSR_STATUS       = 12'h008;
  localparam logic [APB_ADDR_W-1:0] CSR_JOURNAL_LIM  = 12'h010;
  localparam logic [APB_ADDR_W-1:0] CSR_JOURNAL_WMK  = 12'h014;
  localparam logic [APB_ADDR_W-1:0] CSR_ERR_STATUS   = 12'h020;
  localparam logic [APB_ADDR_W-1:0] CSR_ERR_ADDR_LO  = 12'h024;
  localparam logic [APB_ADDR_W-1:0] CSR_ERR_ADDR_HI  = 12'h028;
  localparam logic [APB_ADDR_W-1:0] CSR_IRQ_ENABLE   = 12'h02c;
  localparam logic [APB_ADDR_W-1:0] CSR_REL_COUNT    = 12'h040;
  localparam logic [APB_ADDR_W-1:0] CSR_REL_TOTAL    = 12'h048;
  localparam logic [APB_ADDR_W-1:0] CSR_REL_MAX      = 12'h050;
  localparam logic [APB_ADDR_W-1:0] CSR_SLICE_BASE   = 12'h100;
  localparam logic [APB_ADDR_W-1:0] CSR_SLICE_STRIDE = 12'h020;
  localparam logic [APB_ADDR_W-1:0] CSR_SLICE_HITS   = 12'h000;
  localparam logic [APB_ADDR_W-1:0] CSR_SLICE_MISSES = 12'h008;
  localparam logic [APB_ADDR_W-1:0] CSR_SLICE_WBS    = 12'h010;
  localparam logic [31:0]           CSR_ID_VALUE     = 32'h4b44_0100;
  // verilog_format: on

  // Error kinds, one sticky status bit each
  typedef enum logic [2:0] {
    ERR_RRESP   = 3'd0,
    ERR_BRESP   = 3'd1,
    ERR_FAR     = 3'd2,
    ERR_REQUEST = 3'd3
  } kd_err_e;

  localparam int unsigned ERR_KINDS = 4;

  // --------------------------------------------------------------------------
  // Address map
  // --------------------------------------------------------------------------

  // Each function reads only the address bits it needs
  /* verilator lint_off UNUSEDSIGNAL */

  // XOR of the line address folded SLICE_BITS at a time
  function automatic slice_id_t slice_fold(line_addr_t line);
    slice_id_t folded;
    folded = '0;
    if (SLICE_BITS > 0) begin
      for (int unsigned lsb = 0; lsb < LINE_ADDR_W; lsb += SLICE_BITS) begin
        folded ^= slice_id_t'(line >> lsb);
      end
    end
    return folded;
  endfunction

  function automatic slice_id_t slice_of(line_addr_t line);
    return slice_fold(line);
  endfunction

  // XOR of the tag folded L2_SET_W bits at a time
  function automatic l2_set_t set_fold(l2_tag_t tag);
    l2_set_t folded;
    folded = '0;
    for (int unsigned lsb = 0; lsb < L2_TAG_W; lsb += L2_SET_W) begin
      folded ^= l2_set_t'(tag >> lsb);
    end
    return folded;
  endfunction

  function automatic l2_tag_t tag_of(line_addr_t line);
    return l2_tag_t'(line >> (SLICE_BITS + L2_SET_W));
  endfunction

  // The tag is folded into the set index because GPU buffers are often
  // aligned on large powers of two, and streams through such buffers would
  // otherwise meet in one set of every slice at once.
  function automatic l2_set_t set_of(line_addr_t line);
    return l2_set_t'(line >> SLICE_BITS) ^ set_fold(tag_of(line));
  endfunction

  // The slice bits are not stored: they follow from the slice number and the
  // XOR of every bit above them. Folding the tag out of the set index again
  // gives the set bits.
  function automatic line_addr_t line_of(slice_id_t slice, l2_set_t set, l2_tag_t tag);
    l2_set_t    set_bits;
    line_addr_t upper;
    line_addr_t line;
    set_bits = set ^ set_fold(tag);
    upper = (line_addr_t'(tag) << (SLICE_BITS + L2_SET_W)) | (line_addr_t'(set_bits) << SLICE_BITS);
    line = upper;
    if (SLICE_BITS > 0) begin
      line = upper | line_addr_t'(slice_id_t'(slice ^ slice_fold(upper)));
    end
    return line;
  endfunction

  // Destination slice of a crossbar request
  function automatic slice_id_t xreq_slice(kd_xreq_t req);
    slice_id_t slice;
    if (req.op == XOP_SYS_REL || req.op == XOP_SYS_ACQ) begin
      slice = slice_id_t'(req.addr);
    end else begin
      slice = slice_of(req.addr);
    end
    if (SLICE_BITS == 0) begin
      slice = '0;
    end
    return slice;
  endfunction

  function automatic logic [L1_SET_W-1:0] l1_set_of(line_addr_t line);
    return line[L1_SET_W-1:0];
  endfunction

  function automatic logic [L1_TAG_W-1:0] l1_tag_of(line_addr_t line);
    return line[LINE_ADDR_W-1:L1_SET_W];
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // Atomic operand checks
  // --------------------------------------------------------------------------

  // An atomic's byte enable must be one aligned group of 4 or 8 bytes
  function automatic logic amo_be_ok(byte_mask_t be, kd_amo_size_e size);
    logic ok;
    ok = 1'b0;
    if (size == AMO_SIZE_32) begin
      for (int unsigned word = 0; word < LINE_BYTES / 4; word++) begin
        ok |= (be == (byte_mask_t'(4'hf) << (word * 4)));
      end
    end else begin
      for (int unsigned word = 0; word < LINE_BYTES / 8; word++) begin
        ok |= (be == (byte_mask_t'(8'hff) << (word * 8)));
      end
    end
    return ok;
  endfunction

  function automatic logic amo_op_ok(kd_amo_e amo);
    return amo inside {AMO_ADD, AMO_AND, AMO_OR, AMO_XOR, AMO_SMIN, AMO_SMAX,
                       AMO_UMIN, AMO_UMAX, AMO_XCHG, AMO_CAS};
  endfunction

endpackage

// ============================================================================
// kd_l2_pkg.sv
// L2 slice internal types and replacement functions
// ============================================================================

package kd_l2_pkg;

  import kd_pkg::*;

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------

  // verilog_format: off
  localparam int unsigned BANKS          = 4;
  localparam int unsigned BANK_W         = $clog2(BANKS);
  localparam int unsigned BANK_ROWS      = L2_SETS * L2_WAYS / BANKS;
  localparam int unsigned ROW_W          = $clog2(BANK_ROWS);
  localparam int unsigned ENTRY_W        = $bits(kd_l2_tag_entry_t);
  localparam int unsigned TAG_ROW_W      = L2_WAYS * ENTRY_W;
  localparam int unsigned PLRU_W         = L2_WAYS - 1;
  localparam int unsigned SET_ROW_W      = TAG_ROW_W + PLRU_W;
  localparam int unsigned PLRU_LEVELS    = L2_WAY_W;
  localparam int unsigned SLOT_W         = $clog2(INGRESS_DEPTH);
  localparam int unsigned COUNT_W        = TARGET_W + 1;
  localparam int unsigned PAYLOAD_ROWS   = L2_MSHRS * L2_TARGETS;
  localparam int unsigned PAYLOAD_ADDR_W = $clog2(PAYLOAD_ROWS);
  localparam int unsigned RSP_DEPTH      = 16;
  localparam int unsigned RSP_COUNT_W    = $clog2(RSP_DEPTH + 1);
  localparam int unsigned MAINT_WAIT     = 8;
  localparam int unsigned URGENT_WAIT    = (L2_TARGETS > 4) ? L2_TARGETS - 1 : 3;
  localparam int unsigned MAINT_WAIT_W   = $clog2(MAINT_WAIT + 1);
  // verilog_format: on

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [PLRU_W-1:0] plru_t;
  typedef logic [L2_WAYS-1:0] way_vec_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [TARGET_W-1:0] target_idx_t;
  typedef logic [COUNT_W-1:0] target_count_t;
  typedef logic [L2_MSHRS-1:0] mshr_vec_t;
  typedef logic [1:0] ops_ahead_t;
  typedef logic [RSP_COUNT_W-1:0] rsp_count_t;

  typedef kd_l2_tag_entry_t [L2_WAYS-1:0] tag_row_t;

  // --------------------------------------------------------------------------
  // Pipeline op
  // --------------------------------------------------------------------------

  // Sources in the priority order of the specification, section 5.2. Far
  // results come from kd_atomic, maintenance ops from kd_journal (release
  // drains and walks), and scrub ops and the delayed advance from kd_epoch.
  typedef enum logic [2:0] {
    SOURCE_CORE   = 3'd0,
    SOURCE_FILL   = 3'd1,
    SOURCE_TARGET = 3'd2,
    SOURCE_FAR    = 3'd3,
    SOURCE_MAINT  = 3'd4,
    SOURCE_SCRUB  = 3'd5,
    SOURCE_EPOCH  = 3'd6
  } kd_l2_source_e;

  // Maintenance op kinds. A way op names one set and way, from the journal or
  // from a scan, and a scan op names one set of a walk. The suffix gives the
  // lines written back: S and dirty, any dirty, or any dirty and then
  // invalidated.
  typedef enum logic [2:0] {
    MAINT_DRAIN      = 3'd0,
    MAINT_FLUSH      = 3'd1,
    MAINT_INVAL      = 3'd2,
    MAINT_SCAN_SYS   = 3'd3,
    MAINT_SCAN_FLUSH = 3'd4,
    MAINT_SCAN_INVAL = 3'd5
  } kd_l2_maint_e;

  // Requester of one response
  typedef struct packed {
    core_id_t src;
    src_tag_t tag;
  } kd_l2_dest_t;

  // Fill ops carry the MSHR index and memory data. Re-issued targets carry the
  // MSHR index and their own request fields. Maintenance and scrub ops carry
  // the set in addr (tag bits zero) and, where they name one, the way. The
  // source forms set, credits and bank_write before its offer register, so
  // that P0 decides from flops. A fill's credits are its leading loads, and
  // dest holds their requesters in list order (zero in every other op).
  typedef struct packed {
    kd_l2_source_e                source;
    l2_set_t                      set;
    target_count_t                credits;
    logic                         bank_write;
    kd_l2_maint_e                 maint;
    l2_way_t                      way;
    kd_xop_e                      op;
    kd_scope_e                    scope;
    kd_amo_e                      amo;
    kd_amo_size_e                 size;
    core_id_t                     src;
    src_tag_t                     tag;
    line_addr_t                   addr;
    byte_mask_t                   be;
    line_data_t                   data;
    amo_data_t                    compare;
    mshr_id_t                     mshr;
    logic                         refetch;
    logic                         err;
    slot_t                        slot;
    kd_l2_dest_t [L2_TARGETS-1:0] dest;
  } kd_l2_op_t;

  // --------------------------------------------------------------------------
  // MSHR view and commands
  // --------------------------------------------------------------------------

  // Store data, byte enable and compare value of one target
  typedef struct packed {
    line_data_t data;
    byte_mask_t be;
    amo_data_t  compare;
  } kd_mshr_payload_t;

  typedef struct packed {
    l2_way_t       way;
    logic          sys;
    logic          fresh_sys;
    byte_mask_t    merge_mask;
    target_idx_t   head;
    target_count_t tail;
  } kd_mshr_info_t;

  // MSHR_FAR starts the far sequence of a system atomic at the head of a
  // list, MSHR_FAR_DONE ends it, and MSHR_RETRY hands a re-issued target back
  // to its entry unchanged.
  typedef enum logic [3:0] {
    MSHR_NONE     = 4'd0,
    MSHR_ALLOC    = 4'd1,
    MSHR_JOIN     = 4'd2,
    MSHR_FILL     = 4'd3,
    MSHR_POP      = 4'd4,
    MSHR_REFETCH  = 4'd5,
    MSHR_FAR      = 4'd6,
    MSHR_FAR_DONE = 4'd7,
    MSHR_RETRY    = 4'd8
  } kd_mshr_cmd_e;

  // fwd_plain and fwd_sys say whether the write-back entry seen at allocation
  // may be forwarded to a request below system scope and at system scope. An
  // allocation with far_atomic set starts the far sequence instead of a read, and
  // mask_known then says that no write-back of the line is in the data stage.
  typedef struct packed {
    kd_mshr_cmd_e     cmd;
    mshr_id_t         id;
    line_addr_t       addr;
    l2_way_t          way;
    logic             sys;
    logic             far_atomic;
    logic             mask_known;
    logic             fwd_plain;
    logic             fwd_sys;
    wb_id_t           fwd_id;
    target_count_t    lead;
    logic             err;
    kd_mshr_target_t  target;
    kd_mshr_payload_t payload;
  } kd_mshr_cmd_t;

  // --------------------------------------------------------------------------
  // Data stage op
  // --------------------------------------------------------------------------

  typedef enum logic [1:0] {
    WRITE_MERGE = 2'd0,
    WRITE_ALLOC = 2'd1,
    WRITE_FILL  = 2'd2
  } kd_l2_write_e;

  // DATA_ATOMIC returns the old word at the atomic's byte lanes, zero elsewhere
  typedef enum logic [1:0] {
    DATA_ZERO   = 2'd0,
    DATA_READ   = 2'd1,
    DATA_MERGED = 2'd2,
    DATA_ATOMIC = 2'd3
  } kd_l2_rsp_data_e;

  // A fill answers its leading loads one per cycle from rsp_dest. Every other
  // op answers at most one request, from rsp_dest[0]. A system release is not
  // answered here but handed to kd_journal from D2, and every maintenance op
  // leaves D2 as a marker so kd_journal knows when its write-backs are queued.
  // An atomic takes its old word from the bank when read is set, and from
  // data otherwise (a far result), and writes its result only when write is
  // set.
  typedef struct packed {
    logic                         maint;
    logic                         sys_release;
    logic                         read;
    logic                         write;
    kd_l2_write_e                 mode;
    logic                         keep_mask;
    bank_t                        bank;
    row_t                         row;
    line_data_t                   data;
    byte_mask_t                   be;
    logic                         atomic;
    kd_amo_e                      amo;
    kd_amo_size_e                 size;
    amo_data_t                    compare;
    logic                         evict;
    line_addr_t                   evict_addr;
    logic                         evict_full;
    logic                         evict_sys;
    logic                         mask_to_mshr;
    mshr_id_t                     mshr;
    target_count_t                rsp_count;
    kd_xrsp_kind_e                rsp_kind;
    logic                         rsp_err;
    kd_l2_rsp_data_e              rsp_data;
    kd_l2_dest_t [L2_TARGETS-1:0] rsp_dest;
  } kd_l2_dop_t;

  // --------------------------------------------------------------------------
  // Lookup result and action
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic             hit;
    l2_way_t          hit_way;
    kd_l2_tag_entry_t hit_entry;
    logic             fresh;
    logic             victim_found;
    l2_way_t          victim_way;
    kd_l2_tag_entry_t victim_entry;
    way_vec_t         locked;
    logic             mshr_hit;
    mshr_id_t         mshr_id;
    logic             wb_hit;
    kd_wb_match_t     wb;
    logic             wb_pending;
  } kd_l2_lookup_t;

  // fill_full is the F bit of an installed line before its MSHR current bit
  // is applied at P4, where the fill also takes E. A scrub op rewrites the
  // whole row read in P1.
  typedef struct packed {
    logic             replay;
    logic             tag_write;
    logic             scrub;
    l2_way_t          way;
    kd_l2_tag_entry_t entry;
    logic             fill;
    logic             fill_full;
    logic             journal;
    logic             plru_touch;
    logic             cmd_valid;
    kd_mshr_cmd_t     cmd;
    logic             dop_valid;
    kd_l2_dop_t       dop;
    logic             take_wb;
    logic             count_hit;
    logic             count_miss;
    logic             scan;
    way_vec_t         scan_ways;
    way_vec_t         invalidate;
  } kd_l2_action_t;

  // --------------------------------------------------------------------------
  // Address helpers
  // --------------------------------------------------------------------------

  function automatic row_t row_of(l2_set_t set, l2_way_t way);
    return row_t'(((32'(set) >> BANK_W) << L2_WAY_W) | 32'(way));
  endfunction

  function automatic mshr_vec_t mshr_onehot(mshr_id_t id);
    return mshr_vec_t'(1) << id;
  endfunction

  // A store with bytes to write may read its line before it writes it (a
  // partial store, or a full one that evicts a dirty victim), and so may an
  // atomic performed in the slice
  function automatic logic may_write_d2(kd_xop_e op, kd_scope_e scope, byte_mask_t be);
    return (op == XOP_WRITE && be != '0) || (op == XOP_ATOMIC && scope != SCOPE_SYS);
  endfunction

  // --------------------------------------------------------------------------
  // Atomic words
  // --------------------------------------------------------------------------

  localparam int unsigned AMO_LANES = LINE_BYTES / 4;
  localparam int unsigned AMO_LANE_W = $clog2(AMO_LANES);

  typedef logic [AMO_LANE_W-1:0] amo_lane_t;

  // The byte enable of a well-formed atomic is one-hot per 64-bit word, so
  // the word is picked by an AND-OR select rather than an encoded mux.
  function automatic amo_data_t amo_word(line_data_t line, byte_mask_t be, kd_amo_size_e size);
    amo_data_t word;
    logic      upper;
    word  = '0;
    upper = 1'b0;
    for (int unsigned slot = 0; slot < LINE_BYTES / 8; slot++) begin
      if (be[8*slot+:8] != '0) begin
        word |= line[64*slot+:64];
      end
      upper |= (be[8*slot+4+:4] != '0);
    end
    if (size == AMO_SIZE_32) begin
      word = {32'h0, upper ? word[63:32] : word[31:0]};
    end
    return word;
  endfunction

  // The word copied to every lane of its size, so a byte mask can place it
  function automatic line_data_t amo_spread(amo_data_t word, kd_amo_size_e size);
    return (size == AMO_SIZE_64) ? {(LINE_BYTES / 8) {word}} : {AMO_LANES{word[31:0]}};
  endfunction

  // First 32-bit lane of an atomic's byte enable. Lane 0 adds nothing to the
  // OR, so the search starts at lane 1.
  function automatic amo_lane_t amo_lane_of(byte_mask_t be);
    amo_lane_t lane;
    lane = '0;
    for (int unsigned index = 1; index < AMO_LANES; index++) begin
      if (be[4*index] && !be[4*index-1]) begin
        lane |= amo_lane_t'(index);
      end
    end
    return lane;
  endfunction

  function automatic byte_mask_t amo_be_of(amo_lane_t lane, kd_amo_size_e size);
    if (size == AMO_SIZE_64) begin
      return byte_mask_t'(8'hff) << (8 * (32'(lane) >> 1));
    end
    return byte_mask_t'(4'hf) << (4 * 32'(lane));
  endfunction

  // --------------------------------------------------------------------------
  // Scrub
  // --------------------------------------------------------------------------

  // A stale S line is invalidated when it is clean and no MSHR holds its way.
  // Otherwise it loses F and E restarts at the slice epoch.
  function automatic tag_row_t scrub_row(tag_row_t row, way_vec_t locked, epoch_t epoch);
    tag_row_t scrubbed;
    scrubbed = row;
    for (int unsigned way = 0; way < L2_WAYS; way++) begin
      if (row[way].valid && row[way].sys && row[way].epoch != epoch) begin
        if (row[way].dirty || locked[way]) begin
          scrubbed[way].full  = 1'b0;
          scrubbed[way].epoch = epoch;
        end else begin
          scrubbed[way].valid = 1'b0;
        end
      end
    end
    return scrubbed;
  endfunction

  // --------------------------------------------------------------------------
  // Tree PLRU
  // --------------------------------------------------------------------------

  // Node n has children 2n+1 and 2n+2. A clear bit sends the victim search to
  // the lower half, and every access points the nodes on its path away.
  function automatic plru_t plru_touch(plru_t bits, l2_way_t way);
    plru_t       next;
    int unsigned node;
    logic        upper;
    next = bits;
    node = 0;
    for (int unsigned level = 0; level < PLRU_LEVELS; level++) begin
      upper      = way[PLRU_LEVELS-1-level];
      next[node] = !upper;
      node       = 2 * node + 1 + 32'(upper);
    end
    return next;
  endfunction

  // Walk toward the least recently used half, unless that half has no way
  // left to choose.
  function automatic l2_way_t plru_victim(plru_t bits, way_vec_t allowed);
    l2_way_t     way;
    int unsigned node;
    logic        upper;
    way_vec_t    lower_half;
    way_vec_t    upper_half;
    way  = '0;
    node = 0;
    for (int unsigned level = 0; level < PLRU_LEVELS; level++) begin
      lower_half = '0;
      upper_half = '0;
      for (int unsigned candidate = 0; candidate < L2_WAYS; candidate++) begin
        if ((candidate >> (PLRU_LEVELS - level)) == (32'(way) >> (PLRU_LEVELS - level))) begin
          if (candidate[PLRU_LEVELS-1-level]) begin
            upper_half[candidate] = 1'b1;
          end else begin
            lower_half[candidate] = 1'b1;
          end
        end
      end
      upper = bits[node];
      if (upper && (allowed & upper_half) == '0) begin
        upper = 1'b0;
      end else if (!upper && (allowed & lower_half) == '0) begin
        upper = 1'b1;
      end
      way[PLRU_LEVELS-1-level] = upper;
      node                     = 2 * node + 1 + 32'(upper);
    end
    return way;
  endfunction

endpackage

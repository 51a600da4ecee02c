// ============================================================================
// kd_l2action.sv
// L2 pipeline action and replay decision
// ============================================================================

`include "kd_assert.svh"

module kd_l2action
  import kd_pkg::*;
  import kd_l2_pkg::*;
(
  input  slice_id_t     slice_id_i,
  input  epoch_t        epoch_i,
  // The ingress slot and the lock vector are not needed to decide
  // verilator lint_off UNUSEDSIGNAL
  input  kd_l2_op_t     op_i,
  input  kd_l2_lookup_t lookup_i,
  // verilator lint_on UNUSEDSIGNAL
  input  tag_row_t      row_i,
  input  kd_mshr_info_t info_i,
  input  logic          alloc_found_i,
  input  mshr_id_t      alloc_id_i,
  input  logic          wb_credit_avail_i,
  input  logic          wb_hold_i,
  input  logic          acquire_park_i,
  output kd_l2_action_t action_o
);

  localparam target_count_t TargetsMax = target_count_t'(L2_TARGETS);

  // verilator lint_off UNUSEDSIGNAL
  kd_l2_op_t        op;
  kd_wb_match_t     wb;
  // verilator lint_on UNUSEDSIGNAL
  l2_set_t          set;
  logic             sys_req;
  logic             be_all;
  logic             be_none;
  kd_mshr_target_t  op_target;
  logic             victim_dirty;
  logic             credit_ok;
  logic             fwd_fresh_plain;
  logic             fwd_fresh_sys;
  logic             fwd_allowed;
  l2_tag_t          line_tag;
  logic             fill_dirty;
  logic             fill_keeps_dirt;
  kd_l2_tag_entry_t maint_entry;
  logic             maint_locked;
  logic             maint_write;
  logic             maint_any;
  logic             maint_inval;
  logic             amo_ok;
  logic             amo_bad;
  logic             amo_far;
  logic             more_targets;
  logic             evict_own;
  // Only the tag and the freshness fields of the written-back line are used
  // verilator lint_off UNUSEDSIGNAL
  kd_l2_tag_entry_t evict_entry;
  // verilator lint_on UNUSEDSIGNAL

  logic             replay_fixed;
  logic             replay_credit;
  logic             tag_write;
  logic             scrub;
  l2_way_t          write_way;
  kd_l2_tag_entry_t write_entry;
  logic             fill_full;
  logic             plru_touch_en;
  logic             cmd_valid;
  kd_mshr_cmd_t     cmd;
  logic             dop_valid;
  kd_l2_dop_t       dop;
  logic             take_wb;
  logic             count_hit;
  logic             count_miss;
  logic             journal_append;
  logic             scan;
  way_vec_t         scan_ways;
  way_vec_t         invalidate;

  assign op                = op_i;
  assign set               = set_of(op_i.addr);
  assign sys_req           = (op.scope == SCOPE_SYS);
  assign be_all            = (op.be == '1);
  assign be_none           = (op.be == '0);
  assign line_tag          = tag_of(op.addr);
  assign fill_dirty        = (info_i.merge_mask != '0);
  assign fill_keeps_dirt   = fill_dirty && lookup_i.hit_entry.dirty;

  assign op_target.op      = op.op;
  assign op_target.scope   = op.scope;
  assign op_target.amo     = op.amo;
  assign op_target.size    = op.size;
  assign op_target.src     = op.src;
  assign op_target.tag     = op.tag;
  assign op_target.refetch = 1'b0;

  assign victim_dirty      = lookup_i.victim_entry.valid && lookup_i.victim_entry.dirty;

  // Under the hold of a parked acquire, requests and targets see no credit
  assign credit_ok         = wb_credit_avail_i && !wb_hold_i;
  assign wb                = lookup_i.wb;
  assign fwd_allowed       = lookup_i.wb_hit && wb.full && !lookup_i.wb_pending;
  assign fwd_fresh_plain   = fwd_allowed && (!wb.sys || wb.current);
  assign fwd_fresh_sys     = fwd_allowed && wb.sys && wb.current;

  // Named way of a drain or walk op
  always_comb begin
    maint_entry  = row_i[op.way];
    maint_locked = lookup_i.locked[op.way];
    maint_any    = !(op.maint inside {MAINT_DRAIN, MAINT_SCAN_SYS});
    maint_inval  = (op.maint inside {MAINT_INVAL, MAINT_SCAN_INVAL});
    maint_write  = maint_entry.valid && maint_entry.dirty && (maint_entry.sys || maint_any);
  end
  assign amo_ok       = amo_op_ok(op.amo) && amo_be_ok(op.be, op.size);
  assign amo_bad      = (op.op == XOP_ATOMIC) && !amo_ok;
  assign amo_far      = (op.op == XOP_ATOMIC) && sys_req;
  assign more_targets = (32'(info_i.head) + 1 < 32'(info_i.tail));

  // Store into a present line. A store that finds the line not fresh for its
  // scope drops F and restarts E, so only its dirty bytes count as valid.
  function automatic kd_l2_tag_entry_t store_entry(kd_l2_tag_entry_t old, logic sys, logic fresh,
                                                   epoch_t line_epoch);
    kd_l2_tag_entry_t updated;
    updated       = old;
    updated.dirty = 1'b1;
    if (!fresh) begin
      updated.full  = 1'b0;
      updated.epoch = line_epoch;
    end
    if (sys) begin
      updated.sys = 1'b1;
    end
    return updated;
  endfunction

  // A line handed to the far end keeps its way for the entry but has no
  // valid bytes left
  function automatic kd_l2_tag_entry_t far_entry(kd_l2_tag_entry_t old, epoch_t line_epoch);
    kd_l2_tag_entry_t updated;
    updated       = old;
    updated.full  = 1'b0;
    updated.dirty = 1'b0;
    updated.sys   = 1'b1;
    updated.epoch = line_epoch;
    return updated;
  endfunction

  function automatic kd_l2_tag_entry_t new_entry(l2_tag_t tag, logic full, logic sys, logic dirty,
                                                 epoch_t line_epoch);
    kd_l2_tag_entry_t entry;
    entry.tag       = tag;
    entry.valid     = 1'b1;
    entry.full      = full;
    entry.sys       = sys;
    entry.dirty     = dirty;
    entry.journaled = 1'b0;
    entry.epoch     = line_epoch;
    return entry;
  endfunction

  function automatic kd_l2_dest_t [L2_TARGETS-1:0] single_dest(core_id_t src, src_tag_t tag);
    kd_l2_dest_t [L2_TARGETS-1:0] dest;
    dest        = '0;
    dest[0].src = src;
    dest[0].tag = tag;
    return dest;
  endfunction

  always_comb begin
    tag_write     = 1'b0;
    scrub         = 1'b0;
    write_way     = lookup_i.hit_way;
    write_entry   = lookup_i.hit_entry;
    fill_full     = 1'b0;
    plru_touch_en = 1'b0;
    cmd_valid     = 1'b0;
    cmd           = '0;
    dop_valid     = 1'b0;
    dop           = '0;
    take_wb       = 1'b0;
    count_hit     = 1'b0;
    count_miss    = 1'b0;
    scan          = 1'b0;
    scan_ways     = '0;
    invalidate    = '0;
    evict_own     = 1'b0;

    cmd.id        = lookup_i.mshr_id;
    cmd.addr      = op.addr;
    cmd.target    = op_target;
    cmd.payload   = '{data: op.data, be: op.be, compare: op.compare};

    dop.bank      = bank_t'(set);
    dop.row       = row_of(set, lookup_i.hit_way);
    dop.data      = op.data;
    dop.be        = op.be;
    dop.amo       = op.amo;
    dop.size      = op.size;
    dop.compare   = op.compare;
    dop.mshr      = op.mshr;
    dop.rsp_count = target_count_t'(1);
    dop.rsp_kind  = XRSP_DATA;
    dop.rsp_dest  = single_dest(op.src, op.tag);

    unique case (op.source)

      // Core requests
      SOURCE_CORE: begin
        if (op.op == XOP_SYS_ACQ) begin
          // An acquire never replays. Served at once, it is answered from
          // D2 after its advance or clear, and parked, by kd_epoch.
          dop_valid    = !acquire_park_i;
          dop.rsp_kind = XRSP_FENCE;
        end else if (op.op == XOP_SYS_REL) begin
          dop_valid = 1'b1;
        end else if (amo_bad) begin
          dop_valid   = 1'b1;
          dop.rsp_err = 1'b1;
        end else if (lookup_i.mshr_hit) begin
          if (info_i.tail == TargetsMax) begin
            // Replayed
          end else begin
            cmd_valid  = 1'b1;
            cmd.cmd    = MSHR_JOIN;
            count_miss = 1'b1;
          end
        end else if (amo_far) begin
          // System atomic with no entry: write back and hand over the line
          if (!alloc_found_i) begin
            // Replayed
          end else if (lookup_i.hit) begin
            if (lookup_i.hit_entry.dirty && !credit_ok) begin
              // Replayed
            end else begin
              tag_write        = 1'b1;
              write_entry      = far_entry(lookup_i.hit_entry, epoch_i);
              plru_touch_en    = 1'b1;
              cmd_valid        = 1'b1;
              cmd.cmd          = MSHR_ALLOC;
              cmd.id           = alloc_id_i;
              cmd.way          = lookup_i.hit_way;
              cmd.sys          = 1'b1;
              cmd.far_atomic   = 1'b1;
              cmd.mask_known   = !lookup_i.hit_entry.dirty;
              take_wb          = lookup_i.hit_entry.dirty;
              dop_valid        = lookup_i.hit_entry.dirty;
              dop.read         = 1'b1;
              dop.evict        = 1'b1;
              dop.mask_to_mshr = 1'b1;
              dop.mshr         = alloc_id_i;
              dop.rsp_count    = '0;
              evict_own        = 1'b1;
              count_miss       = 1'b1;
            end
          end else if (!lookup_i.victim_found || (victim_dirty && !credit_ok)) begin
            // Replayed
          end else begin
            tag_write      = 1'b1;
            write_way      = lookup_i.victim_way;
            write_entry    = new_entry(line_tag, 1'b0, 1'b1, 1'b0, epoch_i);
            plru_touch_en  = 1'b1;
            cmd_valid      = 1'b1;
            cmd.cmd        = MSHR_ALLOC;
            cmd.id         = alloc_id_i;
            cmd.way        = lookup_i.victim_way;
            cmd.sys        = 1'b1;
            cmd.far_atomic = 1'b1;
            cmd.mask_known = 1'b1;
            take_wb        = victim_dirty;
            dop_valid      = victim_dirty;
            dop.read       = 1'b1;
            dop.evict      = 1'b1;
            dop.row        = row_of(set, lookup_i.victim_way);
            dop.rsp_count  = '0;
            count_miss     = 1'b1;
          end
        end else if (op.op inside {XOP_READ, XOP_ATOMIC}) begin
          if (lookup_i.hit && lookup_i.hit_entry.full && lookup_i.fresh) begin
            dop_valid     = 1'b1;
            dop.read      = 1'b1;
            dop.rsp_data  = DATA_READ;
            plru_touch_en = 1'b1;
            count_hit     = 1'b1;
            if (op.op == XOP_ATOMIC) begin
              tag_write     = 1'b1;
              write_entry   = store_entry(lookup_i.hit_entry, 1'b0, 1'b1, epoch_i);
              dop.write     = 1'b1;
              dop.mode      = WRITE_MERGE;
              dop.keep_mask = lookup_i.hit_entry.dirty;
              dop.atomic    = 1'b1;
              dop.rsp_data  = DATA_ATOMIC;
            end
          end else if (!alloc_found_i) begin
            // Replayed
          end else if (lookup_i.hit) begin
            // A partial or stale line gives its dirty bytes as the merge mask
            tag_write        = 1'b1;
            write_entry.full = 1'b0;
            if (sys_req && !lookup_i.hit_entry.sys) begin
              write_entry.sys   = 1'b1;
              write_entry.epoch = epoch_i;
            end
            plru_touch_en    = 1'b1;
            cmd_valid        = 1'b1;
            cmd.cmd          = MSHR_ALLOC;
            cmd.id           = alloc_id_i;
            cmd.way          = lookup_i.hit_way;
            cmd.sys          = write_entry.sys;
            cmd.mask_known   = !lookup_i.hit_entry.dirty;
            cmd.fwd_plain    = fwd_fresh_plain;
            cmd.fwd_sys      = fwd_fresh_sys;
            cmd.fwd_id       = wb.id;
            dop_valid        = lookup_i.hit_entry.dirty;
            dop.read         = 1'b1;
            dop.mask_to_mshr = 1'b1;
            dop.mshr         = alloc_id_i;
            dop.rsp_count    = '0;
            count_miss       = 1'b1;
          end else if (!lookup_i.victim_found || (victim_dirty && !credit_ok)) begin
            // Replayed
          end else begin
            tag_write      = 1'b1;
            write_way      = lookup_i.victim_way;
            write_entry    = new_entry(line_tag, 1'b0, sys_req, 1'b0, epoch_i);
            plru_touch_en  = 1'b1;
            cmd_valid      = 1'b1;
            cmd.cmd        = MSHR_ALLOC;
            cmd.id         = alloc_id_i;
            cmd.way        = lookup_i.victim_way;
            cmd.sys        = sys_req;
            cmd.mask_known = 1'b1;
            cmd.fwd_plain  = fwd_fresh_plain;
            cmd.fwd_sys    = fwd_fresh_sys;
            cmd.fwd_id     = wb.id;
            take_wb        = victim_dirty;
            dop_valid      = victim_dirty;
            dop.read       = 1'b1;
            dop.evict      = 1'b1;
            dop.row        = row_of(set, lookup_i.victim_way);
            dop.rsp_count  = '0;
            count_miss     = 1'b1;
          end
        end else if (be_none) begin
          dop_valid    = 1'b1;
          dop.rsp_kind = XRSP_ACK;
          count_hit    = lookup_i.hit;
          count_miss   = !lookup_i.hit;
        end else if (lookup_i.hit) begin
          tag_write     = 1'b1;
          write_entry   = store_entry(lookup_i.hit_entry, sys_req, lookup_i.fresh, epoch_i);
          plru_touch_en = 1'b1;
          dop_valid     = 1'b1;
          dop.read      = !be_all;
          dop.write     = 1'b1;
          dop.mode      = WRITE_MERGE;
          dop.keep_mask = lookup_i.hit_entry.dirty;
          dop.rsp_kind  = XRSP_ACK;
          count_hit     = 1'b1;
        end else if (!lookup_i.victim_found || (victim_dirty && !credit_ok)) begin
          // Replayed
        end else begin
          // Store without fetch, only the written bytes are valid
          tag_write     = 1'b1;
          write_way     = lookup_i.victim_way;
          write_entry   = new_entry(line_tag, 1'b0, sys_req, 1'b1, epoch_i);
          plru_touch_en = 1'b1;
          take_wb       = victim_dirty;
          dop_valid     = 1'b1;
          dop.read      = victim_dirty;
          dop.evict     = victim_dirty;
          dop.write     = 1'b1;
          dop.mode      = WRITE_ALLOC;
          dop.row       = row_of(set, lookup_i.victim_way);
          dop.rsp_kind  = XRSP_ACK;
          count_miss    = 1'b1;
        end
      end

      // Fill install and leading loads
      SOURCE_FILL: begin
        tag_write             = 1'b1;
        write_way             = info_i.way;
        write_entry           = new_entry(line_tag, 1'b0, info_i.sys, fill_keeps_dirt, epoch_i);
        write_entry.journaled = lookup_i.hit_entry.journaled;
        fill_full             = !op.err && (!info_i.sys || info_i.fresh_sys);
        plru_touch_en         = 1'b1;
        cmd_valid             = 1'b1;
        cmd.cmd               = MSHR_FILL;
        cmd.id                = op.mshr;
        cmd.err               = op.err;
        dop_valid             = 1'b1;
        dop.read              = fill_dirty && !op.err;
        dop.write             = !op.err;
        dop.mode              = WRITE_FILL;
        dop.be                = info_i.merge_mask;
        dop.row               = row_of(set, info_i.way);
        dop.rsp_data          = DATA_MERGED;
        dop.rsp_err           = op.err;
        // Exactly the k loads counted at the offer, because P0 took k
        // credits. A load that joined since is re-issued behind the fill.
        dop.rsp_dest          = op.dest;
        dop.rsp_count         = op.credits;
        cmd.lead              = op.credits;
      end

      // Re-issued targets see the line as full and fresh
      SOURCE_TARGET: begin
        cmd_valid = 1'b1;
        cmd.cmd   = MSHR_POP;
        cmd.id    = op.mshr;
        dop.row   = row_of(set, info_i.way);
        if (op.err || !(op.op inside {XOP_READ, XOP_WRITE, XOP_ATOMIC})) begin
          dop_valid    = 1'b1;
          dop.rsp_kind = (op.op == XOP_WRITE) ? XRSP_ACK : XRSP_DATA;
          dop.rsp_err  = 1'b1;
        end else if (amo_far) begin
          // Internal ops never replay, so a target short of a write-back
          // credit goes back to its entry and is re-issued later
          if (lookup_i.hit_entry.dirty && !credit_ok) begin
            cmd.cmd = MSHR_RETRY;
          end else begin
            cmd.cmd          = MSHR_FAR;
            cmd.mask_known   = !lookup_i.hit_entry.dirty;
            tag_write        = 1'b1;
            write_way        = info_i.way;
            write_entry      = far_entry(lookup_i.hit_entry, epoch_i);
            take_wb          = lookup_i.hit_entry.dirty;
            dop_valid        = lookup_i.hit_entry.dirty;
            dop.read         = 1'b1;
            dop.evict        = 1'b1;
            dop.mask_to_mshr = 1'b1;
            dop.rsp_count    = '0;
            evict_own        = 1'b1;
          end
        end else if (op.refetch) begin
          cmd.cmd          = MSHR_REFETCH;
          cmd.mask_known   = !lookup_i.hit_entry.dirty;
          dop_valid        = lookup_i.hit_entry.dirty;
          dop.read         = 1'b1;
          dop.mask_to_mshr = 1'b1;
          dop.rsp_count    = '0;
        end else if (op.op == XOP_READ) begin
          dop_valid     = 1'b1;
          dop.read      = 1'b1;
          dop.rsp_data  = DATA_READ;
          plru_touch_en = 1'b1;
        end else if (op.op == XOP_ATOMIC) begin
          tag_write     = 1'b1;
          write_way     = info_i.way;
          write_entry   = store_entry(lookup_i.hit_entry, 1'b0, 1'b1, epoch_i);
          plru_touch_en = 1'b1;
          dop_valid     = 1'b1;
          dop.read      = 1'b1;
          dop.write     = 1'b1;
          dop.mode      = WRITE_MERGE;
          dop.keep_mask = lookup_i.hit_entry.dirty;
          dop.atomic    = 1'b1;
          dop.rsp_data  = DATA_ATOMIC;
        end else if (be_none) begin
          dop_valid    = 1'b1;
          dop.rsp_kind = XRSP_ACK;
        end else begin
          // A system store that makes the line S still drops F. The line may
          // have been filled non-S before an advance, and its old E would
          // otherwise come back into the epoch window after a wrap.
          tag_write = 1'b1;
          write_way = info_i.way;
          write_entry =
              store_entry(lookup_i.hit_entry, sys_req, !sys_req || lookup_i.hit_entry.sys, epoch_i);
          plru_touch_en = 1'b1;
          dop_valid = 1'b1;
          dop.read = !be_all;
          dop.write = 1'b1;
          dop.mode = WRITE_MERGE;
          dop.keep_mask = lookup_i.hit_entry.dirty;
          dop.rsp_kind = XRSP_ACK;
        end
      end

      // Far result: answer the atomic and re-arm the line for a new read,
      // or drop it when nothing waits behind the atomic
      SOURCE_FAR: begin
        cmd_valid         = 1'b1;
        cmd.cmd           = MSHR_FAR_DONE;
        cmd.id            = op.mshr;
        tag_write         = 1'b1;
        write_way         = info_i.way;
        write_entry       = far_entry(lookup_i.hit_entry, epoch_i);
        write_entry.valid = more_targets;
        dop_valid         = 1'b1;
        dop.atomic        = 1'b1;
        dop.row           = row_of(set, info_i.way);
        dop.rsp_err       = op.err;
        dop.rsp_data      = DATA_ATOMIC;
      end

      // Stale S lines of the whole set
      SOURCE_SCRUB: begin
        scrub = 1'b1;
      end

      // Drain and walk ops, never replayed
      SOURCE_MAINT: begin
        dop_valid     = 1'b1;
        dop.maint     = 1'b1;
        dop.row       = row_of(set, op.way);
        dop.rsp_count = '0;
        if (op.maint inside {MAINT_SCAN_SYS, MAINT_SCAN_FLUSH, MAINT_SCAN_INVAL}) begin
          scan = 1'b1;
          for (int unsigned way = 0; way < L2_WAYS; way++) begin
            scan_ways[way] = row_i[way].valid && row_i[way].dirty && (row_i[way].sys || maint_any);
            invalidate[way] = maint_inval && row_i[way].valid && !row_i[way].dirty
                && !lookup_i.locked[way];
          end
        end else if (maint_write) begin
          // A line left without valid bytes is dropped unless an MSHR holds it
          tag_write             = 1'b1;
          write_way             = op.way;
          write_entry           = maint_entry;
          write_entry.dirty     = 1'b0;
          write_entry.journaled = 1'b0;
          if (!maint_locked && (maint_inval || !maint_entry.full)) begin
            write_entry.valid = 1'b0;
          end
          take_wb   = 1'b1;
          dop.read  = 1'b1;
          dop.evict = 1'b1;
        end else if (maint_entry.valid && (maint_entry.journaled || (maint_inval && !maint_locked)))
        begin
          tag_write             = 1'b1;
          write_way             = op.way;
          write_entry           = maint_entry;
          write_entry.journaled = 1'b0;
          if (maint_inval && !maint_locked) begin
            write_entry.valid = 1'b0;
          end
        end
      end

      default: ;
    endcase

    // Write-back of a victim, or of the line itself before a far atomic
    evict_entry = evict_own ? lookup_i.hit_entry : lookup_i.victim_entry;
    dop.evict_addr = line_of(slice_id_i, set, evict_entry.tag);
    dop.evict_sys = evict_entry.sys;
    dop.evict_full = !evict_own && evict_entry.full
        && (!evict_entry.sys || evict_entry.epoch == epoch_i);

    // A maintenance write-back takes the named way and not a victim
    if (op.source == SOURCE_MAINT) begin
      dop.evict_addr = line_of(slice_id_i, set, maint_entry.tag);
      dop.evict_sys  = maint_entry.sys;
      dop.evict_full = maint_entry.full && (!maint_entry.sys || maint_entry.epoch == epoch_i);
    end

    // A system release is handed to kd_journal from D2, after every older
    // write-back has reached kd_evict
    if (op.source == SOURCE_CORE && op.op == XOP_SYS_REL) begin
      dop.rsp_count   = '0;
      dop.rsp_err     = 1'b0;
      dop.sys_release = 1'b1;
    end

    // Journal an S and dirty line once
    journal_append = tag_write && write_entry.sys && write_entry.dirty && !write_entry.journaled;
    if (journal_append) begin
      write_entry.journaled = 1'b1;
    end
  end

  // Replay decode with the write-back credit applied last. The credit
  // arrives late and the replay gates the P0 arbitration of the same cycle.
  always_comb begin
    replay_fixed  = 1'b0;
    replay_credit = 1'b0;
    if (op.source == SOURCE_CORE && !(op.op inside {XOP_SYS_ACQ, XOP_SYS_REL}) && !amo_bad) begin
      if (lookup_i.mshr_hit) begin
        replay_fixed = (info_i.tail == TargetsMax);
      end else if (amo_far && lookup_i.hit) begin
        replay_fixed  = !alloc_found_i;
        replay_credit = lookup_i.hit_entry.dirty;
      end else if (amo_far) begin
        replay_fixed  = !alloc_found_i || !lookup_i.victim_found;
        replay_credit = victim_dirty;
      end else if (op.op inside {XOP_READ, XOP_ATOMIC}) begin
        if (!(lookup_i.hit && lookup_i.hit_entry.full && lookup_i.fresh)) begin
          replay_fixed  = !alloc_found_i || (!lookup_i.hit && !lookup_i.victim_found);
          replay_credit = !lookup_i.hit && victim_dirty;
        end
      end else if (!be_none && !lookup_i.hit) begin
        replay_fixed  = !lookup_i.victim_found;
        replay_credit = victim_dirty;
      end
    end
  end

  assign action_o.replay     = replay_fixed || (replay_credit && !credit_ok);
  assign action_o.tag_write  = tag_write;
  assign action_o.scrub      = scrub;
  assign action_o.way        = write_way;
  assign action_o.entry      = write_entry;
  assign action_o.fill       = (op.source == SOURCE_FILL);
  assign action_o.fill_full  = fill_full;
  assign action_o.journal    = journal_append;
  assign action_o.plru_touch = plru_touch_en;
  assign action_o.cmd_valid  = cmd_valid;
  assign action_o.cmd        = cmd;
  assign action_o.dop_valid  = dop_valid;
  assign action_o.dop        = dop;
  assign action_o.take_wb    = take_wb;
  assign action_o.count_hit  = count_hit && (op.source == SOURCE_CORE);
  assign action_o.count_miss = count_miss && (op.source == SOURCE_CORE);
  assign action_o.scan       = scan;
  assign action_o.scan_ways  = scan_ways;
  assign action_o.invalidate = invalidate;

endmodule

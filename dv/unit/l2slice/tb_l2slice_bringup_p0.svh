// ============================================================================
// tb_l2slice_bringup_p0.svh
// P0 port view and same-set, maintenance and release cases
// ============================================================================

// --------------------------------------------------------------------------
// P0 port view
// --------------------------------------------------------------------------

localparam int unsigned SourceCount = 7;
localparam int unsigned OlderKinds = 9;
localparam int unsigned FollowerKinds = 4;
localparam int unsigned FollowDistances = 5;

localparam int OlderLoadMiss = 0;
localparam int OlderStoreMiss = 1;
localparam int OlderStoreHit = 2;
localparam int OlderVictim = 3;
localparam int OlderFill = 4;
localparam int OlderTarget = 5;
localparam int OlderFar = 6;
localparam int OlderMaint = 7;
localparam int OlderScrub = 8;

localparam int FollowLoad = 0;
localparam int FollowStore = 1;
localparam int FollowAtomic = 2;
localparam int FollowFill = 3;

localparam int TargetOther = 0;
localparam int TargetSame = 1;
localparam int TargetVictim = 2;

string older_names[OlderKinds] = '{
    "load miss",
    "store miss without fetch",
    "store hit",
    "dirty victim eviction",
    "fill",
    "re-issued target",
    "far completion",
    "drain or walk op",
    "scrub op"
};
string follower_names[FollowerKinds] = '{"load", "store", "atomic", "fill"};
string target_names[3] = '{"other line", "same line", "victim line"};

typedef struct {
  int unsigned source;
  int unsigned set;
  line_addr_t  line;
  kd_xop_e     op;
  longint      offered;
  longint      taken;
  logic        passed;
  logic        evicts;
  logic        victim_known;
  line_addr_t  victim;
  logic        bank_write;
  int          older_kind;
  int          follower_kind;
} p0_entry_t;

p0_entry_t            p0_log                  [          $];
int unsigned          p0_log_at               [longint];
logic                 p0_valid_q              [SourceCount];
logic                 p0_taken_q              [SourceCount];
kd_l2_pkg::kd_l2_op_t p0_op_q                 [SourceCount];
longint               p0_offer_start          [SourceCount];
logic                 p0_watch;
int unsigned          p0_step_errors;
int unsigned          set_field_differs       [          2];
int unsigned          follow_seen             [ OlderKinds] [FollowerKinds][3][FollowDistances];

// Maintenance wait and what P0 was offered behind an op that has waited
int unsigned          maint_wait;
logic                 maint_open;
int unsigned          maint_set;
int unsigned          urgent_set_takes;
int unsigned          maint_wait_limit;
int unsigned          longest_maint_wait;
int unsigned          maint_long_waits;
int unsigned          urgent_fill_offers;
int unsigned          urgent_writer_offers;
int unsigned          urgent_fill_takes;
int unsigned          urgent_writer_takes;
int unsigned          max_maint_wait;
int unsigned          rounds;

// Release and write-back credits
int unsigned          release_short_cycles;
int unsigned          release_core_takes;
int unsigned          release_drain_ops;
int unsigned          release_internal_waits;
logic                 release_watch;
longint               set0_internal_taken;
logic                 release_before_p0;

// Release offers at P0 and the refusals that no rule explains
longint               fill_data_hold_until;
int unsigned          release_offer_cycles;
int unsigned          release_free_offers;
int unsigned          release_conflict_offers;
int unsigned          release_refusals;

function automatic int unsigned bank_of(int unsigned set);
  return set % 4;
endfunction

// Way ops name a set and a way, so their line is read from the tag row
function automatic line_addr_t op_line(int unsigned source, kd_l2_pkg::kd_l2_op_t op,
                                       output logic known);
  kd_l2_pkg::tag_row_t row;
  known = 1'b1;
  if (source == int'(kd_l2_pkg::SOURCE_MAINT)) begin
    row = tag_row(32'(op.set));
    known = op.maint inside {kd_l2_pkg::MAINT_DRAIN, kd_l2_pkg::MAINT_FLUSH,
                               kd_l2_pkg::MAINT_INVAL} && row[op.way].valid;
    return line_of(SliceId, op.set, row[op.way].tag);
  end
  if (source == int'(kd_l2_pkg::SOURCE_SCRUB) || source == int'(kd_l2_pkg::SOURCE_EPOCH)) begin
    known = 1'b0;
    return '0;
  end
  return op.addr;
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    foreach (p0_valid_q[source]) begin
      p0_valid_q[source] = 1'b0;
      p0_taken_q[source] = 1'b0;
    end
    maint_wait = 0;
    maint_open = 1'b0;
  end else begin
    logic                 valid       [SourceCount];
    logic                 ready       [SourceCount];
    kd_l2_pkg::kd_l2_op_t op          [SourceCount];
    logic                 counted_now;

    // Offers and takes of every source
    valid[kd_l2_pkg::SOURCE_CORE]   = dut.u_tag.core_valid_i;
    ready[kd_l2_pkg::SOURCE_CORE]   = dut.u_tag.core_ready_o;
    op[kd_l2_pkg::SOURCE_CORE]      = dut.u_tag.core_op_i;
    valid[kd_l2_pkg::SOURCE_FILL]   = dut.u_tag.fill_valid_i;
    ready[kd_l2_pkg::SOURCE_FILL]   = dut.u_tag.fill_ready_o;
    op[kd_l2_pkg::SOURCE_FILL]      = dut.u_tag.fill_op_i;
    valid[kd_l2_pkg::SOURCE_TARGET] = dut.u_tag.target_valid_i;
    ready[kd_l2_pkg::SOURCE_TARGET] = dut.u_tag.target_ready_o;
    op[kd_l2_pkg::SOURCE_TARGET]    = dut.u_tag.target_op_i;
    valid[kd_l2_pkg::SOURCE_FAR]    = dut.u_tag.far_valid_i;
    ready[kd_l2_pkg::SOURCE_FAR]    = dut.u_tag.far_ready_o;
    op[kd_l2_pkg::SOURCE_FAR]       = dut.u_tag.far_op_i;
    valid[kd_l2_pkg::SOURCE_MAINT]  = dut.u_tag.maint_valid_i;
    ready[kd_l2_pkg::SOURCE_MAINT]  = dut.u_tag.maint_ready_o;
    op[kd_l2_pkg::SOURCE_MAINT]     = dut.u_tag.maint_op_i;
    valid[kd_l2_pkg::SOURCE_SCRUB]  = dut.u_tag.scrub_valid_i;
    ready[kd_l2_pkg::SOURCE_SCRUB]  = dut.u_tag.scrub_ready_o;
    op[kd_l2_pkg::SOURCE_SCRUB]     = dut.u_tag.scrub_op_i;
    valid[kd_l2_pkg::SOURCE_EPOCH]  = dut.u_tag.delayed_valid_i;
    ready[kd_l2_pkg::SOURCE_EPOCH]  = dut.u_tag.delayed_ready_o;
    op[kd_l2_pkg::SOURCE_EPOCH]     = dut.u_tag.delayed_op_i;

    // System release at P0. It has no set and uses no bank, so it may be
    // refused only for a taken op of another source, short or reserved
    // response credits, the data hold behind a fill or an urgent way op.
    if (release_watch && valid[kd_l2_pkg::SOURCE_CORE]
          && op[kd_l2_pkg::SOURCE_CORE].op == XOP_SYS_REL) begin
      logic        other_taken;
      logic        credits_short;
      logic        credits_reserved;
      logic        data_held;
      logic        urgent_way_op;
      logic        set_busy;
      int unsigned release_set;

      other_taken = 1'b0;
      for (int unsigned source = 0; source < SourceCount; source++) begin
        if (source != int'(kd_l2_pkg::SOURCE_CORE) && valid[source] && ready[source]) begin
          other_taken = 1'b1;
        end
      end
      credits_short = dut.u_tag.rsp_credits_o == '0;
      credits_reserved = dut.u_tag.fill_valid_i
            && 32'(dut.u_tag.fill_op_i.credits) > 32'(dut.u_tag.rsp_credits_o);
      data_held = cycle <= fill_data_hold_until;
      urgent_way_op = dut.u_tag.maint_valid_i && dut.u_tag.maint_urgent_i;

      // Ops of the release's set index in P1 to P3
      release_set = 32'(op[kd_l2_pkg::SOURCE_CORE].set);
      set_busy = 1'b0;
      for (longint back = 1; back <= 3; back++) begin
        if (p0_log_at.exists(cycle - back)) begin
          p0_entry_t older;
          older = p0_log[p0_log_at[cycle-back]];
          if (older.set == release_set && older.source != int'(kd_l2_pkg::SOURCE_EPOCH)
                && !(older.source == int'(kd_l2_pkg::SOURCE_CORE)
                     && older.op inside {XOP_SYS_REL, XOP_SYS_ACQ})) begin
            set_busy = 1'b1;
          end
        end
      end

      release_offer_cycles++;
      if (!(other_taken || credits_short || credits_reserved || data_held || urgent_way_op)) begin
        release_free_offers++;
        release_conflict_offers += 32'(set_busy);
        if (!ready[kd_l2_pkg::SOURCE_CORE]) begin
          release_refusals++;
          $display("[%0d] release refused at P0: %0d credits, set %0d busy %0d", cycle,
                   dut.u_tag.rsp_credits_o, release_set, set_busy);
        end
      end
    end

    // Data hold behind a fill of k loads
    if (dut.u_tag.fill_valid_i && dut.u_tag.fill_ready_o && dut.u_tag.fill_op_i.credits > 1) begin
      fill_data_hold_until = cycle + longint'(dut.u_tag.fill_op_i.credits) - 1;
    end

    for (int unsigned source = 0; source < SourceCount; source++) begin
      if (valid[source] && (!p0_valid_q[source] || p0_taken_q[source]
                              || op[source] != p0_op_q[source])) begin
        p0_offer_start[source] = cycle;
      end
      if (valid[source] && ready[source] && p0_watch) begin
        p0_entry_t entry;
        logic      known;
        entry.source = source;
        entry.set    = 32'(op[source].set);

        // Scrub and maintenance ops carry their set in the line address
        if (source == int'(kd_l2_pkg::SOURCE_SCRUB) || source == int'(kd_l2_pkg::SOURCE_MAINT))
          begin
          entry.set = 32'(set_of(op[source].addr));
          if (op[source].set != set_of(op[source].addr)) begin
            set_field_differs[source==int'(kd_l2_pkg::SOURCE_MAINT)]++;
          end
        end
        entry.line = op_line(source, op[source], known);
        if (!known) entry.line = '1;
        entry.op            = op[source].op;
        entry.bank_write    = op[source].bank_write;
        entry.offered       = p0_offer_start[source];
        entry.taken         = cycle;
        entry.passed        = (source != int'(kd_l2_pkg::SOURCE_CORE));
        entry.evicts        = 1'b0;
        entry.victim_known  = 1'b0;
        entry.victim        = '0;
        entry.older_kind    = -1;
        entry.follower_kind = -1;
        case (source)
          32'(kd_l2_pkg::SOURCE_FILL): begin
            entry.older_kind    = OlderFill;
            entry.follower_kind = FollowFill;
          end
          32'(kd_l2_pkg::SOURCE_TARGET): entry.older_kind = OlderTarget;
          32'(kd_l2_pkg::SOURCE_FAR):    entry.older_kind = OlderFar;
          32'(kd_l2_pkg::SOURCE_MAINT):  entry.older_kind = OlderMaint;
          32'(kd_l2_pkg::SOURCE_SCRUB):  entry.older_kind = OlderScrub;
          32'(kd_l2_pkg::SOURCE_CORE): begin
            if (entry.op == XOP_READ) entry.follower_kind = FollowLoad;
            if (entry.op == XOP_WRITE) entry.follower_kind = FollowStore;
            if (entry.op == XOP_ATOMIC) entry.follower_kind = FollowAtomic;
          end
          default:                       ;
        endcase
        if (source == int'(kd_l2_pkg::SOURCE_EPOCH)
              || (source == int'(kd_l2_pkg::SOURCE_CORE)
                  && entry.op inside {XOP_SYS_REL, XOP_SYS_ACQ})) begin
          entry.passed = 1'b0;
        end
        p0_log_at[cycle] = p0_log.size();
        p0_log.push_back(entry);
      end
      p0_valid_q[source] = valid[source];
      p0_taken_q[source] = valid[source] && ready[source];
      p0_op_q[source]    = op[source];
    end

    if ((dut.u_tag.fill_valid_i && dut.u_tag.fill_ready_o && dut.u_tag.fill_op_i.set == '0)
          || (dut.u_tag.target_valid_i && dut.u_tag.target_ready_o
              && dut.u_tag.target_op_i.set == '0)) begin
      set0_internal_taken = cycle;
    end

    // A credit taken at P3 belongs to the op taken three cycles earlier.
    // The hit and miss events of P4 belong to a core op taken four cycles
    // earlier, and a core op without one was replayed.
    if (p0_watch && dut.u_tag.wb_credit_take_o) begin
      if (p0_log_at.exists(cycle - 3)) p0_log[p0_log_at[cycle-3]].evicts = 1'b1;
    end
    if (p0_watch && dut.u_tag.dop_valid_o && dut.u_tag.dop_o.evict && p0_log_at.exists(
            cycle - 4
        ) && p0_log[p0_log_at[cycle-4]].evicts) begin
      p0_log[p0_log_at[cycle-4]].victim_known = 1'b1;
      p0_log[p0_log_at[cycle-4]].victim       = dut.u_tag.dop_o.evict_addr;
    end
    counted_now = dut.u_tag.stat_hit_o || dut.u_tag.stat_miss_o;
    if (p0_watch && counted_now) begin
      if (!p0_log_at.exists(
              cycle - 4
          ) || p0_log[p0_log_at[cycle-4]].source != int'(kd_l2_pkg::SOURCE_CORE)) begin
        p0_step_errors++;
      end else begin
        int unsigned index;
        logic        allocates;
        index = p0_log_at[cycle-4];
        allocates = dut.mshr_cmd_valid
              && dut.mshr_cmd.cmd inside {kd_l2_pkg::MSHR_ALLOC, kd_l2_pkg::MSHR_JOIN};
        p0_log[index].passed = 1'b1;
        if (p0_log[index].evicts) begin
          p0_log[index].older_kind = OlderVictim;
        end else if (p0_log[index].op == XOP_READ && dut.u_tag.stat_miss_o) begin
          p0_log[index].older_kind = OlderLoadMiss;
        end else if (p0_log[index].op == XOP_WRITE && dut.u_tag.stat_miss_o && !allocates) begin
          p0_log[index].older_kind = OlderStoreMiss;
        end else if (p0_log[index].op == XOP_WRITE && dut.u_tag.stat_hit_o) begin
          p0_log[index].older_kind = OlderStoreHit;
        end
      end
    end

    // Maintenance wait. An op stays at the head of the journal's offer
    // queue from its first offer until P0 takes it, even in cycles in
    // which the journal does not offer it, so every such cycle counts
    // except those of the write-back hold. Once MAINT_WAIT cycles have
    // passed the op is urgent, and P0 must take no op of its set, no
    // writer of its bank and no fill of more than one load.
    if (dut.u_tag.maint_valid_i && !maint_open) begin
      maint_open = 1'b1;
      maint_wait = 0;
      maint_set  = 32'(dut.u_tag.maint_op_i.set);
    end
    if (maint_open) begin
      if (maint_wait >= maint_wait_limit && dut.u_tag.maint_valid_i) begin
        if (maint_wait == maint_wait_limit) maint_long_waits++;
        if (dut.u_tag.fill_valid_i && dut.u_tag.fill_op_i.credits > 1
              && 32'(dut.u_tag.fill_op_i.set) != maint_set) begin
          urgent_fill_offers++;
          urgent_fill_takes += 32'(dut.u_tag.fill_ready_o);
        end
        if (dut.u_tag.core_valid_i && dut.u_tag.core_op_i.bank_write && bank_of(
                32'(dut.u_tag.core_op_i.set)
            ) == bank_of(
                maint_set
            )) begin
          urgent_writer_offers++;
          urgent_writer_takes += 32'(dut.u_tag.core_ready_o);
        end
        for (int unsigned source = 0; source < SourceCount; source++) begin
          if (source != int'(kd_l2_pkg::SOURCE_MAINT) && source != int'(kd_l2_pkg::SOURCE_EPOCH)
                && valid[source] && ready[source] && 32'(op[source].set) == maint_set
                && !(source == int'(kd_l2_pkg::SOURCE_CORE)
                     && op[source].op inside {XOP_SYS_REL, XOP_SYS_ACQ})) begin
            urgent_set_takes++;
          end
        end
      end
      if (dut.u_tag.maint_valid_i && dut.u_tag.maint_ready_o) begin
        maint_open = 1'b0;
        if (maint_wait > longest_maint_wait) longest_maint_wait = maint_wait;
      end else if (!dut.u_tag.wb_hold_i) begin
        maint_wait++;
      end
    end

    // Write-back credits while a release is open
    if (release_watch && release_open.sum() with (32'(item)) != 0) begin
      release_short_cycles += 32'(!dut.u_tag.wb_credit_avail_i);
      if (dut.u_tag.wb_credit_take_o && p0_log_at.exists(
              cycle - 3
          ) && p0_log[p0_log_at[cycle-3]].source == int'(kd_l2_pkg::SOURCE_CORE)) begin
        release_core_takes++;
      end
      release_drain_ops += 32'(dut.u_tag.maint_valid_i && dut.u_tag.maint_ready_o
            && dut.u_tag.maint_op_i.maint == kd_l2_pkg::MAINT_DRAIN);
      if (req_valid && req.op == XOP_SYS_REL) release_before_p0 = 1'b1;
      if (dut.u_tag.core_valid_i && dut.u_tag.core_ready_o
            && dut.u_tag.core_op_i.op == XOP_SYS_REL) begin
        release_before_p0 = 1'b0;
      end
      if (release_before_p0
            && ((dut.u_tag.fill_valid_i && dut.u_tag.fill_op_i.set == '0)
                || (dut.u_tag.target_valid_i && dut.u_tag.target_op_i.set == '0)
                || cycle - set0_internal_taken <= 3)) begin
        release_internal_waits++;
      end
      if (verbose && dut.u_tag.core_valid_i && dut.u_tag.core_op_i.op == XOP_SYS_REL) begin
        $display("[%0d] release at P0: ready %0d, fill %0d set %0d, target %0d set %0d", cycle,
                 dut.u_tag.core_ready_o, dut.u_tag.fill_valid_i, dut.u_tag.fill_op_i.set,
                 dut.u_tag.target_valid_i, dut.u_tag.target_op_i.set);
      end
    end
  end
end

// Plain core loads and stores and fills may issue two cycles behind an older
// such op of their set, when their lines differ and the older op writes no
// bank in D2 (section 5.2.3)
function automatic logic follow_kind(p0_entry_t entry);
  return entry.source == int'(kd_l2_pkg::SOURCE_FILL)
      || (entry.source == int'(kd_l2_pkg::SOURCE_CORE) && entry.op inside {XOP_READ, XOP_WRITE});
endfunction

function automatic logic follow_pair(p0_entry_t older, p0_entry_t follower);
  return follow_kind(older) && follow_kind(follower) && !older.bank_write &&
      older.line != follower.line;
endfunction

// Same-set pairs of the log: the issue gap and the follow coverage
task automatic score_follow(output int unsigned closest, output int unsigned pairs,
                            output int unsigned victim_pairs);
  int last_of_set[L2_SETS];
  closest      = 1000;
  pairs        = 0;
  victim_pairs = 0;
  foreach (last_of_set[set]) last_of_set[set] = -1;
  foreach (p0_log[index]) begin
    p0_entry_t follower;
    p0_entry_t older;
    longint    distance;
    follower = p0_log[index];
    if (!follower.passed) continue;
    if (last_of_set[follower.set] >= 0) begin
      older = p0_log[last_of_set[follower.set]];
      if (follower.taken - older.taken == 2 && follow_pair(older, follower)) begin
        pairs++;
        if (older.victim_known && follower.line == older.victim) victim_pairs++;
      end else if (follower.taken - older.taken < 4) begin
        fail($sformatf(
             "source %0d op of set %0d issued %0d cycles behind source %0d at cycle %0d",
             follower.source,
             follower.set,
             follower.taken - older.taken,
             older.source,
             older.taken
             ));
      end
      if (follower.taken - older.taken < closest) closest = 32'(follower.taken - older.taken);
      distance = follower.offered - older.taken;
      if (older.older_kind >= 0 && follower.follower_kind >= 0 && distance >= 1
            && distance <= FollowDistances) begin
        int target;
        target = TargetOther;
        if (follower.line == older.line) target = TargetSame;
        else if (older.victim_known && follower.line == older.victim) target = TargetVictim;
        follow_seen[older.older_kind][follower.follower_kind][target][distance-1]++;
      end
    end
    last_of_set[follower.set] = index;
  end
endtask

// --------------------------------------------------------------------------
// Helpers
// --------------------------------------------------------------------------

int unsigned fresh_tag;

function automatic line_addr_t fresh_line(int unsigned set);
  fresh_tag++;
  return line_in_set(set, 1000 + fresh_tag);
endfunction

function automatic byte_mask_t partial_be();
  return byte_mask_t'(64'hff) << (8 * $urandom_range(7));
endfunction

task automatic wait_sent();
  while (pending.size() != 0) @(posedge clk);
endtask

task automatic release_from(int unsigned core);
  send(XOP_SYS_REL, SCOPE_SYS, line_addr_t'(SliceId), '0, '0, AMO_ADD, AMO_SIZE_32, '0, core);
endtask

task automatic wait_release(int unsigned core, int unsigned limit);
  int unsigned waited;
  waited = 0;
  while (release_open[core] && waited < limit) begin
    @(posedge clk);
    waited++;
  end
endtask

function automatic void check_release_bound(string what, int unsigned round);
  $display("%s: round %0d, release answered after %0d cycles", what, round, last_release);
  if (max_release != 0 && last_release > longint'(max_release)) begin
    fail($sformatf(
         "%s round %0d: release took %0d cycles, bound %0d", what, round, last_release, max_release
         ));
  end
endfunction

function automatic void check_release_offers(string what);
  $display("%s: release offered at P0 in %0d cycles, %0d with no reason to refuse", what,
           release_offer_cycles, release_free_offers);
  $display("%s: %0d of those with an op of its set index in P1 to P3, %0d refused", what,
           release_conflict_offers, release_refusals);
  if (release_refusals != 0) begin
    fail($sformatf("P0 refused the release in %0d cycles with no rule to hold it", release_refusals
         ));
  end
endfunction

// --------------------------------------------------------------------------
// Way op short of write-back credits
// --------------------------------------------------------------------------

// Core 1 journals two lines and releases while core 0 streams partial
// stores that evict dirty lines of the other two banks behind slow B
// responses. The stream stops once the release is answered or after ops
// stores.
task automatic test_wb_credit_starve();
  int unsigned reached;
  reached       = 0;
  release_watch = 1'b1;
  p0_watch      = 1'b1;
  for (int unsigned round = 0; round < rounds; round++) begin
    logic        streaming;
    logic        paused;
    int unsigned short_before;
    int unsigned takes_before;
    int unsigned drains_before;

    store(fresh_line(0), partial_be(), SCOPE_SYS, 1);
    store(fresh_line(1), partial_be(), SCOPE_SYS, 1);
    wait_responses();
    short_before  = release_short_cycles;
    takes_before  = release_core_takes;
    drains_before = release_drain_ops;

    // The stream pauses while the release is queued, so that the release
    // is not left behind it in the driver queue
    streaming     = 1'b1;
    paused        = 1'b0;
    fork
      begin
        int unsigned count;
        count = 0;
        while (streaming && count < op_count) begin
          while (paused) @(posedge clk);
          store(fresh_line(2 + count % 2), partial_be(), SCOPE_WG, 0);
          count++;
        end
        streaming = 1'b0;
      end
      begin
        int unsigned waited;
        waited = 0;
        while (dut.u_tag.wb_credit_avail_i && waited < 2000) begin
          @(posedge clk);
          waited++;
        end
        repeat (8 + round % 8) @(posedge clk);
        paused = 1'b1;
        release_from(1);
        paused = 1'b0;
        while (release_open[1] && streaming) @(posedge clk);
        streaming = 1'b0;
      end
    join
    wait_release(1, 100_000);
    wait_idle();
    check_release_bound("wb_credit_starve", round);
    if (release_short_cycles > short_before && release_core_takes > takes_before
          && release_drain_ops >= drains_before + 2) begin
      reached++;
    end
  end
  $display("wb_credit_starve: %0d of %0d rounds short of credits with core takes, longest %0d",
           reached, rounds, longest_release);
  check_release_offers("wb_credit_starve");
  if (reached < rounds) begin
    fail($sformatf("%0d of %0d rounds reached the case", reached, rounds));
  end
endtask

// --------------------------------------------------------------------------
// Urgent walk op
// --------------------------------------------------------------------------

// Both ways of set 3 are held by misses with full target lists and set 1 by
// a miss with L2_TARGETS loads. A release over an overflowed journal walks
// the tags, and the reads are let go at a swept offset after the release,
// so the scan of set 3 waits behind the set 3 fills and their re-issued
// stores, with the set 1 fill and a partial store to bank 3 offered
// behind it.
task automatic test_urgent_walk();
  int unsigned walks_before;
  release_watch = 1'b1;
  p0_watch      = 1'b1;
  walks_before  = walks;
  for (int unsigned round = 0; round < rounds; round++) begin
    line_addr_t first;
    line_addr_t second;
    line_addr_t multi;

    // Overflow the journal from core 1
    store(fresh_line(0), partial_be(), SCOPE_SYS, 1);
    store(fresh_line(2), partial_be(), SCOPE_SYS, 1);
    wait_responses();

    // Held misses from core 0
    first              = fresh_line(3);
    second             = fresh_line(3);
    multi              = fresh_line(1);
    held_lines[first]  = 1'b1;
    held_lines[second] = 1'b1;
    held_lines[multi]  = 1'b1;
    load(first, SCOPE_WG, 0);
    for (int unsigned count = 1; count < L2_TARGETS; count++) begin
      store(first, partial_be(), SCOPE_WG, 0);
    end
    load(second, SCOPE_WG, 0);
    for (int unsigned count = 1; count < L2_TARGETS; count++) begin
      store(second, partial_be(), SCOPE_WG, 0);
    end
    for (int unsigned count = 0; count < L2_TARGETS; count++) load(multi, SCOPE_WG, 0);
    wait_sent();
    repeat (20) @(posedge clk);

    // Walk, the set 3 fills at the swept offset, and the set 1 fill and
    // the bank writer once an op of set 3 has waited
    release_from(1);
    fork
      begin
        repeat (round % 24) @(posedge clk);
        held_lines.delete(first);
        held_lines.delete(second);
      end
      begin
        int unsigned waited;
        waited = 0;
        while (!(maint_open && maint_wait >= round % 8 && maint_set == 3) && waited < 400) begin
          @(posedge clk);
          waited++;
        end
        held_lines.delete(multi);
        store(fresh_line(3), partial_be(), SCOPE_WG, 0);
      end
    join
    wait_release(1, 100_000);
    wait_idle();
    check_release_bound("urgent_walk", round);
  end
  $display("urgent_walk: %0d walks, longest maintenance wait %0d, %0d waits of %0d or more",
           walks - walks_before, longest_maint_wait, maint_long_waits, maint_wait_limit);
  $display("urgent_walk: behind a long wait %0d multi-load fill offers (%0d taken)",
           urgent_fill_offers, urgent_fill_takes);
  $display("urgent_walk: behind a long wait %0d bank writer offers (%0d taken)",
           urgent_writer_offers, urgent_writer_takes);
  $display("urgent_walk: %0d ops of the waiting op's set taken while it was urgent",
           urgent_set_takes);
  check_release_offers("urgent_walk");
  if (walks - walks_before < rounds) begin
    fail($sformatf("%0d walks in %0d rounds", walks - walks_before, rounds));
  end
  if (maint_long_waits == 0 || urgent_fill_offers == 0 || urgent_writer_offers == 0) begin
    fail("no maintenance op waited with a multi-load fill and a bank writer offered behind it");
  end
  if (urgent_fill_takes != 0 || urgent_writer_takes != 0 || urgent_set_takes != 0) begin
    fail("P0 took a multi-load fill, a bank writer or an op of the set of an urgent op");
  end
  if (max_maint_wait != 0 && longest_maint_wait > max_maint_wait) begin
    fail($sformatf("maintenance op waited %0d cycles, bound %0d", longest_maint_wait, max_maint_wait
         ));
  end
endtask

// --------------------------------------------------------------------------
// Release behind aligned fills
// --------------------------------------------------------------------------

// Both ways of set 0 are held by misses whose lists hold one load and
// L2_TARGETS - 1 stores. A release of core 1 is sent at a swept offset
// after the release of their reads.
task automatic test_release_behind_fills();
  int unsigned reached;
  reached       = 0;
  release_watch = 1'b1;
  p0_watch      = 1'b1;
  for (int unsigned round = 0; round < rounds; round++) begin
    line_addr_t  lines        [2];
    int          offset;
    int unsigned waits_before;

    store(fresh_line(2), partial_be(), SCOPE_SYS, 1);
    store(fresh_line(3), partial_be(), SCOPE_SYS, 1);
    wait_responses();

    foreach (lines[index]) begin
      lines[index]             = fresh_line(0);
      held_lines[lines[index]] = 1'b1;
      load(lines[index], SCOPE_WG, 0);
      for (int unsigned count = 1; count < L2_TARGETS; count++) begin
        store(lines[index], partial_be(), SCOPE_WG, 0);
      end
    end
    wait_sent();
    repeat (20) @(posedge clk);

    waits_before = release_internal_waits;
    offset       = int'(round % 24);
    if (offset < 0) begin
      release_from(1);
      repeat (-offset) @(posedge clk);
      held_lines.delete();
    end else begin
      held_lines.delete();
      repeat (offset) @(posedge clk);
      release_from(1);
    end
    wait_release(1, 100_000);
    wait_idle();
    check_release_bound("release_behind_fills", round);
    if (release_internal_waits > waits_before) reached++;
  end
  $display("release_behind_fills: %0d of %0d rounds held the release behind set 0 ops", reached,
           rounds);
  check_release_offers("release_behind_fills");
  if (release_conflict_offers == 0) begin
    fail("the release was never offered at P0 behind an op of its set index");
  end
  if (reached == 0 || reached < rounds / 2) begin
    fail($sformatf("%0d of %0d rounds reached the case", reached, rounds));
  end
endtask

// --------------------------------------------------------------------------
// Same-set follow sweep
// --------------------------------------------------------------------------

task automatic follow_trigger(int older, int unsigned set, line_addr_t line);
  unique case (older)
    OlderLoadMiss:  load(line, SCOPE_DEV, 0);
    OlderStoreMiss: store(line, partial_be(), SCOPE_WG, 0);
    OlderStoreHit:  store(line, partial_be(), SCOPE_WG, 0);
    OlderVictim:    load(line, SCOPE_WG, 0);
    OlderFill:      held_lines.delete(line);
    OlderTarget:    held_lines.delete(line);
    OlderMaint:     release_from(1);
    OlderScrub:     acquire();
    default:        ;
  endcase
endtask

task automatic follow_send(int follower, line_addr_t line, line_addr_t held);
  line_data_t data;
  unique case (follower)
    FollowLoad:  load(line, SCOPE_WG, 0);
    FollowStore: store(line, partial_be(), SCOPE_WG, 0);
    FollowAtomic: begin
      data = random_line();
      send(XOP_ATOMIC, SCOPE_DEV, line, byte_mask_t'(64'hf) << (4 * $urandom_range(15)), data,
           AMO_ADD, AMO_SIZE_32, '0, 0);
    end
    default:     held_lines.delete(held);
  endcase
endtask

// One older op of a kind and one follower sent gap cycles after it
task automatic follow_round(int older, int follower, int target, int unsigned gap);
  int unsigned set;
  line_addr_t  line;
  line_addr_t  other;
  line_addr_t  held;
  line_addr_t  victim;
  line_addr_t  aim;

  set    = $urandom_range(L2_SETS - 1);
  line   = fresh_line(set);
  other  = fresh_line(set);
  held   = '0;
  victim = '0;

  // A miss of another line of the set, its read held for the fill follower
  if (follower == FollowFill) begin
    held             = fresh_line(set);
    held_lines[held] = 1'b1;
    load(held, SCOPE_WG, 0);
  end

  // Misses find clean victims, so that they take no write-back credit
  unique case (older)
    OlderLoadMiss, OlderStoreMiss: begin
      load(fresh_line(set), SCOPE_WG, 0);
      if (follower != FollowFill) load(fresh_line(set), SCOPE_WG, 0);
    end
    OlderStoreHit: load(line, SCOPE_WG, 0);
    // The first store is the older of the two ways, so the tree PLRU
    // gives it up to the trigger load
    OlderVictim: begin
      victim = fresh_line(set);
      store(victim, partial_be(), SCOPE_WG, 0);
      if (follower != FollowFill) store(fresh_line(set), partial_be(), SCOPE_WG, 0);
    end
    OlderFill: begin
      held_lines[line] = 1'b1;
      load(line, SCOPE_WG, 0);
    end
    OlderTarget: begin
      held_lines[line] = 1'b1;
      load(line, SCOPE_WG, 0);
      store(line, partial_be(), SCOPE_WG, 0);
    end
    OlderMaint:    store(line, partial_be(), SCOPE_SYS, 1);
    OlderScrub:    load(line, SCOPE_SYS, 0);
    default:       ;
  endcase
  wait_sent();
  if (follower == FollowFill || older inside {OlderFill, OlderTarget}) begin
    repeat (16) @(posedge clk);
  end
  // The held load of the fill follower stays open
  if (older inside {OlderLoadMiss, OlderStoreMiss, OlderStoreHit, OlderVictim, OlderMaint,
                    OlderScrub}) begin
    while (pending.size() != 0 || expected.size() > 32'(follower == FollowFill)) @(posedge clk);
    repeat (8) @(posedge clk);
  end

  // The held fill is let go from 6 cycles before the trigger on
  aim = other;
  if (target == TargetSame) aim = line;
  if (target == TargetVictim) aim = victim;

  if (follower == FollowFill && gap < 6) begin
    follow_send(follower, line, held);
    repeat (6 - gap) @(posedge clk);
    follow_trigger(older, set, line);
  end else begin
    follow_trigger(older, set, line);
    repeat ((follower == FollowFill) ? gap - 6 : gap) @(posedge clk);
    follow_send(follower, aim, held);
  end
  if (follower == FollowFill) held_lines.delete(held);
  held_lines.delete(line);
  wait_idle();
endtask

task automatic test_follow_sweep();
  int unsigned closest;
  int unsigned pairs;
  int unsigned victim_pairs;
  int unsigned missing;
  int          olders       [$];
  p0_watch = 1'b1;
  olders = '{
      OlderLoadMiss,
      OlderStoreMiss,
      OlderStoreHit,
      OlderVictim,
      OlderFill,
      OlderTarget,
      OlderMaint,
      OlderScrub
  };
  foreach (olders[index]) begin
    int unsigned gaps;
    gaps = (olders[index] inside {OlderLoadMiss, OlderStoreMiss, OlderStoreHit, OlderVictim}) ?
          8 : 32;
    for (int follower = 0; follower < FollowerKinds; follower++) begin
      for (int target = 0; target < 3; target++) begin
        if (follower == FollowFill && target != TargetOther) continue;
        if (olders[index] != OlderVictim && target == TargetVictim) continue;
        for (int unsigned gap = 0; gap < gaps + ((follower == FollowFill) ? 6 : 0); gap++) begin
          for (int unsigned repeat_count = 0; repeat_count < rounds; repeat_count++) begin
            follow_round(olders[index], follower, target, gap);
          end
        end
      end
    end
  end
  // Coverage of every kind pair, line and distance that the bench can make
  score_follow(closest, pairs, victim_pairs);
  missing = 0;
  foreach (olders[index]) begin
    for (int follower = 0; follower < FollowerKinds; follower++) begin
      for (int target = 0; target < 3; target++) begin
        string counts;
        logic  short;
        if (follower == FollowFill && target != TargetOther) continue;
        if (olders[index] != OlderVictim && target == TargetVictim) continue;
        if (olders[index] == OlderScrub && target == TargetSame) continue;
        counts = "";
        short  = 1'b0;
        for (int unsigned distance = 0; distance < FollowDistances; distance++) begin
          counts = {
            counts, $sformatf(" %4d", follow_seen[olders[index]][follower][target][distance])
          };
          if (follow_seen[olders[index]][follower][target][distance] == 0) begin
            short = 1'b1;
            missing++;
          end
        end
        $display("follow: %-24s %-6s %-11s%s%s", older_names[olders[index]],
                 follower_names[follower], target_names[target], counts, short ? "  missing" : "");
      end
    end
  end
  $display("follow: closest same-set issue %0d cycles, %0d port view errors, %0d bins missing",
           closest, p0_step_errors, missing);
  $display("follow: %0d pairs two cycles apart, %0d of them on the older op's victim line", pairs,
           victim_pairs);
  $display("follow: %0d scrub and %0d maintenance ops whose set field differs from their address",
           set_field_differs[0], set_field_differs[1]);
  if (p0_step_errors != 0) fail("hit or miss event without a core op four cycles before");
  if (missing != 0) fail($sformatf("%0d follow bins not reached", missing));
  if (victim_pairs == 0) fail("no follower issued two cycles behind the eviction of its line");
endtask

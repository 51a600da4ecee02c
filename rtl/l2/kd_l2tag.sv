// ============================================================================
// kd_l2tag.sv
// L2 tag array, replacement and lookup pipeline
// ============================================================================

`include "kd_assert.svh"

module kd_l2tag
  import kd_pkg::*;
  import kd_l2_pkg::*;
(
  input  logic      clk_i,
  input  logic      rst_ni,
  input  slice_id_t slice_id_i,
  input  epoch_t    epoch_i,
  input  logic      clear_current_i,
  output logic      init_done_o,

  input  logic      fill_valid_i,
  output logic      fill_ready_o,
  input  kd_l2_op_t fill_op_i,
  input  logic      target_valid_i,
  output logic      target_ready_o,
  input  kd_l2_op_t target_op_i,
  input  logic      far_valid_i,
  output logic      far_ready_o,
  input  kd_l2_op_t far_op_i,
  input  logic      maint_valid_i,
  output logic      maint_ready_o,
  input  kd_l2_op_t maint_op_i,
  input  logic      maint_urgent_i,
  input  logic      core_valid_i,
  output logic      core_ready_o,
  input  kd_l2_op_t core_op_i,
  input  logic      scrub_valid_i,
  input  logic      scrub_urgent_i,
  output logic      scrub_ready_o,
  input  kd_l2_op_t scrub_op_i,
  output logic      scrub_done_o,
  output l2_set_t   scrub_done_set_o,
  input  logic      delayed_valid_i,
  output logic      delayed_ready_o,
  input  kd_l2_op_t delayed_op_i,
  output logic      delayed_pass_o,

  output logic     acquire_valid_o,
  output core_id_t acquire_src_o,
  output src_tag_t acquire_tag_o,
  input  logic     acquire_park_i,
  output logic     stamp_o,
  input  logic     wb_hold_i,

  output logic  replay_o,
  output logic  core_pass_o,
  output slot_t core_pass_slot_o,

  output line_addr_t    mshr_lookup_addr_o,
  input  logic          mshr_lookup_hit_i,
  input  mshr_id_t      mshr_lookup_id_i,
  input  way_vec_t      mshr_locked_i,
  output mshr_id_t      mshr_info_id_o,
  input  kd_mshr_info_t mshr_info_i,
  input  mshr_vec_t     mshr_free_i,
  input  mshr_vec_t     mshr_current_i,
  output logic          mshr_cmd_valid_o,
  output kd_mshr_cmd_t  mshr_cmd_o,

  output line_addr_t   wb_lookup_addr_o,
  input  logic         wb_lookup_hit_i,
  input  kd_wb_match_t wb_lookup_i,
  input  logic         wb_pending_i,
  input  logic         wb_credit_avail_i,
  output logic         wb_credit_take_o,
  input  logic         wb_reserve_i,

  input  logic       rsp_credit_i,
  output rsp_count_t rsp_credits_o,
  output logic       dop_valid_o,
  output kd_l2_dop_t dop_o,

  output logic    journal_valid_o,
  output l2_set_t journal_set_o,
  output l2_way_t journal_way_o,
  output logic    stat_hit_o,
  output logic    stat_miss_o,

  output logic       scan_valid_o,
  output way_vec_t   scan_ways_o,
  output l2_set_t    scan_set_o,
  output ops_ahead_t ops_ahead_o
);

  localparam l2_set_t LastSet = l2_set_t'(L2_SETS - 1);

  // --------------------------------------------------------------------------
  // Tag initialization
  // --------------------------------------------------------------------------

  logic    init_busy_q;
  l2_set_t init_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_busy_q <= 1'b1;
      init_set_q  <= '0;
    end else if (init_busy_q) begin
      init_set_q <= init_set_q + 1'b1;
      if (init_set_q == LastSet) begin
        init_busy_q <= 1'b0;
      end
    end
  end

  assign init_done_o = !init_busy_q;

  // --------------------------------------------------------------------------
  // Stage registers
  // --------------------------------------------------------------------------

  logic          p1_valid_q;
  kd_l2_op_t     p1_op_q;

  logic          p2_valid_q;
  kd_l2_op_t     p2_op_q;
  logic          p2_mshr_hit_q;
  mshr_id_t      p2_mshr_id_q;
  way_vec_t      p2_locked_q;
  logic          p2_wb_hit_q;
  logic          p2_wb_pending_q;
  kd_wb_match_t  p2_wb_q;
  logic          p2_follow_q;

  logic          p3_valid_q;
  kd_l2_op_t     p3_op_q;
  kd_l2_lookup_t p3_lookup_q;
  kd_mshr_info_t p3_info_q;
  tag_row_t      p3_row_q;
  plru_t         p3_plru_q;

  logic          p4_valid_q;
  logic          p4_setless_q;
  l2_set_t       p4_set_q;
  tag_row_t      p4_row_q;
  plru_t         p4_plru_q;
  // The replay, credit and tag entry fields are spent by P4
  // verilator lint_off UNUSEDSIGNAL
  kd_l2_action_t p4_action_q;
  // verilator lint_on UNUSEDSIGNAL

  logic          replay;

  // --------------------------------------------------------------------------
  // P0 arbitration and set conflict
  // --------------------------------------------------------------------------

  l2_set_t       p1_set;
  l2_set_t       p2_set;
  l2_set_t       p3_set;
  logic          p1_busy;
  logic          p2_busy;
  logic          p3_busy;
  logic          p4_busy;
  logic          delayed_go;
  logic          fill_go;
  logic          target_go;
  logic          far_go;
  logic          maint_go;
  logic          core_go;
  logic          scrub_go;
  logic          maint_clear;
  logic          accept;
  kd_l2_op_t     p0_op;
  l2_set_t       scrub_set;

  assign p1_set    = p1_op_q.set;
  assign p2_set    = p2_op_q.set;
  assign p3_set    = p3_op_q.set;
  assign scrub_set = set_of(scrub_op_i.addr);

  // System acquires and releases and the delayed advance read and write no
  // set, so they neither wait for nor hold one
  function automatic logic setless(kd_l2_source_e source, kd_xop_e op);
    return (source == SOURCE_EPOCH)
        || (source == SOURCE_CORE && op inside {XOP_SYS_ACQ, XOP_SYS_REL});
  endfunction

  assign p1_busy = p1_valid_q && !setless(p1_op_q.source, p1_op_q.op);
  assign p2_busy = p2_valid_q && !setless(p2_op_q.source, p2_op_q.op);
  assign p3_busy = p3_valid_q && !setless(p3_op_q.source, p3_op_q.op);
  assign p4_busy = p4_valid_q && !p4_setless_q;

  // Plain core loads and stores and fills may follow an older such op of
  // their set two cycles behind when their lines differ. The follower reads
  // the tag row in P1 while the older op is in P3 and takes its P4 update in
  // P2 (section 5.2.3). Same-set ops are never three cycles apart, because
  // the follower's P1 read would meet the P4 write of its row.
  function automatic logic follows(kd_l2_source_e source, kd_xop_e op);
    return (source == SOURCE_FILL) || (source == SOURCE_CORE && op inside {XOP_READ, XOP_WRITE});
  endfunction

  // The P2 op may lead a follower
  logic    p2_lead;
  l2_tag_t p2_tag;

  assign p2_lead = follows(p2_op_q.source, p2_op_q.op);
  assign p2_tag  = tag_of(p2_op_q.addr);

  // An older op in P1 or P3 may still write the set, and so may an older op
  // in P2 unless the offered op may follow it. The P4 update of an older op
  // is seen by the P1 read of the next cycle, or forwarded to a follower in
  // P2, so P4 holds nothing. Lines of one set differ exactly in their tags.
  function automatic logic set_busy(l2_set_t set, l2_tag_t tag, logic follow);
    return (p1_busy && p1_set == set) || (p3_busy && p3_set == set)
        || (p2_busy && p2_set == set && !(follow && p2_lead && p2_tag != tag));
  endfunction

  // The op issued two cycles ago writes its bank in D2 in the cycle that an
  // op issued now reads or writes in D0
  function automatic logic bank_busy(bank_t bank);
    return p2_valid_q && p2_op_q.bank_write && (bank_t'(p2_set) == bank);
  endfunction

  function automatic logic uses_bank(kd_l2_source_e source, kd_xop_e op);
    return (source inside {SOURCE_FILL, SOURCE_TARGET, SOURCE_MAINT})
        || (source == SOURCE_CORE && !(op inside {XOP_SYS_ACQ, XOP_SYS_REL}));
  endfunction

  function automatic logic op_clear(kd_l2_source_e source, kd_xop_e op, l2_set_t set,
                                    line_addr_t addr);
    return !set_busy(set, tag_of(addr), follows(source, op)) &&
        !(uses_bank(source, op) && bank_busy(bank_t'(set)));
  endfunction

  // An urgent maintenance op keeps new ops of its set, writers of its bank
  // and fills that hold D2 for more than a cycle out of P0
  logic    urgent;
  logic    urgent_held;
  l2_set_t urgent_set;
  logic    fill_single;

  assign urgent_held = maint_urgent_i && !wb_hold_i;
  assign urgent      = maint_valid_i && urgent_held;
  assign urgent_set  = maint_op_i.set;
  assign fill_single = (fill_op_i.credits <= target_count_t'(1));

  function automatic logic urgent_block(l2_set_t set, logic has_set, logic bank_write,
                                        logic long_fill);
    return (has_set && set == urgent_set) || (bank_write && bank_t'(set) == bank_t'(urgent_set))
        || long_fill;
  endfunction

  // Conflict terms without the maintenance valid
  logic fill_open;
  logic fill_blocked;
  logic target_open;
  logic target_blocked;
  logic far_open;
  logic far_blocked;
  logic core_lines_differ;
  logic core_open_differ;
  logic core_open_same;
  logic core_blocked;
  logic core_has_set;
  logic scrub_open;
  logic scrub_blocked;

  assign core_has_set = !setless(core_op_i.source, core_op_i.op);

  always_comb begin
    fill_open = op_clear(fill_op_i.source, fill_op_i.op, fill_op_i.set, fill_op_i.addr);
    fill_blocked = urgent_block(fill_op_i.set, 1'b1, fill_op_i.bank_write, !fill_single);
    target_open = op_clear(target_op_i.source, target_op_i.op, target_op_i.set, target_op_i.addr);
    target_blocked = urgent_block(target_op_i.set, 1'b1, target_op_i.bank_write, 1'b0);
    far_open = op_clear(far_op_i.source, far_op_i.op, far_op_i.set, far_op_i.addr);
    far_blocked = urgent_block(far_op_i.set, 1'b1, far_op_i.bank_write, 1'b0);
    maint_clear = op_clear(maint_op_i.source, maint_op_i.op, maint_op_i.set, maint_op_i.addr);
    core_blocked = urgent_block(core_op_i.set, core_has_set, core_op_i.bank_write, 1'b0);
    scrub_open = !set_busy(scrub_set, '0, 1'b0);
    scrub_blocked = (scrub_set == urgent_set);
  end

  // The line compare of the follow check is the latest core term, so the
  // core conflict check is formed for both of its results
  function automatic logic core_clear_if(logic lines_differ);
    logic busy;
    logic bank_held;
    busy = (p1_busy && p1_set == core_op_i.set) || (p3_busy && p3_set == core_op_i.set)
        || (p2_busy && p2_set == core_op_i.set
        && !(follows(core_op_i.source, core_op_i.op) && p2_lead && lines_differ));
    bank_held = uses_bank(core_op_i.source, core_op_i.op) && bank_busy(bank_t'(core_op_i.set));
    return (!busy && !bank_held) || !core_has_set;
  endfunction

  assign core_lines_differ = (p2_tag != tag_of(core_op_i.addr));
  assign core_open_differ  = core_clear_if(1'b1);
  assign core_open_same    = core_clear_if(1'b0);

  // --------------------------------------------------------------------------
  // Response credits and data-stage holds
  // --------------------------------------------------------------------------

  // One credit per response an op may give in D2, taken here only. A fill
  // short of credits reserves them, so no lower source takes one meanwhile.
  // A fill answering k loads holds D2 for k cycles, so the data stage is
  // kept free for the k - 1 cycles after it.
  localparam rsp_count_t CreditsInit = rsp_count_t'(RSP_DEPTH);

  rsp_count_t    credits_q;
  rsp_count_t    credits_take;
  rsp_count_t    credits_back;
  target_count_t data_hold_q;
  logic          data_hold;
  logic          fill_fits;
  logic          one_fits;
  logic          reserve;

  assign data_hold     = (data_hold_q != '0);
  assign fill_fits     = (rsp_count_t'(fill_op_i.credits) <= credits_q);
  assign one_fits      = (credits_q != '0);
  assign reserve       = fill_valid_i && !fill_fits;

  assign rsp_credits_o = credits_q;

  // The delayed advance and internal ops first, then the ingress head, then
  // the scrubber. An urgent scrubber takes turns with the ingress head, so
  // requests behind a parked acquire keep every other slot. An op held by
  // the set-conflict check lets a lower source go. Way ops wait while a
  // parked acquire holds the write-back credits.
  logic scrub_last_q;

  // A core op that may issue now only as a follower two cycles behind an
  // older op of its set (section 5.2.3) is held in the next two cycles. A
  // fill that may issue in the next cycle as well yields this cycle to it,
  // never twice in a row, so that the set's chain keeps its slot. The fill
  // is then clear of set, bank and credits in the next cycle.
  logic core_follow_slot;
  logic fill_next_clear;
  logic fill_yield;
  logic fill_yield_q;

  assign core_follow_slot = core_valid_i && one_fits && !data_hold && core_has_set
      && p2_busy && (p2_set == core_op_i.set);
  assign fill_next_clear = !(p2_busy && p2_set == fill_op_i.set) && (fill_op_i.set != core_op_i.set)
      && !(p1_valid_q && p1_op_q.bank_write && bank_t'(p1_set) == bank_t'(fill_op_i.set))
      && (rsp_count_t'(fill_op_i.credits) < credits_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_last_q <= 1'b0;
      fill_yield_q <= 1'b0;
    end else begin
      scrub_last_q <= scrub_go;
      fill_yield_q <= fill_yield;
    end
  end

  // Grants for one value of each late term: the core conflict check, the
  // maintenance valid and the replay. The grants are formed for every value
  // from the early terms, and the late terms pick among them last.
  typedef struct packed {
    logic delayed;
    logic fill;
    logic target;
    logic far_result;
    logic maint;
    logic core;
    logic scrub;
    logic yield;
  } grants_t;

  function automatic grants_t arbitrate(logic core_free, logic maint_offer, logic replay_now);
    logic urgent_now;
    logic fill_offer;
    logic yield;
    logic delayed;
    logic fill;
    logic target;
    logic far_result;
    logic maint;
    logic core;
    logic scrub;

    urgent_now = maint_offer && urgent_held;
    fill_offer = fill_valid_i && fill_open && !(urgent_now && fill_blocked) && fill_fits
        && !data_hold;
    yield = fill_offer && core_free && core_follow_slot && fill_next_clear && !fill_yield_q
        && !delayed_valid_i && !urgent_now && !target_valid_i && !far_valid_i && !maint_offer
        && !scrub_valid_i;

    delayed = 1'b0;
    fill = 1'b0;
    target = 1'b0;
    far_result = 1'b0;
    maint = 1'b0;
    core = 1'b0;
    scrub = 1'b0;
    if (init_done_o) begin
      if (delayed_valid_i) begin
        delayed = 1'b1;
      end else if (urgent_now && maint_clear && !data_hold) begin
        maint = 1'b1;
      end else if (fill_offer) begin
        // A replay in the cycle of a yield leaves it empty
        fill = !yield;
        core = yield && !replay_now;
      end else if (target_valid_i && target_open && !(urgent_now && target_blocked) && one_fits
                   && !reserve && !data_hold) begin
        target = 1'b1;
      end else if (far_valid_i && far_open && !(urgent_now && far_blocked) && one_fits
                   && !reserve && !data_hold) begin
        far_result = 1'b1;
      end else if (maint_offer && maint_clear && !wb_hold_i && !data_hold) begin
        maint = 1'b1;
      end else if (scrub_valid_i && scrub_open && !(urgent_now && scrub_blocked) && scrub_urgent_i
                   && !scrub_last_q) begin
        scrub = 1'b1;
      end else if (core_valid_i && core_free && !(urgent_now && core_blocked) && !replay_now
                   && one_fits && !reserve && !data_hold) begin
        core = 1'b1;
      end else if (scrub_valid_i && scrub_open && !(urgent_now && scrub_blocked)) begin
        scrub = 1'b1;
      end
    end
    return {delayed, fill, target, far_result, maint, core, scrub, yield};
  endfunction

  // Grants by case, indexed by the core conflict check, the maintenance
  // valid and the replay
  // verilator lint_off UNUSEDSIGNAL
  logic [7:0] delayed_of;
  logic [7:0] target_of;
  logic [7:0] far_of;
  logic [7:0] maint_of;
  // verilator lint_on UNUSEDSIGNAL
  logic [7:0] fill_of;
  logic [7:0] core_of;
  logic [7:0] scrub_of;
  logic [7:0] yield_of;

  always_comb begin
    for (int unsigned index = 0; index < 8; index++) begin
      {delayed_of[index], fill_of[index], target_of[index], far_of[index], maint_of[index],
       core_of[index], scrub_of[index], yield_of[index]} =
          arbitrate(index[2], index[1], index[0]);
    end
  end

  function automatic logic late_pick(logic [7:0] cases);
    logic open;
    logic held;
    open = maint_valid_i ? (replay ? cases[7] : cases[6]) : (replay ? cases[5] : cases[4]);
    held = maint_valid_i ? (replay ? cases[3] : cases[2]) : (replay ? cases[1] : cases[0]);
    return core_lines_differ ? (core_open_differ ? open : held) : (core_open_same ? open : held);
  endfunction

  // The fill grant and the yield do not depend on the replay
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic late_pick_held(logic [7:0] cases);
    logic open;
    logic held;
    open = maint_valid_i ? cases[6] : cases[4];
    held = maint_valid_i ? cases[2] : cases[0];
    return core_lines_differ ? (core_open_differ ? open : held) : (core_open_same ? open : held);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Each grant is taken from the cases of only the late terms it depends on.
  // The delayed advance ranks first and depends on none of them, and the
  // sources above the core request do not depend on the replay or on the
  // core conflict check.
  logic fill_other;
  logic scrub_other;

  assign delayed_go = delayed_of[0];
  assign fill_go = late_pick_held(fill_of);
  assign target_go = maint_valid_i ? target_of[2] : target_of[0];
  assign far_go = maint_valid_i ? far_of[2] : far_of[0];
  assign maint_go = maint_valid_i ? maint_of[2] : maint_of[0];
  assign core_go = late_pick(core_of);
  assign scrub_go = late_pick(scrub_of);
  assign fill_yield = late_pick_held(yield_of);

  // Grants as if the core request were held, which name the op issued
  // whenever the core request does not go
  assign fill_other = maint_valid_i ? fill_of[2] : fill_of[0];
  assign scrub_other = maint_valid_i ? scrub_of[2] : scrub_of[0];

  assign delayed_ready_o = delayed_go;
  assign fill_ready_o = fill_go;
  assign target_ready_o = target_go;
  assign far_ready_o = far_go;
  assign maint_ready_o = maint_go;
  assign core_ready_o = core_go;
  assign scrub_ready_o = scrub_go;
  assign accept = delayed_go || fill_go || target_go || far_go || maint_go || core_go || scrub_go;

  // P1 loads the op of the grant in every cycle, and an op left in P1 with
  // its valid low is never read. The core grant, the latest select, is
  // applied last.
  kd_l2_op_t other_op;

  always_comb begin
    unique case (1'b1)
      delayed_go: other_op = delayed_op_i;
      fill_other: other_op = fill_op_i;
      target_go:  other_op = target_op_i;
      far_go:     other_op = far_op_i;
      maint_go:   other_op = maint_op_i;
      default:    other_op = scrub_op_i;
    endcase
    if (scrub_other) begin
      other_op.set = scrub_set;
    end
    p0_op = core_go ? core_op_i : other_op;
  end

  assign credits_take = accept ? rsp_count_t'(p0_op.credits) : '0;

  // Write-back credit takers
  //
  // An op issued now may take a write-back credit at P3 only if it is marked
  // here. Core requests and targets issued while a way op reserves the
  // credits are left unmarked, so the journal counts only marked ops ahead.
  logic p0_take;
  logic p1_take_q;
  logic p2_take_q;
  logic p3_take_q;
  logic p3_credit_open;

  assign p0_take = (maint_go && maint_op_i.maint inside {MAINT_DRAIN, MAINT_FLUSH, MAINT_INVAL})
      || (!wb_reserve_i && (target_go
      || (core_go && !(core_op_i.op inside {XOP_SYS_ACQ, XOP_SYS_REL}))));

  // Credits come back from ops cancelled by a replay, from ops that give
  // fewer responses than they took credits for, and from the queue
  logic          p1_cancel;
  logic          p2_cancel;
  target_count_t p3_refund;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q   <= CreditsInit;
      data_hold_q <= '0;
    end else begin
      credits_q <= credits_q - credits_take + credits_back;
      if (fill_go && fill_op_i.credits > target_count_t'(1)) begin
        data_hold_q <= fill_op_i.credits - 1'b1;
      end else if (data_hold) begin
        data_hold_q <= data_hold_q - 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // P1 tag and PLRU read, address match
  // --------------------------------------------------------------------------

  // A set row holds the tag entries of every way and the PLRU bits of the
  // set, so the PLRU is read in P1 and written in P4 beside the tags.
  logic     [SET_ROW_W-1:0] set_rdata;
  logic     [SET_ROW_W-1:0] set_wdata;
  logic                     tag_we;
  l2_set_t                  tag_waddr;
  tag_row_t                 tag_wdata;
  plru_t                    plru_wdata;

  assign mshr_lookup_addr_o = p1_op_q.addr;
  assign wb_lookup_addr_o   = p1_op_q.addr;

  assign set_wdata          = {plru_wdata, tag_wdata};

  // A setless op does not read the set row. Its P1 may meet the P4 write of
  // the same set, so the row would be undefined anyway, and its lookup
  // results are never used.
  kd_ram_1r1w #(
    .WIDTH(SET_ROW_W),
    .DEPTH(L2_SETS)
  ) u_tags (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .re_i   (p1_busy),
    .raddr_i(p1_set),
    .rdata_o(set_rdata),
    .we_i   (tag_we),
    .waddr_i(tag_waddr),
    .wdata_i(set_wdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
      p1_op_q    <= '0;
      p1_take_q  <= 1'b0;
    end else begin
      p1_valid_q <= accept;
      p1_take_q  <= p0_take;
      p1_op_q    <= p0_op;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_valid_q      <= 1'b0;
      p2_op_q         <= '0;
      p2_mshr_hit_q   <= 1'b0;
      p2_mshr_id_q    <= '0;
      p2_locked_q     <= '0;
      p2_wb_hit_q     <= 1'b0;
      p2_wb_pending_q <= 1'b0;
      p2_wb_q         <= '0;
      p2_take_q       <= 1'b0;
      p2_follow_q     <= 1'b0;
    end else begin
      p2_valid_q      <= p1_valid_q && !p1_cancel;
      p2_take_q       <= p1_take_q && !p1_cancel;
      p2_op_q         <= p1_op_q;
      p2_mshr_hit_q   <= mshr_lookup_hit_i;
      p2_mshr_id_q    <= mshr_lookup_id_i;
      p2_locked_q     <= mshr_locked_i;
      p2_wb_hit_q     <= wb_lookup_hit_i;
      p2_wb_pending_q <= wb_pending_i;
      p2_wb_q         <= wb_lookup_i;
      // A follower in P1 meets its older op in P3, and in P2 the same op in P4
      p2_follow_q     <= p1_busy && p3_busy && (p1_set == p3_set);
    end
  end

  // --------------------------------------------------------------------------
  // P2 compare, freshness and victim
  // --------------------------------------------------------------------------

  tag_row_t         p2_row;
  plru_t            p2_plru;
  way_vec_t         p2_match;
  way_vec_t         p2_free_ways;
  way_vec_t         p2_open_ways;
  l2_way_t          p2_hit_way;
  logic             p2_hit;
  l2_way_t          p2_free_way;
  logic             p2_free_found;
  l2_way_t          p2_victim_way;
  kd_l2_tag_entry_t p2_hit_entry;
  logic             p2_fresh;

  // Same-set follow
  //
  // A follower read the tag row in P1 before its older op, now in P4,
  // writes it, and sampled the MSHR locks and the data-stage write-backs
  // before that op allocates or reaches D0. It takes the row and the PLRU
  // as P4 writes them, the way that P4 allocates an MSHR on, and the line
  // that P4 evicts. Its own line differs, so its MSHR hit and entry view
  // are unchanged. An op replayed at P3 never reaches P4.
  logic             p2_follow;
  logic             p2_follow_row;
  logic             p2_follow_evict;
  way_vec_t         p2_locked;
  logic             p2_wb_pending;

  assign p2_follow = p2_follow_q && p4_valid_q;
  assign p2_follow_row = p2_follow && tag_we;
  assign p2_follow_evict = p2_follow && p4_action_q.dop_valid && p4_action_q.dop.evict
      && (p4_action_q.dop.evict_addr == p2_op_q.addr);

  assign p2_row = p2_follow_row ? tag_wdata : tag_row_t'(set_rdata[TAG_ROW_W-1:0]);
  assign p2_plru = p2_follow_row ? plru_wdata : set_rdata[SET_ROW_W-1:TAG_ROW_W];

  always_comb begin
    p2_locked = p2_locked_q;
    if (p2_follow && p4_action_q.cmd_valid && p4_action_q.cmd.cmd == MSHR_ALLOC) begin
      p2_locked[p4_action_q.cmd.way] = 1'b1;
    end
  end

  // A victim of the older op counts as a write-back that cannot forward
  // (section 5.5, rule 4), as one in D0 to D2 does
  assign p2_wb_pending = p2_wb_pending_q || p2_follow_evict;

  always_comb begin
    for (int unsigned way = 0; way < L2_WAYS; way++) begin
      p2_match[way]     = p2_row[way].valid && (p2_row[way].tag == tag_of(p2_op_q.addr));
      p2_free_ways[way] = !p2_row[way].valid && !p2_locked[way];
    end
  end

  assign p2_open_ways = ~p2_locked;

  kd_prio_enc #(
    .N(L2_WAYS)
  ) u_hit_enc (
    .req_i  (p2_match),
    .idx_o  (p2_hit_way),
    .valid_o(p2_hit)
  );

  kd_prio_enc #(
    .N(L2_WAYS)
  ) u_free_enc (
    .req_i  (p2_free_ways),
    .idx_o  (p2_free_way),
    .valid_o(p2_free_found)
  );

  assign p2_hit_entry = p2_row[p2_hit_way];

  assign p2_victim_way = p2_free_found ? p2_free_way : plru_victim(p2_plru, p2_open_ways);

  // A system-scope access never trusts a line that is not yet S
  assign p2_fresh       = p2_hit_entry.sys ? (p2_hit_entry.epoch == epoch_i)
                                           : (p2_op_q.scope != SCOPE_SYS);

  assign mshr_info_id_o = (p2_op_q.source inside {SOURCE_FILL, SOURCE_TARGET, SOURCE_FAR})
      ? p2_op_q.mshr : p2_mshr_id_q;

  // MSHR for a P3 allocation
  //
  // The free vector is encoded in P2 so that no P3 output waits on it. The
  // entry that P4 takes now and the one that the op in P3 may take next
  // cycle are left out, and an entry freed now is seen one op later.
  mshr_vec_t p2_alloc_free;
  mshr_id_t  p2_alloc_id;
  logic      p2_alloc_found;
  mshr_id_t  p3_alloc_id_q;
  logic      p3_alloc_found_q;

  always_comb begin
    p2_alloc_free = mshr_free_i;
    if (p4_valid_q && p4_action_q.cmd_valid && p4_action_q.cmd.cmd == MSHR_ALLOC) begin
      p2_alloc_free = p2_alloc_free & ~mshr_onehot(p4_action_q.cmd.id);
    end
    if (p3_valid_q && p3_alloc_found_q) begin
      p2_alloc_free = p2_alloc_free & ~mshr_onehot(p3_alloc_id_q);
    end
  end

  kd_prio_enc #(
    .N(L2_MSHRS)
  ) u_alloc_enc (
    .req_i  (p2_alloc_free),
    .idx_o  (p2_alloc_id),
    .valid_o(p2_alloc_found)
  );

  // A fill that installs an S line with F set, decoded ahead of P3
  logic p2_stamp;
  logic p3_stamp_q;

  assign p2_stamp = p2_valid_q && (p2_op_q.source == SOURCE_FILL) && !p2_op_q.err
      && mshr_info_i.sys && mshr_info_i.fresh_sys;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p3_valid_q       <= 1'b0;
      p3_op_q          <= '0;
      p3_lookup_q      <= '0;
      p3_info_q        <= '0;
      p3_row_q         <= '0;
      p3_plru_q        <= '0;
      p3_take_q        <= 1'b0;
      p3_alloc_id_q    <= '0;
      p3_alloc_found_q <= 1'b0;
      p3_stamp_q       <= 1'b0;
    end else begin
      p3_alloc_id_q            <= p2_alloc_id;
      p3_alloc_found_q         <= p2_alloc_found;
      p3_stamp_q               <= p2_stamp;
      p3_valid_q               <= p2_valid_q && !p2_cancel;
      p3_take_q                <= p2_take_q && !p2_cancel;
      p3_op_q                  <= p2_op_q;
      p3_lookup_q.hit          <= p2_hit;
      p3_lookup_q.hit_way      <= p2_hit_way;
      p3_lookup_q.hit_entry    <= p2_hit_entry;
      p3_lookup_q.fresh        <= p2_fresh;
      p3_lookup_q.victim_found <= (p2_open_ways != '0);
      p3_lookup_q.victim_way   <= p2_victim_way;
      p3_lookup_q.victim_entry <= p2_row[p2_victim_way];
      p3_lookup_q.locked       <= p2_locked;
      p3_lookup_q.mshr_hit     <= p2_mshr_hit_q;
      p3_lookup_q.mshr_id      <= p2_mshr_id_q;
      p3_lookup_q.wb_hit       <= p2_wb_hit_q;
      p3_lookup_q.wb_pending   <= p2_wb_pending;
      p3_lookup_q.wb           <= p2_wb_q;
      p3_info_q                <= mshr_info_i;
      p3_row_q                 <= p2_row;
      p3_plru_q                <= p2_plru;
    end
  end

  // --------------------------------------------------------------------------
  // P3 action and replay
  // --------------------------------------------------------------------------

  kd_l2_action_t action;
  tag_row_t      next_row;
  logic          p3_core;
  logic          clear_shadow;
  logic          fill_current;

  // Under a reservation only the way op itself sees the credits
  assign p3_credit_open = p3_take_q && (p3_op_q.source == SOURCE_MAINT || !wb_reserve_i);

  kd_l2action u_action (
    .slice_id_i       (slice_id_i),
    .epoch_i          (epoch_i),
    .op_i             (p3_op_q),
    .lookup_i         (p3_lookup_q),
    .info_i           (p3_info_q),
    .alloc_found_i    (p3_alloc_found_q),
    .alloc_id_i       (p3_alloc_id_q),
    .wb_credit_avail_i(wb_credit_avail_i && p3_credit_open),
    .wb_hold_i        (wb_hold_i),
    .acquire_park_i   (acquire_park_i),
    .row_i            (p3_row_q),
    .action_o         (action)
  );

  always_comb begin
    next_row = p3_row_q;
    if (action.tag_write) begin
      next_row[action.way] = action.entry;
    end
    if (action.scrub) begin
      next_row = scrub_row(p3_row_q, p3_lookup_q.locked, epoch_i);
    end
    for (int unsigned way = 0; way < L2_WAYS; way++) begin
      if (action.scan) begin
        next_row[way].journaled = 1'b0;
      end
      if (action.invalidate[way]) begin
        next_row[way].valid = 1'b0;
      end
    end
  end

  assign p3_core          = p3_valid_q && (p3_op_q.source == SOURCE_CORE);
  assign replay           = p3_core && action.replay;
  assign replay_o         = replay;
  assign core_pass_o      = p3_core && !action.replay;
  assign core_pass_slot_o = p3_op_q.slot;
  assign wb_credit_take_o = p3_valid_q && !action.replay && action.take_wb;

  // Credits that the ops in P1 to P3 will not use
  assign p1_cancel        = replay && p1_valid_q && (p1_op_q.source == SOURCE_CORE);
  assign p2_cancel        = replay && p2_valid_q && (p2_op_q.source == SOURCE_CORE);

  always_comb begin
    p3_refund = '0;
    if (p3_valid_q) begin
      p3_refund = p3_op_q.credits;
      if (!action.replay && action.dop_valid) begin
        p3_refund = p3_op_q.credits - action.dop.rsp_count;
      end
    end
  end

  assign credits_back = rsp_count_t'(p3_refund) + rsp_count_t'(rsp_credit_i)
      + (p1_cancel ? rsp_count_t'(p1_op_q.credits) : '0)
      + (p2_cancel ? rsp_count_t'(p2_op_q.credits) : '0);

  // An acquire is served or parked here. The epoch changes at the end of
  // this cycle and the current bits at the end of the next one.
  assign acquire_valid_o = p3_core && (p3_op_q.op == XOP_SYS_ACQ);
  assign acquire_src_o = p3_op_q.src;
  assign acquire_tag_o = p3_op_q.tag;
  assign delayed_pass_o = p3_valid_q && (p3_op_q.source == SOURCE_EPOCH);

  // Every acquire and delayed advance in P3 counts as a clear for the fill
  // in P4, parked or not, because the registered clear reaches kd_mshr only
  // in the next cycle
  assign clear_shadow = acquire_valid_o || delayed_pass_o;

  // A fill that may install an S line with F set stamps at P3, one stage
  // ahead of its tag write, so that an acquire right behind it already sees
  // the flag. Its current bit is not known yet and is not waited for.
  assign stamp_o = p3_valid_q && p3_stamp_q;

  // --------------------------------------------------------------------------
  // P4 tag, PLRU and MSHR update
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p4_valid_q   <= 1'b0;
      p4_setless_q <= 1'b0;
      p4_set_q     <= '0;
      p4_row_q     <= '0;
      p4_plru_q    <= '0;
      p4_action_q  <= '0;
    end else begin
      p4_valid_q   <= p3_valid_q && !action.replay;
      p4_setless_q <= setless(p3_op_q.source, p3_op_q.op);
      p4_set_q     <= p3_set;
      p4_row_q     <= next_row;
      p4_plru_q    <= action.plru_touch ? plru_touch(p3_plru_q, action.way) : p3_plru_q;
      p4_action_q  <= action;
    end
  end

  // Scans and scrubs rewrite the whole row
  logic p4_row_write;

  assign p4_row_write = p4_action_q.tag_write || p4_action_q.scan || p4_action_q.scrub;

  // A fill takes E and the current bit that decides F in the same cycle. An
  // epoch read any later than the bit could install data read before an
  // acquire as full and fresh under the new epoch. The acquire's P3 cycle
  // and the clear pulse after it both count as earlier than the bit.
  assign fill_current = mshr_current_i[p4_action_q.cmd.id] && !clear_current_i && !clear_shadow;

  always_comb begin
    tag_wdata = p4_row_q;
    if (p4_action_q.fill) begin
      tag_wdata[p4_action_q.way].full  = p4_action_q.fill_full && fill_current;
      tag_wdata[p4_action_q.way].epoch = epoch_i;
    end
    plru_wdata = p4_plru_q;
    // The row read in P1 is still the set's state, so a PLRU touch rewrites
    // the tags unchanged
    tag_we     = p4_valid_q && (p4_row_write || p4_action_q.plru_touch);
    tag_waddr  = p4_set_q;
    if (init_busy_q) begin
      tag_wdata  = '0;
      plru_wdata = '0;
      tag_we     = 1'b1;
      tag_waddr  = init_set_q;
    end
  end

  assign mshr_cmd_valid_o = p4_valid_q && p4_action_q.cmd_valid;
  assign mshr_cmd_o       = p4_action_q.cmd;
  assign dop_valid_o      = p4_valid_q && p4_action_q.dop_valid;
  assign dop_o            = p4_action_q.dop;
  assign journal_valid_o  = p4_valid_q && p4_action_q.journal;
  assign journal_set_o    = p4_set_q;
  assign journal_way_o    = p4_action_q.way;
  assign stat_hit_o       = p4_valid_q && p4_action_q.count_hit;
  assign stat_miss_o      = p4_valid_q && p4_action_q.count_miss;
  assign scrub_done_o     = p4_valid_q && p4_action_q.scrub;
  assign scrub_done_set_o = p4_set_q;

  // --------------------------------------------------------------------------
  // Maintenance results
  // --------------------------------------------------------------------------

  // A way op offered now reaches P3 behind at most these credit takers
  always_comb begin
    ops_ahead_o = ops_ahead_t'(p1_valid_q && p1_take_q) + ops_ahead_t'(p2_valid_q && p2_take_q);
    ops_ahead_o = ops_ahead_o + ops_ahead_t'(p3_valid_q && p3_take_q);
  end

  always_comb begin
    scan_valid_o = p4_valid_q && p4_action_q.scan;
    scan_ways_o  = p4_action_q.scan_ways;
    scan_set_o   = p4_set_q;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  logic sets_apart;
  logic victim_taken;
  logic p3_maint;
  logic p3_internal;
  logic own_way;

  assign victim_taken = p3_valid_q && p3_op_q.source == SOURCE_CORE && action.tag_write
      && !p3_lookup_q.hit;
  assign p3_internal = p3_valid_q && p3_op_q.source inside {SOURCE_FILL, SOURCE_TARGET, SOURCE_FAR};
  assign p3_maint = p3_valid_q && p3_op_q.source == SOURCE_MAINT;
  assign own_way = (p3_lookup_q.hit_way == p3_info_q.way);

  // Ops of one set are four or more cycles apart, or two apart as a follow
  // pair: both plain core loads or stores or fills, their lines different
  // and the older op no writer of the bank. A pair in P2 and P4 is tracked
  // as a follow.
  logic follow_pair;

  logic p1_follows;
  logic p3_follows;
  logic p1_p3_lines_differ;

  assign p1_follows = follows(p1_op_q.source, p1_op_q.op);
  assign p3_follows = follows(p3_op_q.source, p3_op_q.op);
  assign p1_p3_lines_differ = (tag_of(p1_op_q.addr) != tag_of(p3_op_q.addr));
  assign follow_pair = p1_follows && p3_follows && p1_p3_lines_differ && !p3_op_q.bank_write;

  assign sets_apart = !(p1_busy && p2_busy && p1_set == p2_set)
      && !(p1_busy && p3_busy && p1_set == p3_set && !follow_pair)
      && !(p1_busy && p4_busy && p1_set == p4_set_q)
      && !(p2_busy && p3_busy && p2_set == p3_set)
      && !(p2_busy && p4_busy && p2_set == p4_set_q && !p2_follow_q)
      && !(p2_busy && p2_follow_q && p4_valid_q && !(p4_busy && p2_set == p4_set_q))
      && !(p3_busy && p4_busy && p3_set == p4_set_q);

  logic credits_expected;

  always_comb begin
    unique case (p0_op.source)
      SOURCE_CORE, SOURCE_TARGET, SOURCE_FAR: credits_expected = (p0_op.credits == 1);
      SOURCE_FILL:                            credits_expected = 1'b1;
      default:                                credits_expected = (p0_op.credits == '0);
    endcase
  end

  `KD_ASSERT(CreditsCovered_A, rsp_count_t'(p0_op.credits) > credits_q |-> !accept)
  `KD_ASSERT(CreditsBounded_A, credits_q <= CreditsInit)
  `KD_ASSERT(CreditsOfSource_A, accept |-> credits_expected)
  `KD_ASSERT(
      FillAnswersCount_A,
      p3_valid_q && action.fill |-> action.dop_valid && action.dop.rsp_count == p3_op_q.credits)
  `KD_ASSERT(
      RefundInRange_A,
      p3_valid_q && !action.replay && action.dop_valid |-> action.dop.rsp_count <= p3_op_q.credits)
  `KD_ASSERT(SetFormed_A, accept && !setless(p0_op.source, p0_op.op) |-> p0_op.set == set_of(
                          p0_op.addr))
  `KD_ASSERT(DataStageFreeBehindFill_A,
             data_hold && accept |-> p0_op.source inside {SOURCE_SCRUB, SOURCE_EPOCH})
  `KD_ASSERT(NoBankMeeting_A, accept && uses_bank(p0_op.source, p0_op.op) |-> !bank_busy(
                              bank_t'(p0_op.set)))
  `KD_ASSERT(
      BankWriterMarked_A,
      p3_valid_q && action.dop_valid && action.dop.read && action.dop.write |-> p3_op_q.bank_write)
  `KD_ASSERT(OneSource_A, $onehot0({delayed_go, fill_go, target_go, far_go, maint_go, core_go,
                                    scrub_go}))
  `KD_ASSERT(SetsApart_A, sets_apart)
  `KD_ASSERT(NoneBeforeInit_A, init_busy_q |-> !accept)
  `KD_ASSERT(InitOnce_A, init_done_o |=> init_done_o)
  `KD_ASSERT(VictimUnlocked_A, victim_taken |-> !p3_lookup_q.locked[action.way])
  `KD_ASSERT(InternalOnOwnWay_A, p3_internal |-> p3_lookup_q.hit && own_way)
  `KD_ASSERT(InternalNoReplay_A, p3_internal |-> !action.replay)
  `KD_ASSERT(MshrLineResident_A, p3_busy && p3_lookup_q.mshr_hit |-> p3_lookup_q.hit && own_way)
  `KD_ASSERT(CreditForEvict_A, wb_credit_take_o |-> wb_credit_avail_i)
  `KD_ASSERT(NoTagWriteInInit_A, init_busy_q |-> !(p4_valid_q && p4_action_q.tag_write))
  `KD_ASSERT(ScrubNoReplay_A, p3_valid_q && p3_op_q.source == SOURCE_SCRUB |-> !action.replay)
  `KD_ASSERT(ScrubAlone_A, p3_valid_q && action.scrub |-> !action.tag_write && !action.cmd_valid)
  `KD_ASSERT(MaintNoReplay_A, p3_maint |-> !action.replay && action.dop_valid && action.dop.maint)
  `KD_ASSERT(MaintHasCredit_A, p3_maint && action.take_wb |-> wb_credit_avail_i)
  `KD_ASSERT(
      MaintKeepsMshrWay_A,
      p3_maint && action.tag_write && !action.entry.valid |-> !p3_lookup_q.locked[action.way])
  `KD_ASSERT(MaintNoAppend_A, p3_maint |-> !action.journal)
  `KD_ASSERT(AcquireNoReplay_A, acquire_valid_o |-> !action.replay)
  `KD_ASSERT(AcquireHoldsP4_A, clear_shadow |=> p4_valid_q && p4_setless_q)
  `KD_ASSERT(
      NoFullBesideClear_A,
      tag_we && p4_valid_q && p4_action_q.fill && (clear_shadow || clear_current_i) |-> !tag_wdata[p4_action_q.way].full)
  `KD_ASSERT(
      HoldTakesNoCredit_A,
      wb_hold_i && p3_valid_q && p3_op_q.source inside {SOURCE_CORE, SOURCE_TARGET} |-> !action.take_wb)
  `KD_ASSERT(
      DelayedAlone_A,
      p3_valid_q && p3_op_q.source == SOURCE_EPOCH |-> !action.tag_write && !action.cmd_valid && !action.dop_valid && !action.take_wb)
  `KD_ASSERT(TagRowApart_A, p1_busy && tag_we |-> tag_waddr != p1_set)
  // A fill that yielded to a follower is taken in the next cycle
  `KD_ASSERT(FillYieldOnce_A, fill_yield_q |-> fill_valid_i && !fill_yield)
  `KD_ASSERT(FillYieldTaken_A, fill_yield_q && !delayed_valid_i && !urgent |-> fill_go)
  // A follower's MSHR entry is never the one that its older op changes in P4
  `KD_ASSERT(
      FollowOtherEntry_A,
      p2_busy && p2_follow && mshr_cmd_valid_o |-> !(p2_mshr_hit_q && p2_mshr_id_q == mshr_cmd_o.id) && !(p2_op_q.source == SOURCE_FILL && p2_op_q.mshr == mshr_cmd_o.id))
  // A follower never hits the way that its older op allocates or fills
  `KD_ASSERT(
      FollowOtherWay_A,
      p3_busy && p3_lookup_q.hit && p3_op_q.source == SOURCE_CORE && p3_lookup_q.locked[p3_lookup_q.hit_way] |-> p3_lookup_q.mshr_hit)

  // Urgent maintenance wait
  localparam int unsigned UrgentCountW = $clog2(URGENT_WAIT + 2);

  logic [UrgentCountW-1:0] urgent_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      urgent_wait_q <= '0;
    end else if (urgent && !maint_go) begin
      if (urgent_wait_q <= UrgentCountW'(URGENT_WAIT)) begin
        urgent_wait_q <= urgent_wait_q + 1'b1;
      end
    end else begin
      urgent_wait_q <= '0;
    end
  end

  `KD_ASSERT(UrgentIssued_A, urgent_wait_q <= UrgentCountW'(URGENT_WAIT))
  `KD_ASSERT(UrgentFirst_A, urgent && maint_clear && !data_hold |-> maint_go || delayed_go)
  `KD_ASSERT(UrgentSetKept_A, urgent && accept && !maint_go && !setless(p0_op.source, p0_op.op
                              ) |-> p0_op.set != urgent_set)
  `KD_ASSERT(
      UrgentBankKept_A,
      urgent && accept && !maint_go && p0_op.bank_write |-> bank_t'(p0_op.set) != bank_t'(urgent_set))
  `KD_ASSERT(
      ReservedCreditKept_A,
      wb_credit_take_o && p3_op_q.source inside {SOURCE_CORE, SOURCE_TARGET} |-> !wb_reserve_i && p3_take_q)
  `KD_ASSERT(TakerMarked_A, wb_credit_take_o |-> p3_take_q)
  `KD_ASSERT(StampDecoded_A,
             stamp_o == (p3_valid_q && action.fill && action.fill_full && action.entry.sys))
  `KD_ASSERT(
      AllocStillFree_A,
      p3_valid_q && action.cmd_valid && action.cmd.cmd == MSHR_ALLOC |-> mshr_free_i[action.cmd.id])
  `KD_ASSERT(ReleaseSetless_A,
             p1_valid_q && p1_op_q.source == SOURCE_CORE && p1_op_q.op == XOP_SYS_REL |-> !p1_busy)

endmodule

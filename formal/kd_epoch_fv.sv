// ============================================================================
// kd_epoch_fv.sv
// Slice epoch, scrubber and fill freshness proof
// ============================================================================

`include "kd_assert.svh"

module kd_epoch_fv
  import kd_pkg::*;
  import kd_l2_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Free stimulus
  input logic          fill_valid_i,
  input kd_l2_op_t     fill_op_i,
  input logic          target_valid_i,
  input kd_l2_op_t     target_op_i,
  input logic          core_valid_i,
  input kd_l2_op_t     core_op_i,
  input logic          mshr_lookup_hit_i,
  input mshr_id_t      mshr_lookup_id_i,
  input way_vec_t      mshr_locked_i,
  input kd_mshr_info_t mshr_info_i,
  input mshr_vec_t     mshr_free_i,
  input mshr_vec_t     mshr_current_i,
  input logic          wb_lookup_hit_i,
  input kd_wb_match_t  wb_lookup_i,
  input logic          wb_pending_i,
  input logic          wb_credit_avail_i,
  input logic          wb_alloc_i,
  input logic          rsp_credit_i
);

  localparam slice_id_t SliceId = '0;
  localparam int unsigned TagBits = 2;

  // --------------------------------------------------------------------------
  // Units under proof
  // --------------------------------------------------------------------------

  kd_l2_op_t    fill_op;
  kd_l2_op_t    target_op;
  kd_l2_op_t    core_op;
  logic         scrub_valid;
  logic         scrub_urgent;
  logic         scrub_ready;
  kd_l2_op_t    scrub_op;
  logic         scrub_done;
  l2_set_t      scrub_done_set;
  logic         acquire_valid;
  core_id_t     acquire_src;
  src_tag_t     acquire_tag;
  logic         acquire_park;
  logic         stamp;
  logic         delayed_valid;
  logic         delayed_ready;
  kd_l2_op_t    delayed_op;
  logic         delayed_pass;
  logic         wb_hold;
  logic         epoch_advance;
  logic         ack_valid;
  kd_xrsp_t     ack;
  epoch_t       epoch;
  logic         clear_current;
  logic         init_done;
  logic         fill_ready;
  logic         target_ready;
  logic         far_ready;
  logic         maint_ready;
  logic         core_ready;
  logic         replay;
  logic         core_pass;
  slot_t        core_pass_slot;
  line_addr_t   mshr_lookup_addr;
  mshr_id_t     mshr_info_id;
  logic         mshr_cmd_valid;
  kd_mshr_cmd_t mshr_cmd;
  line_addr_t   wb_lookup_addr;
  logic         wb_credit_take;
  logic         dop_valid;
  kd_l2_dop_t   dop;
  logic         journal_valid;
  l2_set_t      journal_set;
  l2_way_t      journal_way;
  logic         stat_hit;
  logic         stat_miss;

  // Four tags per set reach every way conflict of a two-way set, and the
  // payload fields that no tag or epoch decision reads are tied off. Each
  // port carries ops of its own source only.
  function automatic kd_l2_op_t narrow(kd_l2_op_t op, kd_l2_source_e source);
    kd_l2_op_t narrowed;
    narrowed = op;
    narrowed.source = source;
    narrowed.addr =
        line_of(SliceId, set_of(op.addr), l2_tag_t'(op.addr[L2_SET_W+TagBits:L2_SET_W+1]));
    narrowed.set = set_of(narrowed.addr);
    narrowed.bank_write = 1'b1;
    if (source != SOURCE_FILL) begin
      narrowed.credits = target_count_t'(1);
    end
    narrowed.data    = '0;
    narrowed.compare = '0;
    narrowed.tag     = '0;
    narrowed.src     = '0;
    return narrowed;
  endfunction

  assign fill_op   = narrow(fill_op_i, SOURCE_FILL);
  assign target_op = narrow(target_op_i, SOURCE_TARGET);
  assign core_op   = narrow(core_op_i, SOURCE_CORE);

  kd_l2tag u_tag (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .slice_id_i        (SliceId),
    .epoch_i           (epoch),
    .clear_current_i   (clear_current),
    .init_done_o       (init_done),
    .fill_valid_i      (fill_valid_i),
    .fill_ready_o      (fill_ready),
    .fill_op_i         (fill_op),
    .target_valid_i    (target_valid_i),
    .target_ready_o    (target_ready),
    .target_op_i       (target_op),
    .far_valid_i       (1'b0),
    .far_ready_o       (far_ready),
    .far_op_i          ('0),
    .maint_valid_i     (1'b0),
    .maint_ready_o     (maint_ready),
    .maint_op_i        ('0),
    .maint_urgent_i    (1'b0),
    .core_valid_i      (core_valid_i),
    .core_ready_o      (core_ready),
    .core_op_i         (core_op),
    .scrub_valid_i     (scrub_valid),
    .scrub_urgent_i    (scrub_urgent),
    .scrub_ready_o     (scrub_ready),
    .scrub_op_i        (scrub_op),
    .scrub_done_o      (scrub_done),
    .scrub_done_set_o  (scrub_done_set),
    .delayed_valid_i   (delayed_valid),
    .delayed_ready_o   (delayed_ready),
    .delayed_op_i      (delayed_op),
    .delayed_pass_o    (delayed_pass),
    .acquire_valid_o   (acquire_valid),
    .acquire_src_o     (acquire_src),
    .acquire_tag_o     (acquire_tag),
    .acquire_park_i    (acquire_park),
    .stamp_o           (stamp),
    .wb_hold_i         (wb_hold),
    .replay_o          (replay),
    .core_pass_o       (core_pass),
    .core_pass_slot_o  (core_pass_slot),
    .mshr_lookup_addr_o(mshr_lookup_addr),
    .mshr_lookup_hit_i (mshr_lookup_hit_i),
    .mshr_lookup_id_i  (mshr_lookup_id_i),
    .mshr_locked_i     (mshr_locked_i),
    .mshr_info_id_o    (mshr_info_id),
    .mshr_info_i       (mshr_info_i),
    .mshr_free_i       (mshr_free_i),
    .mshr_current_i    (mshr_current_i),
    .mshr_cmd_valid_o  (mshr_cmd_valid),
    .mshr_cmd_o        (mshr_cmd),
    .wb_lookup_addr_o  (wb_lookup_addr),
    .wb_lookup_hit_i   (wb_lookup_hit_i),
    .wb_lookup_i       (wb_lookup_i),
    .wb_pending_i      (wb_pending_i),
    .wb_credit_avail_i (wb_credit_avail_i),
    .wb_credit_take_o  (wb_credit_take),
    .wb_reserve_i      (1'b0),
    .rsp_credit_i      (rsp_credit_i),
    .rsp_credits_o     (),
    .dop_valid_o       (dop_valid),
    .dop_o             (dop),
    .journal_valid_o   (journal_valid),
    .journal_set_o     (journal_set),
    .journal_way_o     (journal_way),
    .stat_hit_o        (stat_hit),
    .stat_miss_o       (stat_miss)
  );

  kd_epoch u_epoch (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .slice_id_i       (SliceId),
    .acquire_valid_i  (acquire_valid),
    .acquire_src_i    (acquire_src),
    .acquire_tag_i    (acquire_tag),
    .acquire_park_o   (acquire_park),
    .stamp_i          (stamp),
    .delayed_valid_o  (delayed_valid),
    .delayed_ready_i  (delayed_ready),
    .delayed_op_o     (delayed_op),
    .delayed_pass_i   (delayed_pass),
    .wb_hold_o        (wb_hold),
    .writeback_take_i (wb_credit_take),
    .writeback_alloc_i(wb_alloc_i),
    .clear_current_i  (1'b0),
    .epoch_o          (epoch),
    .clear_current_o  (clear_current),
    .advance_o        (epoch_advance),
    .ack_valid_o      (ack_valid),
    .ack_ready_i      (1'b1),
    .ack_o            (ack),
    .scrub_valid_o    (scrub_valid),
    .scrub_urgent_o   (scrub_urgent),
    .scrub_ready_i    (scrub_ready),
    .scrub_op_o       (scrub_op),
    .scrub_done_i     (scrub_done),
    .scrub_done_set_i (scrub_done_set)
  );

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------

  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_cycle_q);
  end

  // --------------------------------------------------------------------------
  // MSHR side
  // --------------------------------------------------------------------------

  // A re-issued target works on its own entry's way, where its line sits.
  // kd_l2tag checks this in simulation (InternalOnOwnWay_A).
  `KD_PROVE_ASSUME(
      TargetOwnWay_M,
      !(u_tag.p3_valid_q && u_tag.p3_op_q.source == SOURCE_TARGET) || (u_tag.p3_lookup_q.hit && u_tag.p3_lookup_q.hit_way == u_tag.p3_info_q.way))

  // --------------------------------------------------------------------------
  // Ghost freshness
  // --------------------------------------------------------------------------

  // A way is new when a fill installed it from a read whose current bit was
  // still set at the tag write, and no acquire has passed P3 since, with or
  // without an advance. A way written with another tag or left invalid is not
  // new. kd_mshr clears its bits only at the end of the clear pulse, one
  // cycle after the acquire, so a bit read in the pulse cycle does not make
  // a way new.
  logic     [L2_WAYS-1:0] new_q         [L2_SETS];
  tag_row_t               shadow_q      [L2_SETS];
  logic                   acquire_clear;
  logic                   fill_write;
  l2_way_t                fill_way;
  logic                   fill_new;

  assign acquire_clear = u_epoch.advance || u_epoch.acquire_clear;
  assign fill_write    = u_tag.tag_we && u_tag.p4_valid_q && u_tag.p4_action_q.fill;
  assign fill_way      = u_tag.p4_action_q.way;
  assign fill_new      = mshr_current_i[u_tag.p4_action_q.cmd.id] && !clear_current;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned set = 0; set < L2_SETS; set++) begin
        new_q[set]    <= '0;
        shadow_q[set] <= '0;
      end
    end else begin
      for (int unsigned set = 0; set < L2_SETS; set++) begin
        if (u_tag.tag_we && u_tag.tag_waddr == l2_set_t'(set)) begin
          shadow_q[set] <= u_tag.tag_wdata;
          for (int unsigned way = 0; way < L2_WAYS; way++) begin
            if (fill_write && fill_way == l2_way_t'(way)) begin
              new_q[set][way] <= fill_new && !acquire_clear;
            end else begin
              new_q[set][way] <= new_q[set][way] && !acquire_clear && u_tag.tag_wdata[way].valid
                  && u_tag.tag_wdata[way].tag == shadow_q[set][way].tag;
            end
          end
        end else if (acquire_clear) begin
          new_q[set] <= '0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  // A full S line whose E equals the epoch holds data read since the last
  // acquire, whatever the number of advances since it was filled
  logic fresh_is_new;

  always_comb begin
    fresh_is_new = 1'b1;
    for (int unsigned set = 0; set < L2_SETS; set++) begin
      for (int unsigned way = 0; way < L2_WAYS; way++) begin
        if (shadow_q[set][way].valid && shadow_q[set][way].sys && shadow_q[set][way].full
            && shadow_q[set][way].epoch == epoch && !new_q[set][way]) begin
          fresh_is_new = 1'b0;
        end
      end
    end
  end

  `KD_PROVE(FreshIsNew_A, fresh_is_new)

  // --------------------------------------------------------------------------
  // Induction invariants
  // --------------------------------------------------------------------------

`ifdef KD_FV_INDUCT

  // The window of E values that full S lines may hold, the scrubbed prefix
  // of the running pass, the stamp flag and the rows in flight. With them the
  // property is inductive.
  function automatic logic in_window(epoch_t value, epoch_t low, epoch_t high);
    return epoch_t'(value - low) <= epoch_t'(high - low);
  endfunction

  function automatic logic live(kd_l2_tag_entry_t entry);
    return entry.valid && entry.sys && entry.full;
  endfunction

  typedef logic [L2_SET_W:0] set_count_t;

  set_count_t    done_q;
  set_count_t    issued;
  set_count_t    scrubs_in_flight;
  logic          scrub_p1;
  logic          scrub_p2;
  logic          scrub_p3;
  logic          scrub_p4;
  logic          p4_pending;
  logic          p4_fill;
  logic          p1_busy;
  logic          p2_busy;
  logic          p3_busy;
  logic          p4_busy;
  l2_set_t       p1_set;
  l2_set_t       p2_set;
  l2_set_t       p3_set;
  tag_row_t      p2_row;
  kd_l2_lookup_t p3_lookup;
  epoch_t        floor;
  epoch_t        pass_start;
  logic          pass_active;

  assign floor = u_epoch.floor_q;
  assign pass_start = u_epoch.pass_start_q;
  assign pass_active = u_epoch.pass_active_q;
  assign issued = u_epoch.pass_issued_q ? set_count_t'(L2_SETS) : set_count_t'(u_epoch.pass_set_q);

  assign scrub_p1 = u_tag.p1_valid_q && u_tag.p1_op_q.source == SOURCE_SCRUB;
  assign scrub_p2 = u_tag.p2_valid_q && u_tag.p2_op_q.source == SOURCE_SCRUB;
  assign scrub_p3 = u_tag.p3_valid_q && u_tag.p3_op_q.source == SOURCE_SCRUB;
  assign scrub_p4 = u_tag.p4_valid_q && u_tag.p4_action_q.scrub;
  assign scrubs_in_flight = set_count_t'(scrub_p1) + set_count_t'(scrub_p2)
      + set_count_t'(scrub_p3) + set_count_t'(scrub_p4);

  assign p1_busy = u_tag.p1_busy;
  assign p2_busy = u_tag.p2_busy;
  assign p3_busy = u_tag.p3_busy;
  assign p4_busy = u_tag.p4_busy;
  assign p1_set = u_tag.p1_set;
  assign p2_set = u_tag.p2_set;
  assign p3_set = u_tag.p3_set;
  assign p2_row = tag_row_t'(u_tag.set_rdata[TAG_ROW_W-1:0]);
  assign p3_lookup = u_tag.p3_lookup_q;

  assign p4_pending = u_tag.p4_valid_q && (u_tag.p4_row_write || u_tag.p4_action_q.plru_touch);
  assign p4_fill = u_tag.p4_valid_q && u_tag.p4_action_q.fill;

  // Sets scrubbed in the running pass, which finish in set order
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      done_q <= '0;
    end else if (u_epoch.pass_begin || u_epoch.pass_end) begin
      done_q <= '0;
    end else if (scrub_done) begin
      done_q <= done_q + 1'b1;
    end
  end

  // Epoch, floor and pass
  logic pass_in_window;
  logic idle_clean;

  assign pass_in_window = in_window(pass_start, floor, epoch) && pass_start != floor;
  assign idle_clean     = done_q == '0 && issued == '0 && scrubs_in_flight == '0;

  `KD_PROVE(PassInWindow_A, !pass_active || pass_in_window)
  `KD_PROVE(IdleNoScrub_A, pass_active || idle_clean)
  `KD_PROVE(IssuedWrapped_A, !u_epoch.pass_issued_q || u_epoch.pass_set_q == '0)
  `KD_PROVE(ScrubCount_A, issued == done_q + scrubs_in_flight)
  `KD_PROVE(ScrubOrder4_A, !scrub_p4 || u_tag.p4_set_q == l2_set_t'(done_q))
  `KD_PROVE(ScrubOrder3_A, !scrub_p3 || p3_set == l2_set_t'(done_q + set_count_t'(scrub_p4)))
  `KD_PROVE(
      ScrubOrder2_A,
      !scrub_p2 || p2_set == l2_set_t'(done_q + set_count_t'(scrub_p4) + set_count_t'(scrub_p3)))
  `KD_PROVE(
      ScrubOrder1_A,
      !scrub_p1 || p1_set == l2_set_t'(done_q + set_count_t'(scrub_p4) + set_count_t'(scrub_p3) + set_count_t'(scrub_p2)))

  // Pipeline
  `KD_PROVE(
      InitEmpty_A,
      !u_tag.init_busy_q || !(u_tag.p1_valid_q || u_tag.p2_valid_q || u_tag.p3_valid_q || u_tag.p4_valid_q))
  `KD_PROVE(SetsApart_A, u_tag.sets_apart)
  `KD_PROVE(SetlessNoWrite_A, !(u_tag.p4_valid_q && u_tag.p4_setless_q) || !p4_pending)
  `KD_PROVE(P4Busy_A, !p4_pending || p4_busy)
  `KD_PROVE(PulseBehindClear_A, !clear_current || (u_tag.p4_valid_q && u_tag.p4_setless_q))
  `KD_PROVE(ScrubBusy_A,
            !(scrub_p1 && !p1_busy) && !(scrub_p2 && !p2_busy) && !(scrub_p3 && !p3_busy))
  `KD_PROVE(
      FillStamped_A,
      !(p4_fill && u_tag.p4_action_q.fill_full && u_tag.p4_row_q[u_tag.p4_action_q.way].sys) || u_epoch.stamp_q)
  `KD_PROVE(
      StampDecoded_A,
      u_tag.p3_stamp_q == (u_tag.p3_valid_q && u_tag.p3_op_q.source == SOURCE_FILL && !u_tag.p3_op_q.err && u_tag.p3_info_q.sys && u_tag.p3_info_q.fresh_sys))
  `KD_PROVE(P2Row_A, !p2_busy || p2_row == shadow_q[p2_set])
  `KD_PROVE(P3Row_A, !p3_busy || u_tag.p3_row_q == shadow_q[p3_set])
  `KD_PROVE(
      P3Lookup_A,
      !p3_busy || (p3_lookup.hit_entry == u_tag.p3_row_q[p3_lookup.hit_way] && p3_lookup.victim_entry == u_tag.p3_row_q[p3_lookup.victim_way]))
  `KD_PROVE(
      P3Fresh_A,
      !(p3_busy && p3_lookup.fresh) || p3_lookup.hit_entry.sys || u_tag.p3_op_q.scope != SCOPE_SYS)
  `KD_PROVE(
      P3Hit_A,
      !(p3_busy && p3_lookup.hit) || (p3_lookup.hit_entry.valid && p3_lookup.hit_entry.tag == tag_of(
      u_tag.p3_op_q.addr)))

  for (genvar set = 0; set < L2_SETS; set++) begin : g_set
    logic after_init;

    assign after_init = !u_tag.init_busy_q || l2_set_t'(set) < u_tag.init_set_q;

    `KD_PROVE(RamShadow_A,
              !after_init || u_tag.u_tags.memory_q[set][TAG_ROW_W-1:0] == shadow_q[set])
    `KD_PROVE(InitZero_A, !u_tag.init_busy_q || shadow_q[set] == '0)

    for (genvar way = 0; way < L2_WAYS; way++) begin : g_way
      kd_l2_tag_entry_t entry;
      kd_l2_tag_entry_t pending;
      logic             pending_here;

      assign entry = shadow_q[set][way];
      assign pending = u_tag.p4_row_q[way];
      assign pending_here = p4_pending && u_tag.p4_set_q == l2_set_t'(set)
          && !(p4_fill && u_tag.p4_action_q.way == l2_way_t'(way));

      `KD_PROVE(LiveInWindow_A, !live(entry) || in_window(entry.epoch, floor, epoch))
      `KD_PROVE(LiveInPass_A, !(pass_active && set_count_t'(set) < done_q && live(entry
                )) || in_window(entry.epoch, pass_start, epoch))
      `KD_PROVE(NoStampNoFresh_A, u_epoch.stamp_q || !(live(entry) && entry.epoch == epoch))
      `KD_PROVE(NewWhenFresh_A, !(live(entry) && entry.epoch == epoch) || new_q[set][way])
      `KD_PROVE(PendingFromShadow_A, !(pending_here && live(pending)) || (live(entry
                ) && pending.tag == entry.tag && pending.epoch == entry.epoch))
      `KD_PROVE(PendingScrubbed_A, !(pending_here && scrub_p4 && live(pending)) || in_window(
                pending.epoch, pass_start, epoch))
    end
  end

`endif

endmodule

// ============================================================================
// kd_l2slice.sv
// L2 slice top, unit instances and error events
// ============================================================================

module kd_l2slice
  import kd_pkg::*;
  import kd_l2_pkg::*;
(
  input logic      clk_i,
  input logic      rst_ni,
  input slice_id_t slice_id_i,

  input  logic     req_valid_i,
  input  kd_xreq_t req_i,
  output logic     req_credit_o,

  output logic     rsp_valid_o,
  input  logic     rsp_ready_i,
  output kd_xrsp_t rsp_o,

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
  input  kd_axi_r_t  m_axi_r_i,

  output logic        far_req_valid_o,
  input  logic        far_req_ready_i,
  output kd_far_req_t far_req_o,
  input  logic        far_rsp_valid_i,
  output logic        far_rsp_ready_o,
  input  kd_far_rsp_t far_rsp_i,

  output logic           init_done_o,
  input  journal_count_t journal_limit_i,
  input  journal_count_t journal_watermark_i,
  input  logic           flush_req_i,
  input  logic           inval_req_i,
  output logic           walk_busy_o,

  output logic    stat_hit_o,
  output logic    stat_miss_o,
  output logic    stat_wb_o,
  output logic    stat_advance_o,
  output logic    err_valid_o,
  output kd_err_e err_kind_o,
  output paddr_t  err_addr_o
);

  // --------------------------------------------------------------------------
  // Ingress
  // --------------------------------------------------------------------------

  logic       core_valid;
  logic       core_ready;
  kd_l2_op_t  core_op;
  logic       replay;
  logic       core_pass;
  slot_t      core_pass_slot;
  logic       tag_init_done;
  line_addr_t pass_addr;
  logic       pass_amo_bad;

  kd_l2ingress u_ingress (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .init_done_i     (tag_init_done),
    .req_valid_i     (req_valid_i),
    .req_i           (req_i),
    .req_credit_o    (req_credit_o),
    .core_valid_o    (core_valid),
    .core_ready_i    (core_ready),
    .core_op_o       (core_op),
    .replay_i        (replay),
    .core_pass_i     (core_pass),
    .core_pass_slot_i(core_pass_slot),
    .pass_addr_o     (pass_addr),
    .pass_amo_bad_o  (pass_amo_bad)
  );

  assign init_done_o = tag_init_done;

  // --------------------------------------------------------------------------
  // Lookup pipeline
  // --------------------------------------------------------------------------

  logic          fill_valid;
  logic          fill_ready;
  kd_l2_op_t     fill_op;
  logic          target_valid;
  logic          target_ready;
  kd_l2_op_t     target_op;
  line_addr_t    mshr_lookup_addr;
  logic          mshr_lookup_hit;
  mshr_id_t      mshr_lookup_id;
  way_vec_t      mshr_locked;
  mshr_id_t      mshr_info_id;
  kd_mshr_info_t mshr_info;
  mshr_vec_t     mshr_free;
  mshr_vec_t     mshr_current;
  logic          mshr_cmd_valid;
  kd_mshr_cmd_t  mshr_cmd;
  line_addr_t    wb_lookup_addr;
  logic          wb_lookup_hit;
  kd_wb_match_t  wb_lookup;
  logic          wb_pending;
  logic          wb_credit_avail;
  logic          wb_credit_take;
  logic          wb_credit_return;
  logic          rsp_credit;
  rsp_count_t    rsp_credits;
  logic          dop_valid;
  kd_l2_dop_t    dop;
  logic          journal_valid;
  l2_set_t       journal_set;
  l2_way_t       journal_way;
  logic          far_valid;
  logic          far_ready;
  logic          maint_valid;
  kd_l2_op_t     far_op;
  logic          maint_ready;
  kd_l2_op_t     maint_op;
  logic          scan_valid;
  way_vec_t      scan_ways;
  l2_set_t       scan_set;
  logic          walk_clear;
  ops_ahead_t    ops_ahead;
  logic          scrub_valid;
  logic          scrub_urgent;
  logic          scrub_ready;
  kd_l2_op_t     scrub_op;
  logic          scrub_done;
  l2_set_t       scrub_done_set;
  logic          acquire_valid;
  core_id_t      acquire_src;
  src_tag_t      acquire_tag;
  logic          acquire_park;
  logic          stamp;
  logic          delayed_valid;
  logic          delayed_ready;
  kd_l2_op_t     delayed_op;
  logic          delayed_pass;
  logic          wb_hold;
  logic          wb_reserve;
  logic          maint_urgent;
  epoch_t        epoch;
  logic          clear_current;

  kd_l2tag u_tag (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .slice_id_i        (slice_id_i),
    .epoch_i           (epoch),
    .clear_current_i   (clear_current),
    .init_done_o       (tag_init_done),
    .fill_valid_i      (fill_valid),
    .fill_ready_o      (fill_ready),
    .fill_op_i         (fill_op),
    .target_valid_i    (target_valid),
    .target_ready_o    (target_ready),
    .target_op_i       (target_op),
    .far_valid_i       (far_valid),
    .far_ready_o       (far_ready),
    .far_op_i          (far_op),
    .maint_valid_i     (maint_valid),
    .maint_ready_o     (maint_ready),
    .maint_op_i        (maint_op),
    .maint_urgent_i    (maint_urgent),
    .core_valid_i      (core_valid),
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
    .mshr_lookup_hit_i (mshr_lookup_hit),
    .mshr_lookup_id_i  (mshr_lookup_id),
    .mshr_locked_i     (mshr_locked),
    .mshr_info_id_o    (mshr_info_id),
    .mshr_info_i       (mshr_info),
    .mshr_free_i       (mshr_free),
    .mshr_current_i    (mshr_current),
    .mshr_cmd_valid_o  (mshr_cmd_valid),
    .mshr_cmd_o        (mshr_cmd),
    .wb_lookup_addr_o  (wb_lookup_addr),
    .wb_lookup_hit_i   (wb_lookup_hit),
    .wb_lookup_i       (wb_lookup),
    .wb_pending_i      (wb_pending),
    .wb_credit_avail_i (wb_credit_avail),
    .wb_credit_take_o  (wb_credit_take),
    .wb_reserve_i      (wb_reserve),
    .rsp_credit_i      (rsp_credit),
    .rsp_credits_o     (rsp_credits),
    .dop_valid_o       (dop_valid),
    .dop_o             (dop),
    .journal_valid_o   (journal_valid),
    .journal_set_o     (journal_set),
    .journal_way_o     (journal_way),
    .stat_hit_o        (stat_hit_o),
    .stat_miss_o       (stat_miss_o),
    .scan_valid_o      (scan_valid),
    .scan_ways_o       (scan_ways),
    .scan_set_o        (scan_set),
    .ops_ahead_o       (ops_ahead)
  );

  // --------------------------------------------------------------------------
  // Data stage and response queue
  // --------------------------------------------------------------------------

  logic         data_rsp_valid;
  kd_xrsp_t     data_rsp;
  logic         wb_alloc_valid;
  kd_wb_alloc_t wb_alloc;
  logic         mask_valid;
  mshr_id_t     mask_id;
  byte_mask_t   mask;
  logic         maint_done;
  logic         release_valid;
  core_id_t     release_src;
  src_tag_t     release_tag;
  logic         ack_valid;
  logic         ack_ready;
  kd_xrsp_t     ack;
  logic         acq_ack_valid;
  logic         acq_ack_ready;
  kd_xrsp_t     acq_ack;

  kd_l2data u_data (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .slice_id_i  (slice_id_i),
    .dop_valid_i (dop_valid),
    .dop_i       (dop),
    .probe_addr_i(wb_lookup_addr),
    .probe_hit_o (wb_pending),
    .rsp_valid_o (data_rsp_valid),
    .rsp_o       (data_rsp),
    .wb_valid_o  (wb_alloc_valid),
    .wb_o        (wb_alloc),
    .mask_valid_o(mask_valid),
    .mask_id_o   (mask_id),
    .mask_o      (mask),
    .maint_done_o(maint_done),
    .rel_valid_o (release_valid),
    .rel_src_o   (release_src),
    .rel_tag_o   (release_tag)
  );

  kd_l2rspq u_rspq (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .data_rsp_valid_i(data_rsp_valid),
    .data_rsp_i      (data_rsp),
    .ack_valid_i     (ack_valid),
    .ack_ready_o     (ack_ready),
    .ack_i           (ack),
    .acq_ack_valid_i (acq_ack_valid),
    .acq_ack_ready_o (acq_ack_ready),
    .acq_ack_i       (acq_ack),
    .rsp_credit_o    (rsp_credit),
    .rsp_credits_i   (rsp_credits),
    .rsp_valid_o     (rsp_valid_o),
    .rsp_ready_i     (rsp_ready_i),
    .rsp_o           (rsp_o)
  );

  // --------------------------------------------------------------------------
  // Slice epoch and scrubber
  // --------------------------------------------------------------------------

  kd_epoch u_epoch (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .slice_id_i       (slice_id_i),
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
    .writeback_alloc_i(wb_alloc_valid),
    .clear_current_i  (walk_clear),
    .epoch_o          (epoch),
    .clear_current_o  (clear_current),
    .advance_o        (stat_advance_o),
    .ack_valid_o      (acq_ack_valid),
    .ack_ready_i      (acq_ack_ready),
    .ack_o            (acq_ack),
    .scrub_valid_o    (scrub_valid),
    .scrub_urgent_o   (scrub_urgent),
    .scrub_ready_i    (scrub_ready),
    .scrub_op_o       (scrub_op),
    .scrub_done_i     (scrub_done),
    .scrub_done_set_i (scrub_done_set)
  );

  // --------------------------------------------------------------------------
  // MSHRs
  // --------------------------------------------------------------------------

  logic        rd_req_valid;
  logic        rd_req_ready;
  kd_rd_req_t  rd_req;
  logic        mem_fill_valid;
  logic        mem_fill_ready;
  kd_fill_t    mem_fill;
  line_addr_t  check_addr;
  logic        check_hit;
  logic        fwd_req_valid;
  logic        fwd_req_ready;
  kd_fwd_req_t fwd_req;
  logic        fwd_rsp_valid;
  kd_fill_t    fwd_rsp;
  logic        fwd_rsp_ok;
  logic        far_rsp_ready;
  logic        far_err_valid;
  line_addr_t  far_err_addr;
  logic        rd_err_valid;
  mshr_id_t    rd_err_id;
  line_addr_t  rd_err_addr;
  logic        running_q;

  kd_mshr u_mshr (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .lookup_addr_i   (mshr_lookup_addr),
    .lookup_hit_o    (mshr_lookup_hit),
    .lookup_id_o     (mshr_lookup_id),
    .lookup_locked_o (mshr_locked),
    .info_id_i       (mshr_info_id),
    .info_o          (mshr_info),
    .free_o          (mshr_free),
    .current_o       (mshr_current),
    .cmd_valid_i     (mshr_cmd_valid),
    .cmd_i           (mshr_cmd),
    .mask_valid_i    (mask_valid),
    .mask_id_i       (mask_id),
    .mask_i          (mask),
    .fill_valid_o    (fill_valid),
    .fill_ready_i    (fill_ready),
    .fill_op_o       (fill_op),
    .target_valid_o  (target_valid),
    .target_ready_i  (target_ready),
    .target_op_o     (target_op),
    .rd_req_valid_o  (rd_req_valid),
    .rd_req_ready_i  (rd_req_ready),
    .rd_req_o        (rd_req),
    .mem_fill_valid_i(mem_fill_valid),
    .mem_fill_ready_o(mem_fill_ready),
    .mem_fill_i      (mem_fill),
    .rd_err_valid_i  (rd_err_valid),
    .rd_err_id_i     (rd_err_id),
    .rd_err_addr_o   (rd_err_addr),
    .check_addr_o    (check_addr),
    .check_hit_i     (check_hit),
    .fwd_req_valid_o (fwd_req_valid),
    .fwd_req_ready_i (fwd_req_ready),
    .fwd_req_o       (fwd_req),
    .fwd_rsp_valid_i (fwd_rsp_valid),
    .fwd_rsp_i       (fwd_rsp),
    .fwd_rsp_ok_i    (fwd_rsp_ok),
    .far_req_valid_o (far_req_valid_o),
    .far_req_ready_i (far_req_ready_i),
    .far_req_o       (far_req_o),
    .far_rsp_valid_i (far_rsp_valid_i && running_q),
    .far_rsp_ready_o (far_rsp_ready),
    .far_rsp_i       (far_rsp_i),
    .far_valid_o     (far_valid),
    .far_ready_i     (far_ready),
    .far_op_o        (far_op),
    .far_err_valid_o (far_err_valid),
    .far_err_addr_o  (far_err_addr),
    .epoch_adv_i     (clear_current)
  );

  // The far response ready is low in reset and rises in the first cycle after
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  assign far_rsp_ready_o = running_q && far_rsp_ready;

  // --------------------------------------------------------------------------
  // Write-back buffer and AXI master
  // --------------------------------------------------------------------------

  logic                                  wr_req_valid;
  logic                                  wr_req_ready;
  kd_wr_req_t                            wr_req;
  logic                                  wr_rsp_valid;
  kd_wr_rsp_t                            wr_rsp;
  logic                                  wb_busy         [WB_ENTRIES];
  logic                                  done_valid;
  kd_wr_rsp_t                            done;
  line_addr_t                            done_addr;
  logic       [$clog2(WB_ENTRIES+1)-1:0] wb_credit_count;

  kd_credit #(
    .MAX(WB_ENTRIES)
  ) u_wb_credit (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .take_i  (wb_credit_take),
    .return_i(wb_credit_return),
    .avail_o (wb_credit_avail),
    .count_o (wb_credit_count)
  );

  kd_evict u_evict (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .alloc_valid_i  (wb_alloc_valid),
    .alloc_i        (wb_alloc),
    .alloc_credit_o (wb_credit_return),
    .lookup_addr_i  (wb_lookup_addr),
    .lookup_hit_o   (wb_lookup_hit),
    .lookup_o       (wb_lookup),
    .check_addr_i   (check_addr),
    .check_hit_o    (check_hit),
    .fwd_req_valid_i(fwd_req_valid),
    .fwd_req_ready_o(fwd_req_ready),
    .fwd_req_i      (fwd_req),
    .fwd_rsp_valid_o(fwd_rsp_valid),
    .fwd_rsp_o      (fwd_rsp),
    .fwd_rsp_ok_o   (fwd_rsp_ok),
    .epoch_adv_i    (clear_current),
    .wr_req_valid_o (wr_req_valid),
    .wr_req_ready_i (wr_req_ready),
    .wr_req_o       (wr_req),
    .wr_rsp_valid_i (wr_rsp_valid),
    .wr_rsp_i       (wr_rsp),
    .busy_o         (wb_busy),
    .done_valid_o   (done_valid),
    .done_o         (done),
    .done_addr_o    (done_addr)
  );

  kd_axi u_axi (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .rd_req_valid_i  (rd_req_valid),
    .rd_req_ready_o  (rd_req_ready),
    .rd_req_i        (rd_req),
    .fill_valid_o    (mem_fill_valid),
    .fill_ready_i    (mem_fill_ready),
    .fill_o          (mem_fill),
    .rd_err_valid_o  (rd_err_valid),
    .rd_err_id_o     (rd_err_id),
    .wr_req_valid_i  (wr_req_valid),
    .wr_req_ready_o  (wr_req_ready),
    .wr_req_i        (wr_req),
    .wr_rsp_valid_o  (wr_rsp_valid),
    .wr_rsp_o        (wr_rsp),
    .m_axi_aw_valid_o(m_axi_aw_valid_o),
    .m_axi_aw_ready_i(m_axi_aw_ready_i),
    .m_axi_aw_o      (m_axi_aw_o),
    .m_axi_w_valid_o (m_axi_w_valid_o),
    .m_axi_w_ready_i (m_axi_w_ready_i),
    .m_axi_w_o       (m_axi_w_o),
    .m_axi_b_valid_i (m_axi_b_valid_i),
    .m_axi_b_ready_o (m_axi_b_ready_o),
    .m_axi_b_i       (m_axi_b_i),
    .m_axi_ar_valid_o(m_axi_ar_valid_o),
    .m_axi_ar_ready_i(m_axi_ar_ready_i),
    .m_axi_ar_o      (m_axi_ar_o),
    .m_axi_r_valid_i (m_axi_r_valid_i),
    .m_axi_r_ready_o (m_axi_r_ready_o),
    .m_axi_r_i       (m_axi_r_i)
  );

  assign stat_wb_o = done_valid;

  // --------------------------------------------------------------------------
  // Journal, release drains and walks
  // --------------------------------------------------------------------------

  kd_journal u_journal (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .slice_id_i         (slice_id_i),
    .journal_limit_i    (journal_limit_i),
    .journal_watermark_i(journal_watermark_i),
    .flush_req_i        (flush_req_i),
    .inval_req_i        (inval_req_i),
    .walk_busy_o        (walk_busy_o),
    .mshr_clear_o       (walk_clear),
    .append_valid_i     (journal_valid),
    .append_set_i       (journal_set),
    .append_way_i       (journal_way),
    .release_valid_i    (release_valid),
    .release_src_i      (release_src),
    .release_tag_i      (release_tag),
    .maint_valid_o      (maint_valid),
    .maint_ready_i      (maint_ready),
    .maint_op_o         (maint_op),
    .core_waiting_i     (core_valid),
    .ops_ahead_i        (ops_ahead),
    .wb_credits_i       (wb_credit_count),
    .wb_hold_i          (wb_hold),
    .wb_reserve_o       (wb_reserve),
    .maint_urgent_o     (maint_urgent),
    .scan_valid_i       (scan_valid),
    .scan_set_i         (scan_set),
    .scan_ways_i        (scan_ways),
    .maint_done_i       (maint_done),
    .wb_busy_i          (wb_busy),
    .wb_done_valid_i    (done_valid),
    .wb_done_i          (done),
    .ack_valid_o        (ack_valid),
    .ack_ready_i        (ack_ready),
    .ack_o              (ack)
  );

  // --------------------------------------------------------------------------
  // Error events
  // --------------------------------------------------------------------------

  // One event per kind waits here, so errors of different kinds in the same
  // cycle all reach the log. A repeat of a waiting kind adds nothing to it.
  // Malformed atomics are answered with err and logged as requests the slice
  // cannot perform.
  localparam int unsigned EventKinds = 4;

  typedef logic [EventKinds-1:0] event_vec_t;

  event_vec_t event_new;
  event_vec_t event_wait_q;
  event_vec_t event_send;
  line_addr_t event_addr   [EventKinds];
  line_addr_t event_addr_q [EventKinds];
  kd_err_e    event_kind   [EventKinds];

  assign event_new[0]  = rd_err_valid;
  assign event_addr[0] = rd_err_addr;
  assign event_kind[0] = ERR_RRESP;
  assign event_new[1]  = done_valid && done.err;
  assign event_addr[1] = done_addr;
  assign event_kind[1] = ERR_BRESP;
  assign event_new[2]  = far_err_valid;
  assign event_addr[2] = far_err_addr;
  assign event_kind[2] = ERR_FAR;
  assign event_new[3]  = core_pass && pass_amo_bad;
  assign event_addr[3] = pass_addr;
  assign event_kind[3] = ERR_REQUEST;

  // Lowest kind first
  assign event_send    = event_wait_q & (~event_wait_q + 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_wait_q <= '0;
      for (int unsigned kind = 0; kind < EventKinds; kind++) begin
        event_addr_q[kind] <= '0;
      end
    end else begin
      for (int unsigned kind = 0; kind < EventKinds; kind++) begin
        if (event_new[kind] && (!event_wait_q[kind] || event_send[kind])) begin
          event_wait_q[kind] <= 1'b1;
          event_addr_q[kind] <= event_addr[kind];
        end else if (event_send[kind]) begin
          event_wait_q[kind] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    err_kind_o = ERR_RRESP;
    err_addr_o = '0;
    for (int unsigned kind = 0; kind < EventKinds; kind++) begin
      if (event_send[kind]) begin
        err_kind_o = event_kind[kind];
        err_addr_o = {event_addr_q[kind], OFFSET_W'(0)};
      end
    end
  end

  assign err_valid_o = (event_wait_q != '0);

endmodule

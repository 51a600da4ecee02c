// ============================================================================
// kd_mshr.sv
// L2 miss status registers with ordered target lists
// ============================================================================

`include "kd_assert.svh"

module kd_mshr
  import kd_pkg::*;
  import kd_l2_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input  line_addr_t lookup_addr_i,
  output logic       lookup_hit_o,
  output mshr_id_t   lookup_id_o,
  output way_vec_t   lookup_locked_o,

  input  mshr_id_t      info_id_i,
  output kd_mshr_info_t info_o,
  output mshr_vec_t     free_o,
  output mshr_vec_t     current_o,

  input logic         cmd_valid_i,
  input kd_mshr_cmd_t cmd_i,

  input logic       mask_valid_i,
  input mshr_id_t   mask_id_i,
  input byte_mask_t mask_i,

  output logic      fill_valid_o,
  input  logic      fill_ready_i,
  output kd_l2_op_t fill_op_o,
  output logic      target_valid_o,
  input  logic      target_ready_i,
  output kd_l2_op_t target_op_o,

  output logic       rd_req_valid_o,
  input  logic       rd_req_ready_i,
  output kd_rd_req_t rd_req_o,
  input  logic       mem_fill_valid_i,
  output logic       mem_fill_ready_o,
  input  kd_fill_t   mem_fill_i,
  input  logic       rd_err_valid_i,
  input  mshr_id_t   rd_err_id_i,
  output line_addr_t rd_err_addr_o,

  output line_addr_t  check_addr_o,
  input  logic        check_hit_i,
  output logic        fwd_req_valid_o,
  input  logic        fwd_req_ready_i,
  output kd_fwd_req_t fwd_req_o,
  input  logic        fwd_rsp_valid_i,
  input  kd_fill_t    fwd_rsp_i,
  input  logic        fwd_rsp_ok_i,

  output logic        far_req_valid_o,
  input  logic        far_req_ready_i,
  output kd_far_req_t far_req_o,
  input  logic        far_rsp_valid_i,
  output logic        far_rsp_ready_o,
  input  kd_far_rsp_t far_rsp_i,
  output logic        far_valid_o,
  input  logic        far_ready_i,
  output kd_l2_op_t   far_op_o,
  output logic        far_err_valid_o,
  output line_addr_t  far_err_addr_o,

  input logic epoch_adv_i
);

  // A system atomic at the head of a list waits in FAR_EVICT until its own
  // write-back has left the data stage, in FAR_CHECK until kd_evict holds no
  // entry for the line, in FAR_SEND while its request is formed and offered,
  // and in FAR until the far response has passed the pipeline.
  typedef enum logic [3:0] {
    ENTRY_FREE      = 4'd0,
    ENTRY_MASK      = 4'd1,
    ENTRY_ISSUE     = 4'd2,
    ENTRY_FORWARD   = 4'd3,
    ENTRY_READ      = 4'd4,
    ENTRY_REPLAY    = 4'd5,
    ENTRY_FAR_EVICT = 4'd6,
    ENTRY_FAR_CHECK = 4'd7,
    ENTRY_FAR_SEND  = 4'd8,
    ENTRY_FAR       = 4'd9
  } entry_state_e;

  // fresh_sys is set when the read in flight, or the line it filled, is fresh
  // for system scope
  typedef struct packed {
    entry_state_e  state;
    line_addr_t    addr;
    l2_way_t       way;
    logic          sys;
    logic          err;
    logic          issued;
    logic          current;
    logic          fresh_sys;
    logic          fwd_plain;
    logic          fwd_sys;
    wb_id_t        fwd_id;
    logic          busy;
    byte_mask_t    merge_mask;
    amo_lane_t     lane;
    target_idx_t   head;
    target_count_t tail;
  } entry_t;

  localparam target_count_t TargetsMax = target_count_t'(L2_TARGETS);

  entry_t                       entry_q     [L2_MSHRS];
  entry_t                       entry_d     [L2_MSHRS];

  // --------------------------------------------------------------------------
  // Address match and view
  // --------------------------------------------------------------------------

  mshr_vec_t                    active;
  mshr_vec_t                    hit_vec;
  logic                         hit_any;
  l2_set_t                      lookup_set;

  // Entry fields read by the target store
  line_addr_t    [L2_MSHRS-1:0] entry_addr;
  l2_set_t       [L2_MSHRS-1:0] entry_set;
  target_idx_t   [L2_MSHRS-1:0] entry_head;
  target_count_t [L2_MSHRS-1:0] entry_tail;
  amo_lane_t     [L2_MSHRS-1:0] entry_lane;
  mshr_vec_t                    entry_err;
  mshr_vec_t                    entry_merge;

  // The set index folds the tag, so it is formed once per entry
  always_comb begin
    lookup_set = set_of(lookup_addr_i);
    for (int unsigned e = 0; e < L2_MSHRS; e++) begin
      entry_set[e]   = set_of(entry_q[e].addr);
      entry_addr[e]  = entry_q[e].addr;
      entry_head[e]  = entry_q[e].head;
      entry_tail[e]  = entry_q[e].tail;
      entry_lane[e]  = entry_q[e].lane;
      entry_err[e]   = entry_q[e].err;
      entry_merge[e] = (entry_q[e].merge_mask != '0);
    end
  end

  always_comb begin
    lookup_locked_o = '0;
    for (int unsigned e = 0; e < L2_MSHRS; e++) begin
      active[e]    = (entry_q[e].state != ENTRY_FREE);
      hit_vec[e]   = active[e] && (entry_q[e].addr == lookup_addr_i);
      free_o[e]    = !active[e];
      current_o[e] = entry_q[e].current;
      if (active[e] && (entry_set[e] == lookup_set)) begin
        lookup_locked_o[entry_q[e].way] = 1'b1;
      end
    end
  end

  kd_prio_enc #(
    .N(L2_MSHRS)
  ) u_hit_enc (
    .req_i  (hit_vec),
    .idx_o  (lookup_id_o),
    .valid_o(hit_any)
  );

  assign lookup_hit_o = hit_any;

  always_comb begin
    info_o.way        = entry_q[info_id_i].way;
    info_o.sys        = entry_q[info_id_i].sys;
    info_o.fresh_sys  = entry_q[info_id_i].fresh_sys;
    info_o.merge_mask = entry_q[info_id_i].merge_mask;
    info_o.head       = entry_q[info_id_i].head;
    info_o.tail       = entry_q[info_id_i].tail;
  end

  // --------------------------------------------------------------------------
  // Read issue
  // --------------------------------------------------------------------------

  // Entries overlap in three stages: pick, check and send. The arbiter output
  // goes straight to a register because the 48-way round robin fills most of
  // a cycle, and the write-back check of the picked entry follows in the next
  // cycle. An entry held in either stage is kept out of the arbiter.
  logic       pick_valid_q;
  mshr_id_t   pick_id_q;
  mshr_vec_t  pick_grant_q;
  logic       send_valid_q;
  logic       send_forward_q;
  mshr_id_t   send_id_q;
  line_addr_t send_addr_q;
  wb_id_t     send_fwd_id_q;
  logic       send_sys_q;
  logic       forward_busy_q;
  mshr_vec_t  issue_wait;
  mshr_vec_t  issue_grant;
  mshr_id_t   issue_pick;
  logic       issue_pick_valid;
  logic       issue_start;
  logic       send_free;
  logic       pick_free;
  line_addr_t check_addr;
  logic       check_sys;
  logic       check_fwd_sys;
  logic       check_fwd_plain;
  wb_id_t     check_fwd_id;
  logic       check_fwd_ok;
  logic       forward_free;
  logic       check_read;
  logic       check_forward;
  logic       read_go;
  logic       forward_go;
  logic       pick_far;
  logic       check_issue;
  logic       check_far;
  logic       far_free;

  // Arbitration
  always_comb begin
    for (int unsigned e = 0; e < L2_MSHRS; e++) begin
      issue_wait[e] = (entry_q[e].state inside {ENTRY_ISSUE, ENTRY_FAR_CHECK})
          && !(pick_valid_q && pick_id_q == mshr_id_t'(e))
          && !(send_valid_q && send_id_q == mshr_id_t'(e));
    end
  end

  assign read_go     = rd_req_valid_o && rd_req_ready_i;
  assign forward_go  = fwd_req_valid_o && fwd_req_ready_i;
  assign send_free   = !send_valid_q || read_go || forward_go;
  assign pick_free   = !pick_valid_q || send_free;
  assign issue_start = pick_free && issue_pick_valid;

  kd_rr_arb #(
    .N(L2_MSHRS)
  ) u_issue_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (issue_wait),
    .advance_i  (issue_start),
    .gnt_o      (issue_grant),
    .gnt_idx_o  (issue_pick),
    .gnt_valid_o(issue_pick_valid)
  );

  // Write-back check
  // A forward must be fresh for every target, so a system-scope join in the
  // meantime changes the choice. A picked entry that may neither read nor
  // forward is dropped and waits for its next turn at the arbiter.
  // The picked entry is selected by the registered one-hot grant, so the
  // line reaches kd_evict through an AND-OR tree instead of a decode of the
  // index and its fanout
  always_comb begin
    check_addr      = '0;
    check_sys       = 1'b0;
    check_fwd_sys   = 1'b0;
    check_fwd_plain = 1'b0;
    check_fwd_id    = '0;
    pick_far        = 1'b0;
    for (int unsigned e = 0; e < L2_MSHRS; e++) begin
      if (pick_grant_q[e]) begin
        check_addr |= entry_q[e].addr;
        check_sys |= entry_q[e].sys;
        check_fwd_sys |= entry_q[e].fwd_sys;
        check_fwd_plain |= entry_q[e].fwd_plain;
        check_fwd_id |= entry_q[e].fwd_id;
        pick_far |= (entry_q[e].state == ENTRY_FAR_CHECK);
      end
    end
  end

  assign check_addr_o    = check_addr;
  assign check_fwd_ok    = check_sys ? check_fwd_sys : check_fwd_plain;
  assign forward_free    = !forward_busy_q && !(send_valid_q && send_forward_q);
  assign check_issue     = pick_valid_q && !pick_far && send_free;
  assign check_read      = check_issue && !check_hit_i;
  assign check_forward   = check_issue && check_hit_i && check_fwd_ok && forward_free;

  // A far atomic goes once no write of its line is left in kd_evict
  assign check_far       = pick_valid_q && pick_far && send_free && !check_hit_i && far_free;

  // Request channels
  assign rd_req_valid_o  = send_valid_q && !send_forward_q;
  assign rd_req_o.id     = send_id_q;
  assign rd_req_o.addr   = send_addr_q;
  assign fwd_req_valid_o = send_valid_q && send_forward_q;
  assign fwd_req_o.mshr  = send_id_q;
  assign fwd_req_o.id    = send_fwd_id_q;
  assign fwd_req_o.addr  = send_addr_q;
  assign fwd_req_o.sys   = send_sys_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q   <= 1'b0;
      pick_id_q      <= '0;
      pick_grant_q   <= '0;
      send_valid_q   <= 1'b0;
      send_forward_q <= 1'b0;
      send_id_q      <= '0;
      send_addr_q    <= '0;
      send_fwd_id_q  <= '0;
      send_sys_q     <= 1'b0;
    end else begin
      if (pick_free) begin
        pick_valid_q <= issue_pick_valid;
        pick_id_q    <= issue_pick;
        pick_grant_q <= issue_grant;
      end
      if (send_free) begin
        send_valid_q   <= check_read || check_forward;
        send_forward_q <= check_forward;
        send_id_q      <= pick_id_q;
        send_addr_q    <= check_addr;
        send_fwd_id_q  <= check_fwd_id;
        send_sys_q     <= check_sys;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Fill sources
  // --------------------------------------------------------------------------

  // Only one forward is in flight, so its answer always finds the buffer free.
  // A forward answer goes ahead of a memory fill into the offer queue.
  logic     forward_valid_q;
  kd_fill_t forward_fill_q;
  logic     forward_taken;
  logic     forward_refused;
  kd_fill_t fill_pick;
  logic     fill_in_valid;
  logic     fill_in_ready;

  assign forward_refused  = fwd_rsp_valid_i && !fwd_rsp_ok_i;
  assign fill_in_valid    = forward_valid_q || mem_fill_valid_i;
  assign fill_pick        = forward_valid_q ? forward_fill_q : mem_fill_i;
  assign forward_taken    = forward_valid_q && fill_in_ready;
  assign mem_fill_ready_o = fill_in_ready && !forward_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_valid_q <= 1'b0;
      forward_fill_q  <= '0;
      forward_busy_q  <= 1'b0;
    end else begin
      if (fwd_rsp_valid_i && fwd_rsp_ok_i) begin
        forward_valid_q <= 1'b1;
        forward_fill_q  <= fwd_rsp_i;
      end else if (forward_taken) begin
        forward_valid_q <= 1'b0;
      end
      if (forward_go) begin
        forward_busy_q <= 1'b1;
      end else if (forward_taken || forward_refused) begin
        forward_busy_q <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Target lists
  // --------------------------------------------------------------------------

  mshr_vec_t reissue_wait;
  logic      reissue_start;
  mshr_id_t  reissue_pick;
  logic      join_refetch;
  logic      far_sent;
  logic      far_load;
  mshr_id_t  far_id;
  amo_lane_t far_lane;

  always_comb begin
    for (int unsigned e = 0; e < L2_MSHRS; e++) begin
      reissue_wait[e] = (entry_q[e].state == ENTRY_REPLAY) && !entry_q[e].busy;
    end
  end

  kd_mshr_list u_list (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .entry_addr_i   (entry_addr),
    .entry_set_i    (entry_set),
    .entry_head_i   (entry_head),
    .entry_tail_i   (entry_tail),
    .entry_lane_i   (entry_lane),
    .entry_err_i    (entry_err),
    .entry_merge_i  (entry_merge),
    .reissue_wait_i (reissue_wait),
    .cmd_valid_i    (cmd_valid_i),
    .cmd_i          (cmd_i),
    .join_refetch_i (join_refetch),
    .fill_in_valid_i(fill_in_valid),
    .fill_in_ready_o(fill_in_ready),
    .fill_in_i      (fill_pick),
    .fill_valid_o   (fill_valid_o),
    .fill_ready_i   (fill_ready_i),
    .fill_op_o      (fill_op_o),
    .reissue_start_o(reissue_start),
    .reissue_id_o   (reissue_pick),
    .target_valid_o (target_valid_o),
    .target_ready_i (target_ready_i),
    .target_op_o    (target_op_o),
    .far_start_i    (check_far),
    .far_start_id_i (pick_id_q),
    .far_free_o     (far_free),
    .far_load_o     (far_load),
    .far_id_o       (far_id),
    .far_lane_o     (far_lane),
    .far_sent_o     (far_sent),
    .far_req_valid_o(far_req_valid_o),
    .far_req_ready_i(far_req_ready_i),
    .far_req_o      (far_req_o),
    .far_rsp_valid_i(far_rsp_valid_i),
    .far_rsp_ready_o(far_rsp_ready_o),
    .far_rsp_i      (far_rsp_i),
    .far_valid_o    (far_valid_o),
    .far_ready_i    (far_ready_i),
    .far_op_o       (far_op_o)
  );

  // The error is logged when the far end hands it over, not when the pipeline
  // takes it, so that the log is not held behind fills
  assign far_err_valid_o = far_rsp_valid_i && far_rsp_ready_o && far_rsp_i.err;
  assign far_err_addr_o  = entry_q[far_rsp_i.id].addr;
  assign rd_err_addr_o   = entry_q[rd_err_id_i].addr;

  // --------------------------------------------------------------------------
  // Entry update
  // --------------------------------------------------------------------------

  always_comb begin
    join_refetch = 1'b0;
    for (int unsigned e = 0; e < L2_MSHRS; e++) begin
      entry_d[e] = entry_q[e];

      // Read issue and forward answers
      if (read_go && send_id_q == mshr_id_t'(e)) begin
        entry_d[e].state     = ENTRY_READ;
        entry_d[e].issued    = 1'b1;
        entry_d[e].current   = 1'b1;
        entry_d[e].fresh_sys = 1'b1;
      end
      // A join after the forward is chosen already sees it as issued
      if (check_forward && pick_id_q == mshr_id_t'(e)) begin
        entry_d[e].issued    = 1'b1;
        entry_d[e].current   = 1'b1;
        entry_d[e].fresh_sys = entry_q[e].fwd_sys;
      end
      if (forward_go && send_id_q == mshr_id_t'(e)) begin
        entry_d[e].state = ENTRY_FORWARD;
      end
      if (forward_refused && fwd_rsp_i.id == mshr_id_t'(e)) begin
        entry_d[e].state     = ENTRY_ISSUE;
        entry_d[e].issued    = 1'b0;
        entry_d[e].current   = 1'b0;
        entry_d[e].fwd_plain = 1'b0;
        entry_d[e].fwd_sys   = 1'b0;
      end
      if (fwd_rsp_valid_i && fwd_rsp_ok_i && fwd_rsp_i.id == mshr_id_t'(e)) begin
        entry_d[e].state = ENTRY_READ;
      end
      if (epoch_adv_i) begin
        entry_d[e].current = 1'b0;
      end

      // Merge mask from the data stage, or the own write-back of a far
      // atomic handed to kd_evict
      if (mask_valid_i && mask_id_i == mshr_id_t'(e)) begin
        if (entry_q[e].state == ENTRY_FAR_EVICT) begin
          entry_d[e].state = ENTRY_FAR_CHECK;
        end else begin
          entry_d[e].state      = ENTRY_ISSUE;
          entry_d[e].merge_mask = mask_i;
        end
      end

      // Far request progress
      if (check_far && pick_id_q == mshr_id_t'(e)) begin
        entry_d[e].state = ENTRY_FAR_SEND;
      end
      if (far_load && far_id == mshr_id_t'(e)) begin
        entry_d[e].lane = far_lane;
      end
      if (far_sent && far_id == mshr_id_t'(e)) begin
        entry_d[e].state = ENTRY_FAR;
      end

      // Pipeline commands
      if (cmd_valid_i && cmd_i.id == mshr_id_t'(e)) begin
        unique case (cmd_i.cmd)
          MSHR_ALLOC: begin
            entry_d[e]           = '0;
            entry_d[e].state     = cmd_i.mask_known ? ENTRY_ISSUE : ENTRY_MASK;
            entry_d[e].addr      = cmd_i.addr;
            entry_d[e].way       = cmd_i.way;
            entry_d[e].sys       = cmd_i.sys;
            entry_d[e].fwd_plain = cmd_i.fwd_plain;
            entry_d[e].fwd_sys   = cmd_i.fwd_sys;
            entry_d[e].fwd_id    = cmd_i.fwd_id;
            entry_d[e].tail      = target_count_t'(1);
            if (cmd_i.far_atomic) begin
              entry_d[e].state = cmd_i.mask_known ? ENTRY_FAR_CHECK : ENTRY_FAR_EVICT;
            end
          end
          MSHR_JOIN: begin
            // The refetch decision sees a read issued in this same cycle
            join_refetch = entry_d[e].issued && (!entry_d[e].current
                || (cmd_i.target.scope == SCOPE_SYS && !entry_d[e].fresh_sys));
            entry_d[e].tail = entry_q[e].tail + 1'b1;
            if (cmd_i.target.scope == SCOPE_SYS) begin
              entry_d[e].sys = 1'b1;
            end
          end
          MSHR_FILL: begin
            entry_d[e].err  = cmd_i.err;
            entry_d[e].head = entry_q[e].head + target_idx_t'(cmd_i.lead);
            if (target_count_t'(entry_q[e].head) + cmd_i.lead == entry_q[e].tail) begin
              entry_d[e].state = ENTRY_FREE;
            end else begin
              entry_d[e].state = ENTRY_REPLAY;
            end
          end
          MSHR_POP: begin
            entry_d[e].busy = 1'b0;
            entry_d[e].head = entry_q[e].head + 1'b1;
            if (target_count_t'(entry_q[e].head) + 1'b1 == entry_q[e].tail) begin
              entry_d[e].state = ENTRY_FREE;
            end
          end
          MSHR_REFETCH: begin
            entry_d[e].state      = cmd_i.mask_known ? ENTRY_ISSUE : ENTRY_MASK;
            entry_d[e].busy       = 1'b0;
            entry_d[e].merge_mask = '0;
            entry_d[e].issued     = 1'b0;
            entry_d[e].current    = 1'b0;
            entry_d[e].fresh_sys  = 1'b0;
            entry_d[e].fwd_plain  = 1'b0;
            entry_d[e].fwd_sys    = 1'b0;
            entry_d[e].err        = 1'b0;
          end
          MSHR_FAR: begin
            entry_d[e].state      = cmd_i.mask_known ? ENTRY_FAR_CHECK : ENTRY_FAR_EVICT;
            entry_d[e].busy       = 1'b0;
            entry_d[e].merge_mask = '0;
            entry_d[e].issued     = 1'b0;
            entry_d[e].current    = 1'b0;
            entry_d[e].fresh_sys  = 1'b0;
            entry_d[e].fwd_plain  = 1'b0;
            entry_d[e].fwd_sys    = 1'b0;
          end
          MSHR_FAR_DONE: begin
            // The line has no valid bytes left, so the read after it merges
            // nothing
            entry_d[e].head       = entry_q[e].head + 1'b1;
            entry_d[e].state      = ENTRY_ISSUE;
            entry_d[e].merge_mask = '0;
            entry_d[e].err        = 1'b0;
            if (target_count_t'(entry_q[e].head) + 1'b1 == entry_q[e].tail) begin
              entry_d[e].state = ENTRY_FREE;
            end
          end
          MSHR_RETRY: begin
            entry_d[e].busy = 1'b0;
          end
          default: ;
        endcase
      end

      // Target op taken out of the list
      if (reissue_start && reissue_pick == mshr_id_t'(e)) begin
        entry_d[e].busy = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned e = 0; e < L2_MSHRS; e++) begin
        entry_q[e] <= '0;
      end
    end else begin
      for (int unsigned e = 0; e < L2_MSHRS; e++) begin
        entry_q[e] <= entry_d[e];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  logic line_twice;
  logic way_twice;
  logic same_way;

  always_comb begin
    line_twice = 1'b0;
    way_twice  = 1'b0;
    same_way   = 1'b0;
    for (int unsigned e = 0; e < L2_MSHRS; e++) begin
      for (int unsigned other = e + 1; other < L2_MSHRS; other++) begin
        if (active[e] && active[other]) begin
          line_twice |= (entry_q[e].addr == entry_q[other].addr);
          same_way = (entry_q[e].way == entry_q[other].way);
          way_twice |= same_way && (entry_set[e] == entry_set[other]);
        end
      end
    end
  end

  entry_state_e  cmd_state;
  logic          cmd_busy;
  target_count_t cmd_tail;
  logic          cmd_needs_active;
  logic          read_stall;
  logic          forward_stall;
  logic          cmd_fill;
  logic          cmd_target;
  logic          cmd_far_start;

  assign cmd_state        = entry_q[cmd_i.id].state;
  assign cmd_busy         = entry_q[cmd_i.id].busy;
  assign cmd_tail         = entry_q[cmd_i.id].tail;
  assign cmd_needs_active = !(cmd_i.cmd inside {MSHR_NONE, MSHR_ALLOC});
  assign read_stall       = rd_req_valid_o && !rd_req_ready_i;
  assign forward_stall    = fwd_req_valid_o && !fwd_req_ready_i;
  assign cmd_fill         = cmd_valid_i && cmd_i.cmd == MSHR_FILL;
  assign cmd_target       = cmd_valid_i && cmd_i.cmd inside {MSHR_POP, MSHR_REFETCH, MSHR_RETRY};
  assign cmd_far_start    = cmd_valid_i && cmd_i.cmd == MSHR_FAR;

  `KD_ASSERT(OneEntryPerLine_A, !line_twice)
  `KD_ASSERT(OneEntryPerWay_A, !way_twice)
  `KD_ASSERT(LookupOneHit_A, $onehot0(hit_vec))
  `KD_ASSERT(AllocFree_A, cmd_valid_i && cmd_i.cmd == MSHR_ALLOC |-> !active[cmd_i.id])
  `KD_ASSERT(CommandActive_A, cmd_valid_i && cmd_needs_active |-> active[cmd_i.id])
  `KD_ASSERT(JoinRoom_A, cmd_valid_i && cmd_i.cmd == MSHR_JOIN |-> cmd_tail < TargetsMax)
  `KD_ASSERT(FillAwaited_A, cmd_fill |-> cmd_state inside {ENTRY_READ, ENTRY_FORWARD})
  `KD_ASSERT(TargetFromReplay_A, cmd_target |-> cmd_state == ENTRY_REPLAY && cmd_busy)
  `KD_ASSERT(FarFromReplay_A, cmd_far_start |-> cmd_state == ENTRY_REPLAY && cmd_busy)
  `KD_ASSERT(MaskAwaited_A,
             mask_valid_i |-> entry_q[mask_id_i].state inside {ENTRY_MASK, ENTRY_FAR_EVICT})
  `KD_ASSERT(MaskNotWithCommand_A, mask_valid_i && cmd_valid_i |-> mask_id_i != cmd_i.id)
  `KD_ASSERT(FillFromReader_A, mem_fill_valid_i |-> entry_q[mem_fill_i.id].state == ENTRY_READ)
  `KD_ASSERT(ReadErrorAwaited_A, rd_err_valid_i |-> entry_q[rd_err_id_i].state == ENTRY_READ)
  `KD_ASSERT(ForwardAnswered_A, fwd_rsp_valid_i |-> forward_busy_q && !forward_valid_q)
  `KD_ASSERT(PickIssuable_A,
             pick_valid_q |-> entry_q[pick_id_q].state inside {ENTRY_ISSUE, ENTRY_FAR_CHECK})
  `KD_ASSERT(SendIssuable_A, send_valid_q |-> entry_q[send_id_q].state == ENTRY_ISSUE)
  `KD_ASSERT(SendAddress_A, send_valid_q |-> send_addr_q == entry_q[send_id_q].addr)
  `KD_ASSERT(PickGrantOneHot_A, pick_grant_q == (pick_valid_q ? mshr_vec_t'(1) << pick_id_q : '0))
  `KD_ASSERT(PickNotSent_A, pick_valid_q && send_valid_q |-> pick_id_q != send_id_q)
  `KD_ASSERT(ForwardAlone_A, fwd_req_valid_o |-> !forward_busy_q)
  `KD_ASSERT(ReadHeld_A, read_stall |=> rd_req_valid_o && $stable(rd_req_o))
  `KD_ASSERT(ForwardHeld_A, forward_stall |=> fwd_req_valid_o && $stable(fwd_req_o))
  `KD_ASSERT(FillOfferAwaited_A,
             fill_valid_o |-> entry_q[fill_op_o.mshr].state inside {ENTRY_READ, ENTRY_FORWARD})
  `KD_ASSERT(
      FillCountLeads_A,
      fill_valid_o |-> 32'(entry_q[fill_op_o.mshr].head) + 32'(fill_op_o.credits) <= 32'(entry_q[fill_op_o.mshr].tail))
  `KD_ASSERT(FarSendState_A, !far_free |-> entry_q[far_id].state == ENTRY_FAR_SEND)
  `KD_ASSERT(FarAnswerAwaited_A, far_valid_o |-> entry_q[far_op_o.mshr].state == ENTRY_FAR)
  `KD_ASSERT(FarDoneAwaited_A, cmd_valid_i && cmd_i.cmd == MSHR_FAR_DONE |-> cmd_state == ENTRY_FAR)

endmodule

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

  localparam int unsigned PayloadW = $bits(kd_mshr_payload_t);

  typedef logic [PAYLOAD_ADDR_W-1:0] payload_addr_t;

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


  typedef enum logic [1:0] {
    TARGET_IDLE = 2'd0,
    TARGET_READ = 2'd1,
    TARGET_LOAD = 2'd2,
    TARGET_SHOW = 2'd3
  } target_state_e;

  // fresh_sys is set when the read in flight, or the line it filled, is fresh
  // for system scope
  typedef struct packed {
    entry_state_e                     state;
    line_addr_t                       addr;
    l2_way_t                          way;
    logic                             sys;
    logic                             err;
    logic                             issued;
    logic                             current;
    logic                             fresh_sys;
    logic                             fwd_plain;
    logic                             fwd_sys;
    wb_id_t                           fwd_id;
    logic                             busy;
    byte_mask_t                       merge_mask;
    amo_lane_t                        lane;
    target_idx_t                      head;
    target_count_t                    tail;
    kd_mshr_target_t [L2_TARGETS-1:0] targets;
  } entry_t;

  localparam target_count_t TargetsMax = target_count_t'(L2_TARGETS);

  entry_t    entry_q    [L2_MSHRS];
  entry_t    entry_d    [L2_MSHRS];

  // --------------------------------------------------------------------------
  // Address match and view
  // --------------------------------------------------------------------------

  mshr_vec_t active;
  mshr_vec_t hit_vec;
  logic      hit_any;
  l2_set_t   entry_set  [L2_MSHRS];
  l2_set_t   lookup_set;

  // The set index folds the tag, so it is formed once per entry
  always_comb begin
    lookup_set = set_of(lookup_addr_i);
    for (int unsigned e = 0; e < L2_MSHRS; e++) begin
      entry_set[e] = set_of(entry_q[e].addr);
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
    info_o.targets    = entry_q[info_id_i].targets;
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
  // Only the grant index of the re-issue arbiter is used
  // verilator lint_off UNUSEDSIGNAL
  mshr_vec_t  reissue_grant;
  // verilator lint_on UNUSEDSIGNAL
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
  // Fills are offered to P0 from a two-entry queue, each with its set and its
  // count k of leading loads. A load that joins later is re-issued behind it.
  logic      forward_valid_q;
  kd_fill_t  forward_fill_q;
  logic      forward_taken;
  logic      forward_refused;
  kd_fill_t  fill_pick;
  logic      fill_in_valid;
  logic      fill_in_ready;
  kd_l2_op_t fill_in_op;
  // Only the address, merge mask and list of the entry are read
  // verilator lint_off UNUSEDSIGNAL
  entry_t    fill_entry;
  // verilator lint_on UNUSEDSIGNAL

  assign forward_refused  = fwd_rsp_valid_i && !fwd_rsp_ok_i;
  assign fill_in_valid    = forward_valid_q || mem_fill_valid_i;
  assign fill_pick        = forward_valid_q ? forward_fill_q : mem_fill_i;
  assign forward_taken    = forward_valid_q && fill_in_ready;
  assign mem_fill_ready_o = fill_in_ready && !forward_valid_q;
  assign fill_entry       = entry_q[fill_pick.id];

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

  always_comb begin
    fill_in_op            = '0;
    fill_in_op.source     = SOURCE_FILL;
    fill_in_op.set        = entry_set[fill_pick.id];
    fill_in_op.bank_write = (fill_entry.merge_mask != '0);
    fill_in_op.op         = XOP_READ;
    fill_in_op.mshr       = fill_pick.id;
    fill_in_op.addr       = fill_entry.addr;
    fill_in_op.data       = fill_pick.data;
    fill_in_op.err        = fill_pick.err;
    for (int unsigned k = 0; k < L2_TARGETS; k++) begin
      automatic int unsigned slot = 32'(fill_entry.head) + k;
      automatic target_idx_t index = target_idx_t'(slot);
      if (slot < 32'(fill_entry.tail) && fill_in_op.credits == target_count_t'(k)
          && fill_entry.targets[index].op == XOP_READ && !fill_entry.targets[index].refetch)
      begin
        fill_in_op.credits = fill_in_op.credits + 1'b1;
      end
    end
  end

  kd_fifo #(
    .T    (kd_l2_op_t),
    .DEPTH(2)
  ) u_fill_offers (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (fill_in_valid),
    .in_ready_o (fill_in_ready),
    .in_data_i  (fill_in_op),
    .out_valid_o(fill_valid_o),
    .out_ready_i(fill_ready_i),
    .out_data_o (fill_op_o),
    // verilator lint_off PINCONNECTEMPTY
    .count_o    ()
    // verilator lint_on PINCONNECTEMPTY
  );

  // --------------------------------------------------------------------------
  // Target re-issue
  // --------------------------------------------------------------------------

  // One target at a time per entry, and one payload read at a time overall.
  // The pick is registered before the payload read, and the RAM output is
  // held while the op waits at the arbiter.
  mshr_vec_t        reissue_wait;
  mshr_id_t         reissue_pick;
  logic             reissue_pick_valid;
  logic             reissue_start;
  target_state_e    target_state_q;
  mshr_id_t         target_id_q;
  target_idx_t      target_slot_q;
  logic             payload_re;
  kd_mshr_payload_t payload_rdata;
  kd_mshr_target_t  target_meta;
  logic             payload_we;
  payload_addr_t    payload_waddr;
  payload_addr_t    payload_raddr;
  mshr_id_t         payload_id;
  target_idx_t      payload_slot;
  mshr_id_t         far_id;
  logic             far_read;

  always_comb begin
    for (int unsigned e = 0; e < L2_MSHRS; e++) begin
      reissue_wait[e] = (entry_q[e].state == ENTRY_REPLAY) && !entry_q[e].busy;
    end
  end

  // The far request reads the payload port only while no target holds it
  assign reissue_start = (target_state_q == TARGET_IDLE) && reissue_pick_valid && !far_read;

  kd_rr_arb #(
    .N(L2_MSHRS)
  ) u_reissue_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (reissue_wait),
    .advance_i  (reissue_start),
    .gnt_o      (reissue_grant),
    .gnt_idx_o  (reissue_pick),
    .gnt_valid_o(reissue_pick_valid)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      target_state_q <= TARGET_IDLE;
      target_id_q    <= '0;
      target_slot_q  <= '0;
    end else begin
      unique case (target_state_q)
        TARGET_IDLE: begin
          if (reissue_start) begin
            target_state_q <= TARGET_READ;
            target_id_q    <= reissue_pick;
          end
        end
        TARGET_READ: begin
          target_state_q <= TARGET_LOAD;
          target_slot_q  <= entry_q[target_id_q].head;
        end
        TARGET_LOAD: begin
          target_state_q <= TARGET_SHOW;
        end
        TARGET_SHOW: begin
          if (target_ready_i) begin
            target_state_q <= TARGET_IDLE;
          end
        end
        default: target_state_q <= TARGET_IDLE;
      endcase
    end
  end

  // An allocating atomic is re-issued or sent far from its payload, so the
  // first target is written too
  assign payload_re    = (target_state_q == TARGET_READ) || far_read;
  assign payload_id    = far_read ? far_id : target_id_q;
  assign payload_raddr = {payload_id, entry_q[payload_id].head};
  assign payload_we    = cmd_valid_i && (cmd_i.cmd inside {MSHR_ALLOC, MSHR_JOIN});
  assign payload_slot  = (cmd_i.cmd == MSHR_ALLOC) ? '0 : target_idx_t'(entry_q[cmd_i.id].tail);
  assign payload_waddr = {cmd_i.id, payload_slot};

  kd_ram_1r1w #(
    .WIDTH(PayloadW),
    .DEPTH(PAYLOAD_ROWS)
  ) u_payload (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .re_i   (payload_re),
    .raddr_i(payload_raddr),
    .rdata_o(payload_rdata),
    .we_i   (payload_we),
    .waddr_i(payload_waddr),
    .wdata_i(cmd_i.payload)
  );

  // The op is formed from the payload read and the list in TARGET_LOAD and
  // offered from a register
  kd_l2_op_t target_op_d;
  kd_l2_op_t target_op_q;

  assign target_meta    = entry_q[target_id_q].targets[target_slot_q];
  assign target_valid_o = (target_state_q == TARGET_SHOW);
  assign target_op_o    = target_op_q;

  always_comb begin
    target_op_d            = '0;
    target_op_d.source     = SOURCE_TARGET;
    target_op_d.set        = entry_set[target_id_q];
    target_op_d.credits    = target_count_t'(1);
    target_op_d.bank_write = may_write_d2(target_meta.op, target_meta.scope, payload_rdata.be);
    target_op_d.op         = target_meta.op;
    target_op_d.scope      = target_meta.scope;
    target_op_d.amo        = target_meta.amo;
    target_op_d.size       = target_meta.size;
    target_op_d.src        = target_meta.src;
    target_op_d.tag        = target_meta.tag;
    target_op_d.refetch    = target_meta.refetch;
    target_op_d.addr       = entry_q[target_id_q].addr;
    target_op_d.be         = payload_rdata.be;
    target_op_d.data       = payload_rdata.data;
    target_op_d.compare    = payload_rdata.compare;
    target_op_d.mshr       = target_id_q;
    target_op_d.err        = entry_q[target_id_q].err;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      target_op_q <= '0;
    end else if (target_state_q == TARGET_LOAD) begin
      target_op_q <= target_op_d;
    end
  end

  // --------------------------------------------------------------------------
  // Far-atomic channel
  // --------------------------------------------------------------------------

  logic      far_sent;
  logic      far_load;
  mshr_id_t  far_rsp_id;
  amo_lane_t far_lane;

  kd_far u_far (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .start_i        (check_far),
    .start_id_i     (pick_id_q),
    .free_o         (far_free),
    .port_idle_i    (target_state_q == TARGET_IDLE),
    .read_o         (far_read),
    .id_o           (far_id),
    .line_i         (entry_q[far_id].addr),
    .head_i         (entry_q[far_id].targets[entry_q[far_id].head]),
    .payload_i      (payload_rdata),
    .lane_valid_o   (far_load),
    .lane_o         (far_lane),
    .sent_o         (far_sent),
    .far_req_valid_o(far_req_valid_o),
    .far_req_ready_i(far_req_ready_i),
    .far_req_o      (far_req_o),
    .far_rsp_valid_i(far_rsp_valid_i),
    .far_rsp_ready_o(far_rsp_ready_o),
    .far_rsp_i      (far_rsp_i),
    .rsp_id_o       (far_rsp_id),
    .rsp_set_i      (entry_set[far_rsp_id]),
    .rsp_line_i     (entry_q[far_rsp_id].addr),
    .rsp_lane_i     (entry_q[far_rsp_id].lane),
    .rsp_head_i     (entry_q[far_rsp_id].targets[entry_q[far_rsp_id].head]),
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
            entry_d[e]            = '0;
            entry_d[e].state      = cmd_i.mask_known ? ENTRY_ISSUE : ENTRY_MASK;
            entry_d[e].addr       = cmd_i.addr;
            entry_d[e].way        = cmd_i.way;
            entry_d[e].sys        = cmd_i.sys;
            entry_d[e].fwd_plain  = cmd_i.fwd_plain;
            entry_d[e].fwd_sys    = cmd_i.fwd_sys;
            entry_d[e].fwd_id     = cmd_i.fwd_id;
            entry_d[e].tail       = target_count_t'(1);
            entry_d[e].targets[0] = cmd_i.target;
            if (cmd_i.far_atomic) begin
              entry_d[e].state = cmd_i.mask_known ? ENTRY_FAR_CHECK : ENTRY_FAR_EVICT;
            end
          end
          MSHR_JOIN: begin
            // The refetch decision sees a read issued in this same cycle
            entry_d[e].targets[target_idx_t'(entry_q[e].tail)] = cmd_i.target;
            entry_d[e].targets[target_idx_t'(entry_q[e].tail)].refetch =
                entry_d[e].issued && (!entry_d[e].current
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

      // Refetch mark spent
      if (cmd_valid_i && cmd_i.id == mshr_id_t'(e) && cmd_i.cmd == MSHR_REFETCH) begin
        entry_d[e].targets[entry_q[e].head].refetch = 1'b0;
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
  logic          target_stall;
  logic          cmd_fill;
  logic          cmd_target;
  logic          cmd_far_start;

  assign cmd_state        = entry_q[cmd_i.id].state;
  assign cmd_busy         = entry_q[cmd_i.id].busy;
  assign cmd_tail         = entry_q[cmd_i.id].tail;
  assign cmd_needs_active = !(cmd_i.cmd inside {MSHR_NONE, MSHR_ALLOC});
  assign read_stall       = rd_req_valid_o && !rd_req_ready_i;
  assign forward_stall    = fwd_req_valid_o && !fwd_req_ready_i;
  assign target_stall     = target_valid_o && !target_ready_i;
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
  `KD_ASSERT(FillHeld_A, fill_valid_o && !fill_ready_i |=> fill_valid_o)
  `KD_ASSERT(FillOfferAwaited_A,
             fill_valid_o |-> entry_q[fill_op_o.mshr].state inside {ENTRY_READ, ENTRY_FORWARD})
  `KD_ASSERT(
      FillCountLeads_A,
      fill_valid_o |-> 32'(entry_q[fill_op_o.mshr].head) + 32'(fill_op_o.credits) <= 32'(entry_q[fill_op_o.mshr].tail))
  `KD_ASSERT(TargetHeld_A, target_stall |=> target_valid_o && $stable(target_op_o))
  `KD_ASSERT(PayloadRowApart_A, payload_re && payload_we |-> payload_raddr != payload_waddr)
  `KD_ASSERT(FarSendState_A, !far_free |-> entry_q[far_id].state == ENTRY_FAR_SEND)
  `KD_ASSERT(FarAnswerAwaited_A, far_valid_o |-> entry_q[far_op_o.mshr].state == ENTRY_FAR)
  `KD_ASSERT(FarDoneAwaited_A, cmd_valid_i && cmd_i.cmd == MSHR_FAR_DONE |-> cmd_state == ENTRY_FAR)

endmodule

// ============================================================================
// kd_evict.sv
// Write-back buffer with combining and forwarding
// ============================================================================

`include "kd_assert.svh"

module kd_evict
  import kd_pkg::*;
(
  input  logic         clk_i,
  input  logic         rst_ni,
  input  logic         alloc_valid_i,
  input  kd_wb_alloc_t alloc_i,
  output logic         alloc_credit_o,
  input  line_addr_t   lookup_addr_i,
  output logic         lookup_hit_o,
  output kd_wb_match_t lookup_o,
  input  line_addr_t   check_addr_i,
  output logic         check_hit_o,
  input  logic         fwd_req_valid_i,
  output logic         fwd_req_ready_o,
  input  kd_fwd_req_t  fwd_req_i,
  output logic         fwd_rsp_valid_o,
  output kd_fill_t     fwd_rsp_o,
  output logic         fwd_rsp_ok_o,
  input  logic         epoch_adv_i,
  output logic         wr_req_valid_o,
  input  logic         wr_req_ready_i,
  output kd_wr_req_t   wr_req_o,
  input  logic         wr_rsp_valid_i,
  input  kd_wr_rsp_t   wr_rsp_i,
  output logic         busy_o         [WB_ENTRIES],
  output logic         done_valid_o,
  output kd_wr_rsp_t   done_o,
  output line_addr_t   done_addr_o
);

  localparam int unsigned WrDepth = 3;
  localparam int unsigned WrCountWidth = $clog2(WrDepth + 1);
  localparam int unsigned CreditWidth = $clog2(WB_ENTRIES + 1) + 1;

  typedef logic [WB_ENTRIES-1:0] entry_vec_t;
  typedef logic [CreditWidth-1:0] credit_count_t;

  localparam credit_count_t CreditsAtReset = credit_count_t'(WB_ENTRIES);

  // Every vector encoded here has at most one bit set, so an OR of indices
  // replaces a priority encoder and its carry chain.
  function automatic wb_id_t onehot_index(entry_vec_t onehot);
    wb_id_t index;
    index = '0;
    for (int unsigned i = 0; i < WB_ENTRIES; i++) begin
      if (onehot[i]) begin
        index |= wb_id_t'(i);
      end
    end
    return index;
  endfunction

  // ----------------------------------------------------------------------------
  // Entry state
  // ----------------------------------------------------------------------------

  entry_vec_t busy_q;
  entry_vec_t busy_d;
  entry_vec_t issued_q;
  entry_vec_t issued_d;
  entry_vec_t held_q;
  entry_vec_t held_d;
  entry_vec_t full_q;
  entry_vec_t full_d;
  entry_vec_t sys_q;
  entry_vec_t sys_d;
  entry_vec_t current_q;
  entry_vec_t current_d;

  // older_q[i][j] is set when entry j was allocated before entry i
  entry_vec_t older_q      [WB_ENTRIES];
  entry_vec_t older_d      [WB_ENTRIES];

  line_addr_t addr_q       [WB_ENTRIES];
  byte_mask_t strb_q       [WB_ENTRIES];
  wb_id_t     held_by_q    [WB_ENTRIES];

  // ----------------------------------------------------------------------------
  // Address match
  // ----------------------------------------------------------------------------

  entry_vec_t alloc_match;
  entry_vec_t lookup_match;
  entry_vec_t check_match;
  entry_vec_t retire_vec;

  always_comb begin
    for (int unsigned i = 0; i < WB_ENTRIES; i++) begin
      alloc_match[i]  = busy_q[i] && (addr_q[i] == alloc_i.addr);
      lookup_match[i] = busy_q[i] && (addr_q[i] == lookup_addr_i);
      check_match[i]  = busy_q[i] && (addr_q[i] == check_addr_i);
      retire_vec[i]   = wr_rsp_valid_i && (wr_rsp_i.id == wb_id_t'(i));
    end
  end

  assign check_hit_o = (check_match != '0);

  // A line has at most one entry on AXI and one held behind it, and the held
  // one is the younger. An entry with another held behind it is shadowed, a
  // set taken from flops alone, so the youngest match is found without a
  // priority select after the compare.
  entry_vec_t shadowed;
  entry_vec_t lookup_pick;

  always_comb begin
    shadowed = '0;
    for (int unsigned i = 0; i < WB_ENTRIES; i++) begin
      if (held_q[i]) begin
        shadowed[held_by_q[i]] = 1'b1;
      end
    end
  end

  assign lookup_pick      = lookup_match & ~shadowed;
  assign lookup_hit_o     = (lookup_match != '0);
  assign lookup_o.id      = onehot_index(lookup_pick);
  assign lookup_o.full    = ((lookup_pick & full_q) != '0);
  assign lookup_o.sys     = ((lookup_pick & sys_q) != '0);
  assign lookup_o.current = ((lookup_pick & current_q) != '0);
  assign lookup_o.issued  = ((lookup_pick & issued_q) != '0);

  // ----------------------------------------------------------------------------
  // Allocation
  // ----------------------------------------------------------------------------

  entry_vec_t combine_vec;
  entry_vec_t ahead_vec;
  wb_id_t     combine_idx;
  logic       combine_found;
  wb_id_t     ahead_idx;
  logic       ahead_found;
  wb_id_t     free_idx;
  logic       free_found;
  logic       combine;
  logic       place;

  // An entry retiring this cycle no longer blocks a newcomer
  assign combine_vec   = alloc_match & ~issued_q;
  assign ahead_vec     = alloc_match & issued_q & ~retire_vec;

  assign combine_idx   = onehot_index(combine_vec);
  assign combine_found = (combine_vec != '0);

  assign ahead_idx     = onehot_index(ahead_vec);
  assign ahead_found   = (ahead_vec != '0);

  kd_prio_enc #(
    .N(WB_ENTRIES)
  ) u_free_enc (
    .req_i  (~busy_q),
    .idx_o  (free_idx),
    .valid_o(free_found)
  );

  assign combine = alloc_valid_i && combine_found;
  assign place   = alloc_valid_i && !combine_found;

  // ----------------------------------------------------------------------------
  // Read port arbitration
  // ----------------------------------------------------------------------------

  // The data RAM has one read port. A combining write-back in the first stage
  // reads its old line first because allocations are never refused, then
  // forwards, then issue. The winner is registered and reads the RAM in the
  // next cycle, so the macro address pins are driven from flops and the port
  // is given away without alloc_valid_i.
  logic                          stage_valid_q;
  logic                          stage_found_q;
  wb_id_t                        stage_row_q;
  logic                          fetch_valid_q;
  wb_id_t                        fetch_row_q;
  logic                          stage_combine;
  logic                          fwd_go;
  logic                          fwd_fresh;
  entry_vec_t                    eligible;
  entry_vec_t                    oldest;
  wb_id_t                        issue_idx;
  logic                          issue_found;
  logic                          issue_go;
  logic                          issue_room;
  logic                          issue_read_q;
  wb_id_t                        issue_read_row_q;
  logic                          issue_pending_q;
  wb_id_t                        issue_row_q;
  logic       [WrCountWidth-1:0] wr_count;
  logic                          ram_re;
  wb_id_t                        ram_raddr;
  logic                          read_valid_q;
  logic                          read_combine_q;
  wb_id_t                        read_row_q;

  // A forward or a send must not read a row that the first or second stage
  // will still write
  assign stage_combine = stage_valid_q && stage_found_q;
  assign fwd_req_ready_o = !stage_combine && !(stage_valid_q && (stage_row_q == fwd_req_i.id))
      && !(fetch_valid_q && (fetch_row_q == fwd_req_i.id));
  assign fwd_go = fwd_req_valid_i && fwd_req_ready_o;

  // Freshness at the time of the forward. An epoch advance in the same cycle
  // counts as earlier, so a system entry is refused then (applied below).
  always_comb begin
    fwd_fresh = busy_q[fwd_req_i.id] && (addr_q[fwd_req_i.id] == fwd_req_i.addr)
        && full_q[fwd_req_i.id];
    if (sys_q[fwd_req_i.id]) begin
      fwd_fresh = fwd_fresh && current_q[fwd_req_i.id];
    end else begin
      fwd_fresh = fwd_fresh && !fwd_req_i.sys;
    end
  end

  // Oldest first among entries that are neither issued, held nor being
  // written
  always_comb begin
    eligible = busy_q & ~issued_q & ~held_q;
    if (stage_valid_q) begin
      eligible[stage_row_q] = 1'b0;
    end
    if (fetch_valid_q) begin
      eligible[fetch_row_q] = 1'b0;
    end
    for (int unsigned i = 0; i < WB_ENTRIES; i++) begin
      oldest[i] = eligible[i] && ((older_q[i] & eligible) == '0);
    end
  end

  assign issue_idx = onehot_index(oldest);
  assign issue_found = (oldest != '0);

  assign issue_room  = (WrCountWidth'(issue_read_q) + WrCountWidth'(issue_pending_q) + wr_count)
      < WrCountWidth'(WrDepth);
  assign issue_go = issue_found && issue_room && !combine && !stage_combine && !fwd_go;

  assign ram_re = stage_combine || fwd_go || issue_go;

  always_comb begin
    if (stage_combine) begin
      ram_raddr = stage_row_q;
    end else if (fwd_go) begin
      ram_raddr = fwd_req_i.id;
    end else begin
      ram_raddr = issue_idx;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q   <= 1'b0;
      read_combine_q <= 1'b0;
      read_row_q     <= '0;
    end else begin
      read_valid_q   <= ram_re;
      read_combine_q <= stage_combine;
      read_row_q     <= ram_raddr;
    end
  end

  // ----------------------------------------------------------------------------
  // Entry state update
  // ----------------------------------------------------------------------------

  always_comb begin
    busy_d    = busy_q & ~retire_vec;
    issued_d  = issued_q & ~retire_vec;
    held_d    = held_q;
    full_d    = full_q;
    sys_d     = sys_q;
    // The current clear comes from a flop of kd_epoch, and an entry placed
    // in its cycle is not current
    current_d = epoch_adv_i ? '0 : current_q;
    older_d   = older_q;

    // Release entries queued behind a retiring one
    for (int unsigned i = 0; i < WB_ENTRIES; i++) begin
      if (wr_rsp_valid_i && (held_by_q[i] == wr_rsp_i.id)) begin
        held_d[i] = 1'b0;
      end
    end

    if (issue_go) begin
      issued_d[issue_idx] = 1'b1;
    end

    // New entry, youngest of all
    if (place) begin
      busy_d[free_idx]    = 1'b1;
      issued_d[free_idx]  = 1'b0;
      held_d[free_idx]    = ahead_found;
      full_d[free_idx]    = alloc_i.full;
      sys_d[free_idx]     = alloc_i.sys;
      current_d[free_idx] = !epoch_adv_i;
    end

    // A full line replaces the entry and brings its own state. A partial one
    // adds only dirty bytes, so the freshness of the rest stays as it was.
    if (combine && alloc_i.full) begin
      full_d[combine_idx]    = 1'b1;
      sys_d[combine_idx]     = alloc_i.sys;
      current_d[combine_idx] = !epoch_adv_i;
    end

    // The row of a free entry follows the busy set, so it holds every older
    // entry when the entry is placed. A retiring entry leaves every row.
    for (int unsigned i = 0; i < WB_ENTRIES; i++) begin
      if (!busy_q[i]) begin
        older_d[i] = busy_q & ~retire_vec;
      end
      for (int unsigned j = 0; j < WB_ENTRIES; j++) begin
        if (retire_vec[j]) begin
          older_d[i][j] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q    <= '0;
      issued_q  <= '0;
      held_q    <= '0;
      full_q    <= '0;
      sys_q     <= '0;
      current_q <= '0;
      for (int unsigned i = 0; i < WB_ENTRIES; i++) begin
        older_q[i]   <= '0;
        held_by_q[i] <= '0;
      end
    end else begin
      busy_q    <= busy_d;
      issued_q  <= issued_d;
      held_q    <= held_d;
      full_q    <= full_d;
      sys_q     <= sys_d;
      current_q <= current_d;
      older_q   <= older_d;
      if (place) begin
        held_by_q[free_idx] <= ahead_idx;
      end
    end
  end

  // A free entry loads the incoming line in every cycle, so placement needs no
  // enable of its own
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < WB_ENTRIES; i++) begin
      if (!busy_q[i]) begin
        addr_q[i] <= alloc_i.addr;
        strb_q[i] <= alloc_i.mask;
      end
    end
    if (combine) begin
      strb_q[combine_idx] <= strb_q[combine_idx] | alloc_i.mask;
    end
  end

  for (genvar i = 0; i < WB_ENTRIES; i++) begin : g_busy
    assign busy_o[i] = busy_q[i];
  end

  // ----------------------------------------------------------------------------
  // Data RAM and merge stage
  // ----------------------------------------------------------------------------

  // An allocation passes three stages. The old line of a combining entry is
  // read in the second and merged with the new bytes in the third, which
  // writes the line. Back-to-back combines into one entry take the previous
  // merge from merged_q because the RAM read missed that write.
  line_data_t ram_rdata;
  line_data_t stage_data_q;
  byte_mask_t stage_wmask_q;
  line_data_t fetch_data_q;
  byte_mask_t fetch_wmask_q;
  logic       merge_valid_q;
  wb_id_t     merge_row_q;
  line_data_t merge_data_q;
  byte_mask_t merge_wmask_q;
  line_data_t old_data;
  line_data_t merged;
  logic       merged_valid_q;
  wb_id_t     merged_row_q;
  line_data_t merged_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q  <= 1'b0;
      fetch_valid_q  <= 1'b0;
      merge_valid_q  <= 1'b0;
      merged_valid_q <= 1'b0;
    end else begin
      stage_valid_q  <= alloc_valid_i;
      fetch_valid_q  <= stage_valid_q;
      merge_valid_q  <= fetch_valid_q;
      merged_valid_q <= merge_valid_q;
    end
  end

  // The stage registers load in every cycle and count only with their valid,
  // which keeps the late alloc_valid_i off their enables
  always_ff @(posedge clk_i) begin
    stage_found_q <= combine_found;
    stage_row_q   <= combine_found ? combine_idx : free_idx;
    stage_data_q  <= alloc_i.data;
    stage_wmask_q <= (combine_found && !alloc_i.full) ? alloc_i.mask : '1;
    fetch_row_q   <= stage_row_q;
    fetch_data_q  <= stage_data_q;
    fetch_wmask_q <= stage_wmask_q;
    merge_row_q   <= fetch_row_q;
    merge_data_q  <= fetch_data_q;
    merge_wmask_q <= fetch_wmask_q;
    if (merge_valid_q) begin
      merged_row_q <= merge_row_q;
      merged_q     <= merged;
    end
  end

  assign old_data = (merged_valid_q && (merged_row_q == merge_row_q)) ? merged_q : ram_rdata;

  always_comb begin
    for (int unsigned b = 0; b < LINE_BYTES; b++) begin
      merged[b*8+:8] = merge_wmask_q[b] ? merge_data_q[b*8+:8] : old_data[b*8+:8];
    end
  end

  kd_ram_1r1w #(
    .WIDTH(LINE_W),
    .DEPTH(WB_ENTRIES)
  ) u_data (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .re_i   (read_valid_q),
    .raddr_i(read_row_q),
    .rdata_o(ram_rdata),
    .we_i   (merge_valid_q),
    .waddr_i(merge_row_q),
    .wdata_i(merged)
  );

  // ----------------------------------------------------------------------------
  // Forward response
  // ----------------------------------------------------------------------------

  typedef struct packed {
    logic     ok;
    logic     sys;
    logic     advance;
    mshr_id_t mshr;
  } fwd_info_t;

  logic      fwd_younger;
  logic      fwd_read_q;
  fwd_info_t fwd_read_info_q;
  logic      fwd_valid_q;
  fwd_info_t fwd_info_q;

  // A younger entry of the line, held behind this one or placed in this
  // cycle, has newer bytes, so the forward is refused.
  always_comb begin
    fwd_younger = alloc_valid_i && alloc_match[fwd_req_i.id];
    for (int unsigned i = 0; i < WB_ENTRIES; i++) begin
      fwd_younger |= held_q[i] && (held_by_q[i] == fwd_req_i.id);
    end
  end

  // The current clear of the forward cycle is applied after the registers,
  // off the path of the forward check
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_read_q      <= 1'b0;
      fwd_read_info_q <= '0;
      fwd_valid_q     <= 1'b0;
      fwd_info_q      <= '0;
    end else begin
      fwd_read_q  <= fwd_go;
      fwd_valid_q <= fwd_read_q;
      if (fwd_go) begin
        fwd_read_info_q.ok      <= fwd_fresh && !fwd_younger;
        fwd_read_info_q.sys     <= sys_q[fwd_req_i.id];
        fwd_read_info_q.advance <= epoch_adv_i;
        fwd_read_info_q.mshr    <= fwd_req_i.mshr;
      end
      if (fwd_read_q) begin
        fwd_info_q <= fwd_read_info_q;
      end
    end
  end

  assign fwd_rsp_valid_o = fwd_valid_q;
  assign fwd_rsp_ok_o    = fwd_info_q.ok && !(fwd_info_q.sys && fwd_info_q.advance);
  assign fwd_rsp_o.id    = fwd_info_q.mshr;
  assign fwd_rsp_o.data  = ram_rdata;
  assign fwd_rsp_o.err   = 1'b0;

  // ----------------------------------------------------------------------------
  // Write request queue
  // ----------------------------------------------------------------------------

  kd_wr_req_t wr_push_data;
  logic       wr_push_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_read_q     <= 1'b0;
      issue_read_row_q <= '0;
      issue_pending_q  <= 1'b0;
      issue_row_q      <= '0;
    end else begin
      issue_read_q     <= issue_go;
      issue_read_row_q <= issue_idx;
      issue_pending_q  <= issue_read_q;
      issue_row_q      <= issue_read_row_q;
    end
  end

  assign wr_push_data.id   = issue_row_q;
  assign wr_push_data.addr = addr_q[issue_row_q];
  assign wr_push_data.data = ram_rdata;
  assign wr_push_data.strb = strb_q[issue_row_q];

  // The queue head is picked by a one-hot read pointer held in flops, so the
  // wide wr_req_o leaves through one select after them
  typedef logic [WrDepth-1:0] wr_vec_t;

  kd_wr_req_t [WrDepth-1:0] wr_place_q;
  wr_vec_t                  wr_valid_q;
  wr_vec_t                  wr_write_sel_q;
  wr_vec_t                  wr_read_sel_q;
  logic                     wr_take;

  assign wr_push_ready  = ((wr_valid_q & wr_write_sel_q) == '0);
  assign wr_req_valid_o = (wr_valid_q != '0);
  assign wr_take        = wr_req_valid_o && wr_req_ready_i;

  always_comb begin
    wr_req_o = '0;
    wr_count = '0;
    for (int unsigned k = 0; k < WrDepth; k++) begin
      if (wr_read_sel_q[k]) begin
        wr_req_o = wr_req_o | wr_place_q[k];
      end
      wr_count = wr_count + WrCountWidth'(wr_valid_q[k]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q     <= '0;
      wr_write_sel_q <= wr_vec_t'(1);
      wr_read_sel_q  <= wr_vec_t'(1);
    end else begin
      if (issue_pending_q) begin
        wr_write_sel_q <= {wr_write_sel_q[WrDepth-2:0], wr_write_sel_q[WrDepth-1]};
      end
      if (wr_take) begin
        wr_read_sel_q <= {wr_read_sel_q[WrDepth-2:0], wr_read_sel_q[WrDepth-1]};
      end
      wr_valid_q <= (wr_valid_q & ~(wr_take ? wr_read_sel_q : '0))
          | (issue_pending_q ? wr_write_sel_q : '0);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < WrDepth; k++) begin
      if (issue_pending_q && wr_write_sel_q[k]) begin
        wr_place_q[k] <= wr_push_data;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Retirement and credits
  // ----------------------------------------------------------------------------

  assign done_valid_o = wr_rsp_valid_i;
  assign done_o       = wr_rsp_i;
  assign done_addr_o  = addr_q[wr_rsp_i.id];

  // Freed entries and combines can coincide, so owed credits are counted and
  // paid out one pulse per cycle. The count starts at WB_ENTRIES.
  credit_count_t credit_owed_q;
  credit_count_t credit_owed_d;

  assign alloc_credit_o = (credit_owed_q != '0);

  always_comb begin
    credit_owed_d = credit_owed_q + credit_count_t'(wr_rsp_valid_i) + credit_count_t'(combine);
    credit_owed_d = credit_owed_d - credit_count_t'(alloc_credit_o);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_owed_q <= CreditsAtReset;
    end else begin
      credit_owed_q <= credit_owed_d;
    end
  end

  // ----------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------

`ifndef SYNTHESIS
`ifndef FORMAL
  logic          two_on_axi;
  logic          held_orphan;
  logic          newer_of_line;
  credit_count_t busy_count;

  always_comb begin
    two_on_axi    = 1'b0;
    held_orphan   = 1'b0;
    newer_of_line = alloc_valid_i && (alloc_i.addr == fwd_req_i.addr);
    busy_count    = '0;
    for (int unsigned i = 0; i < WB_ENTRIES; i++) begin
      busy_count = busy_count + credit_count_t'(busy_q[i]);
      newer_of_line |= busy_q[i] && older_q[i][fwd_req_i.id] && (addr_q[i] == fwd_req_i.addr);
      for (int unsigned j = i + 1; j < WB_ENTRIES; j++) begin
        two_on_axi |= busy_q[i] && busy_q[j] && issued_q[i] && issued_q[j]
            && (addr_q[i] == addr_q[j]);
      end
      held_orphan |= busy_q[i] && held_q[i]
          && !(busy_q[held_by_q[i]] && issued_q[held_by_q[i]]
          && (addr_q[held_by_q[i]] == addr_q[i]));
    end
  end
`endif
`endif

  `KD_ASSERT(OneWritePerLine_A, !two_on_axi)
  `KD_ASSERT(HeldBehindIssued_A, !held_orphan)
  `KD_ASSERT(CombineUnique_A, $onehot0(combine_vec))
  `KD_ASSERT(AheadUnique_A, $onehot0(alloc_match & issued_q))
  `KD_ASSERT(AllocHasEntry_A, place |-> free_found)
  `KD_ASSERT(CreditsConserved_A, (credit_owed_q + busy_count) <= CreditsAtReset)
  `KD_ASSERT(RetireIssued_A, wr_rsp_valid_i |-> busy_q[wr_rsp_i.id] && issued_q[wr_rsp_i.id])
  `KD_ASSERT(IssueNotHeld_A, issue_go |-> !held_q[issue_idx] && !issued_q[issue_idx])
  `KD_ASSERT(OldestOneHot_A, $onehot0(oldest))
  `KD_ASSERT(LookupOneHot_A, $onehot0(lookup_pick))
  `KD_ASSERT(LookupYoungest_A, lookup_hit_o |-> lookup_pick != '0)
  `KD_ASSERT(WriteQueueRoom_A, issue_pending_q |-> wr_push_ready)
  `KD_ASSERT(WritePointers_A, $onehot(wr_read_sel_q) && $onehot(wr_write_sel_q))
  `KD_ASSERT(WriteHeadValid_A, wr_req_valid_o |-> (wr_valid_q & wr_read_sel_q) != '0)
  `KD_ASSERT(ReadNotBeingWritten_A,
             read_valid_q && !read_combine_q && merge_valid_q |-> read_row_q != merge_row_q)
  `KD_ASSERT(WriteHasStrobe_A, wr_req_valid_o |-> wr_req_o.strb != '0)
  `KD_ASSERT(WriteHeld_A, wr_req_valid_o && !wr_req_ready_i |=> wr_req_valid_o && $stable(wr_req_o))
  `KD_ASSERT(
      ForwardFresh_A,
      fwd_go && fwd_fresh |-> full_q[fwd_req_i.id] && busy_q[fwd_req_i.id] && (sys_q[fwd_req_i.id] ? current_q[fwd_req_i.id] : !fwd_req_i.sys))
  `KD_ASSERT(ForwardLine_A, fwd_go && fwd_fresh |-> addr_q[fwd_req_i.id] == fwd_req_i.addr)
  `KD_ASSERT(ForwardNewest_A, fwd_go && fwd_fresh && !fwd_younger |-> !newer_of_line)
  `KD_ASSERT(ForwardHeld_A, fwd_req_valid_i && !fwd_req_ready_o |=> fwd_req_valid_i && $stable
                            (fwd_req_i))

endmodule

// ============================================================================
// tb_kd_evict.sv
// Self-checking testbench of kd_evict behind kd_axi
// ============================================================================

module tb_kd_evict;
  import kd_pkg::*;
  import tb_axi_pkg::*;

  localparam int unsigned PoolLines = 64;
  localparam longint WatchdogCycles = 400000;
  localparam int unsigned HalfBytes = LINE_BYTES / 2;

  logic         clk_i;
  logic         rst_ni;

  // ----------------------------------------------------------------------------
  // Device under test and memory
  // ----------------------------------------------------------------------------

  logic         alloc_valid;
  kd_wb_alloc_t alloc;
  logic         alloc_credit;
  line_addr_t   lookup_addr;
  logic         lookup_hit;
  kd_wb_match_t lookup;
  line_addr_t   check_addr;
  logic         check_hit;
  logic         fwd_req_valid;
  logic         fwd_req_ready;
  kd_fwd_req_t  fwd_req;
  logic         fwd_rsp_valid;
  kd_fill_t     fwd_rsp;
  logic         fwd_rsp_ok;
  logic         epoch_adv;
  logic         wr_req_valid;
  logic         wr_req_ready;
  kd_wr_req_t   wr_req;
  logic         wr_rsp_valid;
  kd_wr_rsp_t   wr_rsp;
  logic         busy          [WB_ENTRIES];
  logic         done_valid;
  kd_wr_rsp_t   done;
  line_addr_t   done_addr;
  logic         fill_valid;
  kd_fill_t     fill;
  logic         rd_req_ready;
  logic         aw_valid;
  logic         aw_ready;
  kd_axi_aw_t   aw;
  logic         w_valid;
  logic         w_ready;
  kd_axi_w_t    w;
  logic         b_valid;
  logic         b_ready;
  kd_axi_b_t    b;
  logic         ar_valid;
  logic         ar_ready;
  kd_axi_ar_t   ar;
  logic         r_valid;
  logic         r_ready;
  kd_axi_r_t    r;
  logic         rd_err_valid;
  mshr_id_t     rd_err_id;

  kd_evict u_dut (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .alloc_valid_i  (alloc_valid),
    .alloc_i        (alloc),
    .alloc_credit_o (alloc_credit),
    .lookup_addr_i  (lookup_addr),
    .lookup_hit_o   (lookup_hit),
    .lookup_o       (lookup),
    .check_addr_i   (check_addr),
    .check_hit_o    (check_hit),
    .fwd_req_valid_i(fwd_req_valid),
    .fwd_req_ready_o(fwd_req_ready),
    .fwd_req_i      (fwd_req),
    .fwd_rsp_valid_o(fwd_rsp_valid),
    .fwd_rsp_o      (fwd_rsp),
    .fwd_rsp_ok_o   (fwd_rsp_ok),
    .epoch_adv_i    (epoch_adv),
    .wr_req_valid_o (wr_req_valid),
    .wr_req_ready_i (wr_req_ready),
    .wr_req_o       (wr_req),
    .wr_rsp_valid_i (wr_rsp_valid),
    .wr_rsp_i       (wr_rsp),
    .busy_o         (busy),
    .done_valid_o   (done_valid),
    .done_o         (done),
    .done_addr_o    (done_addr)
  );

  kd_axi u_axi (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .rd_req_valid_i  (1'b0),
    .rd_req_ready_o  (rd_req_ready),
    .rd_req_i        ('0),
    .fill_valid_o    (fill_valid),
    .fill_ready_i    (1'b1),
    .fill_o          (fill),
    .rd_err_valid_o  (rd_err_valid),
    .rd_err_id_o     (rd_err_id),
    .wr_req_valid_i  (wr_req_valid),
    .wr_req_ready_o  (wr_req_ready),
    .wr_req_i        (wr_req),
    .wr_rsp_valid_o  (wr_rsp_valid),
    .wr_rsp_o        (wr_rsp),
    .m_axi_aw_valid_o(aw_valid),
    .m_axi_aw_ready_i(aw_ready),
    .m_axi_aw_o      (aw),
    .m_axi_w_valid_o (w_valid),
    .m_axi_w_ready_i (w_ready),
    .m_axi_w_o       (w),
    .m_axi_b_valid_i (b_valid),
    .m_axi_b_ready_o (b_ready),
    .m_axi_b_i       (b),
    .m_axi_ar_valid_o(ar_valid),
    .m_axi_ar_ready_i(ar_ready),
    .m_axi_ar_o      (ar),
    .m_axi_r_valid_i (r_valid),
    .m_axi_r_ready_o (r_ready),
    .m_axi_r_i       (r)
  );

  tb_axi_mem u_mem (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .aw_valid_i(aw_valid),
    .aw_ready_o(aw_ready),
    .aw_i      (aw),
    .w_valid_i (w_valid),
    .w_ready_o (w_ready),
    .w_i       (w),
    .b_valid_o (b_valid),
    .b_ready_i (b_ready),
    .b_o       (b),
    .ar_valid_i(ar_valid),
    .ar_ready_o(ar_ready),
    .ar_i      (ar),
    .r_valid_o (r_valid),
    .r_ready_i (r_ready),
    .r_o       (r)
  );

  // ----------------------------------------------------------------------------
  // Clock, reset, knobs
  // ----------------------------------------------------------------------------

  int unsigned errors;
  int unsigned target_allocs;
  int unsigned alloc_pct;
  int unsigned fwd_pct;
  int unsigned fwd_older_pct;
  int unsigned epoch_pct;
  int unsigned repeat_pct;
  int unsigned pool_size;
  int unsigned seed;
  longint      cycle;

  line_addr_t  pool          [PoolLines];

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = !clk_i;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("allocs=%d", target_allocs)) target_allocs = 3000;
    if (!$value$plusargs("alloc_pct=%d", alloc_pct)) alloc_pct = 50;
    if (!$value$plusargs("fwd_pct=%d", fwd_pct)) fwd_pct = 30;
    if (!$value$plusargs("epoch_pct=%d", epoch_pct)) epoch_pct = 3;
    if (!$value$plusargs("repeat_pct=%d", repeat_pct)) repeat_pct = 30;
    if (!$value$plusargs("pool=%d", pool_size)) pool_size = 8;
    if (!$value$plusargs("fwd_older_pct=%d", fwd_older_pct)) fwd_older_pct = 0;
    if (pool_size > PoolLines) pool_size = PoolLines;
    void'($urandom(seed));
    errors = 0;
    for (int unsigned i = 0; i < PoolLines; i++) begin
      pool[i] = line_addr_t'({$urandom(), $urandom()});
    end
    // Start high so the reset has an edge whatever the random initial state
    rst_ni = 1'b1;
    #1 rst_ni = 1'b0;
    repeat (5) @(posedge clk_i);
    rst_ni <= 1'b1;
  end

  function automatic void fail(string message);
    errors++;
    $display("%t ERROR: %s", $time, message);
  endfunction

  function automatic logic chance(int unsigned pct);
    return ($urandom_range(99) < pct);
  endfunction

  function automatic line_addr_t pool_line();
    return pool[$urandom_range(pool_size-1)];
  endfunction

  // ----------------------------------------------------------------------------
  // Reference model
  // ----------------------------------------------------------------------------

  // One group per write that will reach memory, made of a new entry and every
  // write-back combined into it, kept in allocation order
  typedef struct {
    line_addr_t line;
    line_data_t data;
    byte_mask_t strb;
    logic       full;
    logic       sys;
    logic       current;
    logic       issued;
    int         id;
  } group_t;

  group_t     groups[          $];

  // Every byte's latest value, which is also what memory must hold at the end
  line_data_t latest[line_addr_t];

  function automatic line_data_t latest_line(line_addr_t line);
    return latest.exists(line) ? latest[line] : initial_line(line);
  endfunction

  function automatic int youngest(line_addr_t line);
    for (int i = groups.size() - 1; i >= 0; i--) begin
      if (groups[i].line == line) return i;
    end
    return -1;
  endfunction

  // Oldest group of a line with a known id, when a younger group follows it
  function automatic int older_known(line_addr_t line);
    int first;
    first = -1;
    foreach (groups[i]) begin
      if (groups[i].line != line) continue;
      if (first >= 0) return first;
      if (groups[i].id >= 0) first = i;
      else return -1;
    end
    return -1;
  endfunction

  function automatic int group_with_id(int id);
    foreach (groups[i]) begin
      if (groups[i].id == id) return i;
    end
    return -1;
  endfunction

  function automatic logic unknown_ids();
    foreach (groups[i]) begin
      if (groups[i].id < 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A forward needs every byte, and fresh data for the requester's scope
  function automatic logic fresh(group_t group, logic request_sys, logic advancing);
    if (!group.full) return 1'b0;
    if (group.sys) return group.current && !advancing;
    return !request_sys;
  endfunction

  // ----------------------------------------------------------------------------
  // Stimulus state and counters
  // ----------------------------------------------------------------------------

  int unsigned credits;
  int unsigned allocs_sent;
  int unsigned combines;
  int unsigned back_to_back;
  int unsigned holds;
  int unsigned retired;
  int unsigned retired_err;
  int unsigned fwd_ok;
  int unsigned fwd_refused;
  int unsigned fwd_stale;
  int unsigned fwd_scope;
  int unsigned fwd_partial;
  int unsigned fwd_moved;
  int unsigned fwd_younger;
  int unsigned fwd_unknown;
  int unsigned max_busy;

  logic        fwd_expect_q;
  logic        fwd_expect_ok_q;
  line_data_t  fwd_expect_data_q;
  mshr_id_t    fwd_expect_mshr_q;
  logic        fwd_expect_known_q;
  logic        fwd_due_q;
  logic        fwd_due_ok_q;
  line_data_t  fwd_due_data_q;
  mshr_id_t    fwd_due_mshr_q;
  logic        fwd_due_known_q;
  logic        plan_fwd_q;
  line_addr_t  plan_line_q;
  logic        last_combine_q;
  line_addr_t  last_line_q;
  line_addr_t  stim_line_q;

  always @(posedge clk_i) begin
    if (!rst_ni) cycle <= 0;
    else cycle <= cycle + 1;
  end

  // ----------------------------------------------------------------------------
  // Checks and model update, once per cycle
  // ----------------------------------------------------------------------------

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      alloc_valid   <= 1'b0;
      alloc         <= '0;
      lookup_addr   <= '0;
      check_addr    <= '0;
      fwd_req_valid <= 1'b0;
      fwd_req       <= '0;
      epoch_adv     <= 1'b0;
      credits        = 0;
      allocs_sent    = 0;
      combines       = 0;
      back_to_back   = 0;
      holds          = 0;
      retired        = 0;
      retired_err    = 0;
      fwd_ok         = 0;
      fwd_refused    = 0;
      fwd_stale      = 0;
      fwd_scope      = 0;
      fwd_partial    = 0;
      fwd_moved      = 0;
      fwd_younger    = 0;
      fwd_unknown    = 0;
      max_busy       = 0;
      fwd_expect_q   = 1'b0;
      fwd_due_q      = 1'b0;
      plan_fwd_q     = 1'b0;
      last_combine_q = 1'b0;
    end else begin
      automatic int          young;
      automatic int unsigned busy_count;

      // Forward response, two cycles after acceptance
      if (fwd_rsp_valid != fwd_due_q) begin
        fail($sformatf("forward response valid %0b, expected %0b", fwd_rsp_valid, fwd_due_q));
      end else if (fwd_due_q && fwd_due_known_q) begin
        if (fwd_rsp.id != fwd_due_mshr_q) fail("forward response for the wrong MSHR");
        if (fwd_rsp.err) fail("forward response with err");
        if (fwd_rsp_ok != fwd_due_ok_q) begin
          fail($sformatf("forward ok %0b, expected %0b", fwd_rsp_ok, fwd_due_ok_q));
        end else if (fwd_rsp_ok && fwd_rsp.data != fwd_due_data_q) begin
          fail("forwarded data wrong");
        end
      end
      fwd_due_q       <= fwd_expect_q;
      fwd_due_ok_q    <= fwd_expect_ok_q;
      fwd_due_data_q  <= fwd_expect_data_q;
      fwd_due_mshr_q  <= fwd_expect_mshr_q;
      fwd_due_known_q <= fwd_expect_known_q;

      // Youngest entry of the looked-up line
      young = youngest(lookup_addr);
      if (lookup_hit != (young >= 0)) begin
        fail($sformatf(
             "lookup hit %0b for line %h, expected %0b", lookup_hit, lookup_addr, young >= 0));
      end else if (young >= 0) begin
        if (lookup.full != groups[young].full || lookup.sys != groups[young].sys
            || lookup.current != groups[young].current)
          fail($sformatf(
               "lookup state %0b%0b%0b for line %h, expected %0b%0b%0b",
               lookup.full,
               lookup.sys,
               lookup.current,
               lookup_addr,
               groups[young].full,
               groups[young].sys,
               groups[young].current
               ));
        if (groups[young].issued && !lookup.issued) fail("lookup shows an issued entry as waiting");
        if (groups[young].id < 0) begin
          if (group_with_id(int'(lookup.id)) >= 0)
            fail($sformatf("lookup id %0d already taken", lookup.id));
          groups[young].id = int'(lookup.id);
        end else if (groups[young].id != int'(lookup.id)) begin
          fail($sformatf("lookup id %0d, entry known as %0d", lookup.id, groups[young].id));
        end
      end

      if (check_hit != (youngest(check_addr) >= 0))
        fail($sformatf("check hit %0b for line %h", check_hit, check_addr));

      busy_count = 0;
      foreach (busy[i]) busy_count += busy[i];
      if (busy_count != groups.size())
        fail($sformatf("%0d busy entries, model has %0d", busy_count, groups.size()));
      if (busy_count > max_busy) max_busy = busy_count;

      // Expected forward result, from the state before this cycle's updates
      fwd_expect_q <= fwd_req_valid && fwd_req_ready;
      if (fwd_req_valid && fwd_req_ready) begin
        automatic int target;
        target = group_with_id(int'(fwd_req.id));
        fwd_expect_mshr_q  <= fwd_req.mshr;
        fwd_expect_known_q <= 1'b1;
        if (target >= 0) begin
          automatic logic ok;
          automatic logic younger;
          // A younger write-back of the line, queued or arriving now, has
          // newer bytes than the target
          younger = (youngest(fwd_req.addr) != target) ||
              (alloc_valid && alloc.addr == fwd_req.addr);
          ok = (groups[target].line == fwd_req.addr) && !younger &&
              fresh(groups[target], fwd_req.sys, epoch_adv);
          fwd_expect_ok_q   <= ok;
          fwd_expect_data_q <= groups[target].data;
          if (ok) fwd_ok++;
          else if (groups[target].line != fwd_req.addr) fwd_moved++;
          else if (younger) fwd_younger++;
          else if (!groups[target].full) fwd_partial++;
          else if (groups[target].sys) fwd_stale++;
          else fwd_scope++;
        end else if (!unknown_ids()) begin
          fwd_expect_ok_q <= 1'b0;
          fwd_refused++;
        end else begin
          fwd_expect_known_q <= 1'b0;
          fwd_unknown++;
        end
        fwd_req_valid <= 1'b0;
      end

      // A write carries the line's oldest group, once every older one retired
      if (wr_req_valid && wr_req_ready) begin
        automatic int first;
        first = -1;
        foreach (groups[i]) begin
          if (groups[i].line == wr_req.addr && first < 0) first = i;
        end
        if (first < 0) begin
          fail($sformatf("write of line %h with no write-back", wr_req.addr));
        end else if (groups[first].issued) begin
          fail($sformatf("second write of line %h before the first retired", wr_req.addr));
        end else begin
          if (wr_req.strb != groups[first].strb)
            fail($sformatf(
                 "line %h strobes %h, expected %h", wr_req.addr, wr_req.strb, groups[first].strb));
          for (int unsigned byte_index = 0; byte_index < LINE_BYTES; byte_index++) begin
            if (groups[first].strb[byte_index] && wr_req.data[byte_index*8+:8] != groups[first].data[byte_index*8+:8])
              fail($sformatf("line %h byte %0d wrong", wr_req.addr, byte_index));
          end
          if (groups[first].id >= 0 && groups[first].id != int'(wr_req.id))
            fail($sformatf("write id %0d, entry known as %0d", wr_req.id, groups[first].id));
          else if (groups[first].id < 0 && group_with_id(int'(wr_req.id)) >= 0)
            fail($sformatf("write id %0d already taken", wr_req.id));
          groups[first].issued = 1'b1;
          groups[first].id     = int'(wr_req.id);
        end
      end

      // Retirement, in step with the memory's B responses
      if (done_valid) begin
        automatic int target;
        target = group_with_id(int'(done.id));
        if (u_mem.resp_log.size() == 0) begin
          fail("retirement with no B response");
        end else begin
          automatic resp_rec_t rec;
          rec = u_mem.resp_log.pop_front();
          if (rec.id != int'(done.id) || rec.err != done.err)
            fail($sformatf("done %0d/%0b, B was %0d/%0b", done.id, done.err, rec.id, rec.err));
        end
        if (target < 0 || !groups[target].issued) begin
          fail($sformatf("retirement of id %0d that was never issued", done.id));
        end else begin
          if (done_addr != groups[target].line)
            fail($sformatf("done address %h, expected %h", done_addr, groups[target].line));
          groups.delete(target);
        end
        retired++;
        if (done.err) retired_err++;
      end
      while (u_mem.write_log.size() != 0) void'(u_mem.write_log.pop_front());

      // Epoch advance, then this cycle's write-back
      if (epoch_adv) begin
        foreach (groups[i]) groups[i].current = 1'b0;
      end

      if (alloc_valid) begin
        young              = youngest(alloc.addr);
        latest[alloc.addr] = merge_bytes(latest_line(alloc.addr), alloc.mask, alloc.data);
        if (credits == 0) fail("write-back without a credit");
        else credits--;
        allocs_sent++;
        if (lookup_addr != alloc.addr) fail("testbench lost the lookup of a write-back");

        // The design decides whether the youngest entry was still waiting
        if (lookup_hit && !lookup.issued) begin
          if (young < 0 || groups[young].issued) begin
            fail($sformatf("combined into line %h with no waiting entry", alloc.addr));
          end else begin
            groups[young].strb |= alloc.mask;
            if (alloc.full) begin
              groups[young].data    = alloc.data;
              groups[young].full    = 1'b1;
              groups[young].sys     = alloc.sys;
              groups[young].current = !epoch_adv;
            end else begin
              groups[young].data = merge_bytes(groups[young].data, alloc.mask, alloc.data);
            end
          end
          combines++;
          if (last_combine_q && last_line_q == alloc.addr) back_to_back++;
          last_combine_q = 1'b1;
        end else begin
          automatic group_t group;
          group.line    = alloc.addr;
          group.data    = alloc.data;
          group.strb    = alloc.mask;
          group.full    = alloc.full;
          group.sys     = alloc.sys;
          group.current = !epoch_adv;
          group.issued  = 1'b0;
          group.id      = -1;
          if (young >= 0) holds++;
          groups.push_back(group);
          last_combine_q = 1'b0;
        end
        last_line_q = alloc.addr;
      end else begin
        last_combine_q = 1'b0;
      end

      if (alloc_credit) credits++;
      if (credits + groups.size() > WB_ENTRIES)
        fail($sformatf("%0d credits with %0d entries busy", credits, groups.size()));

      // ------------------------------------------------------------------------
      // Next cycle's stimulus
      // ------------------------------------------------------------------------

      // Forward, using the id that the lookup just returned
      if (plan_fwd_q && !(fwd_req_valid && !fwd_req_ready)) begin
        fwd_req_valid <= 1'b1;
        fwd_req.mshr  <= mshr_id_t'($urandom_range(L2_MSHRS - 1));
        fwd_req.sys   <= chance(50);
        if (older_known(plan_line_q) >= 0 && chance(fwd_older_pct)) begin
          fwd_req.id <= wb_id_t'(groups[older_known(plan_line_q)].id);
        end else begin
          fwd_req.id <= lookup_hit ? lookup.id : wb_id_t'($urandom_range(WB_ENTRIES - 1));
        end
        fwd_req.addr <= chance(90) ? plan_line_q : pool_line();
      end
      plan_fwd_q  <= 1'b0;

      epoch_adv   <= chance(epoch_pct);
      check_addr  <= pool_line();
      alloc_valid <= 1'b0;
      lookup_addr <= pool_line();

      if (allocs_sent < target_allocs && credits > 0 && chance(alloc_pct)) begin
        automatic line_addr_t line;
        automatic byte_mask_t mask;
        automatic line_data_t data;
        automatic logic       full;
        line = chance(repeat_pct) ? stim_line_q : pool_line();
        case ($urandom_range(
            4
        ))
          0:       mask = '1;
          1:       mask = byte_mask_t'({$urandom(), $urandom()}) & byte_mask_t'({HalfBytes{1'b1}});
          2:       mask = byte_mask_t'({$urandom(), $urandom()}) & ~byte_mask_t'({HalfBytes{1'b1}});
          3:       mask = byte_mask_t'({$urandom(), $urandom()});
          default: mask = byte_mask_t'(1) << $urandom_range(LINE_BYTES - 1);
        endcase
        if (mask == '0) mask = byte_mask_t'(1) << $urandom_range(LINE_BYTES - 1);
        for (int unsigned word = 0; word < LINE_W / 32; word++) data[word*32+:32] = $urandom();

        // A full line carries the current value of its clean bytes
        full = chance(40);
        if (full) data = merge_bytes(latest_line(line), mask, data);

        alloc_valid <= 1'b1;
        alloc.addr  <= line;
        alloc.data  <= data;
        alloc.mask  <= mask;
        alloc.full  <= full;
        alloc.sys   <= chance(50);
        lookup_addr <= line;
        stim_line_q = line;
      end else if (!fwd_req_valid && chance(fwd_pct)) begin
        automatic line_addr_t line;
        line = pool_line();
        plan_fwd_q  <= 1'b1;
        plan_line_q <= line;
        lookup_addr <= line;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // End of test
  // ----------------------------------------------------------------------------

  initial begin
    wait (rst_ni);
    while (!(allocs_sent == target_allocs && groups.size() == 0 && credits == WB_ENTRIES
             && u_mem.idle())) begin
      @(posedge clk_i);
      if (cycle > WatchdogCycles) begin
        fail($sformatf(
             "watchdog: %0d/%0d write-backs, %0d entries busy, %0d credits",
             allocs_sent,
             target_allocs,
             groups.size(),
             credits
             ));
        break;
      end
    end
    repeat (40) @(posedge clk_i);

    foreach (pool[i]) begin
      if (u_mem.read_line(pool[i]) != latest_line(pool[i]))
        fail($sformatf("memory line %h differs from model", pool[i]));
    end
    if (credits != WB_ENTRIES)
      fail($sformatf("%0d credits at the end, expected %0d", credits, WB_ENTRIES));
    if (u_mem.resp_log.size() != 0) fail("B responses never retired");

    // The run must have reached the cases it exists for
    if (combines == 0 || back_to_back == 0) fail("no combining, or none back to back");
    if (holds == 0) fail("no write-back held behind an issued one");
    if (fwd_ok == 0 || fwd_stale == 0 || fwd_scope == 0 || fwd_partial == 0 || fwd_moved == 0)
      fail("forward outcomes not all seen");
    if (retired_err == 0) fail("no write error retired");
    if (fwd_older_pct > 0 && fwd_younger == 0) fail("no forward from behind a younger entry");
    if (2 * pool_size >= WB_ENTRIES && max_busy < WB_ENTRIES) fail("the buffer never filled");
    errors += u_mem.errors;

    $display("write-backs %0d: combined %0d (%0d back to back), held %0d, retired %0d (%0d err)",
             allocs_sent, combines, back_to_back, holds, retired, retired_err);
    $display(
        "forwards: ok %0d, stale %0d, scope %0d, partial %0d, other line %0d, younger %0d, no entry %0d, unknown %0d",
        fwd_ok, fwd_stale, fwd_scope, fwd_partial, fwd_moved, fwd_younger, fwd_refused,
        fwd_unknown);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule

// ============================================================================
// tb_l2slice_bringup.sv
// Directed bring-up bench for one L2 slice
// ============================================================================

module tb_l2slice_bringup;

  import kd_pkg::*;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------

  localparam int unsigned WatchdogCycles = 400_000;
  localparam slice_id_t SliceId = slice_id_t'(SLICES - 1);

  string          test_name;
  int unsigned    seed;
  int unsigned    rsp_ready_pct;
  int unsigned    ar_ready_pct;
  int unsigned    aw_ready_pct;
  int unsigned    w_ready_pct;
  int unsigned    read_lat_min;
  int unsigned    read_lat_max;
  int unsigned    write_lat_min;
  int unsigned    write_lat_max;
  int unsigned    op_count;
  int unsigned    random_sets;
  int unsigned    random_extra;
  int unsigned    acquire_pct;
  int unsigned    need_passes;
  int unsigned    need_floor_parks;
  int unsigned    need_victim_parks;
  int unsigned    need_clears;
  int unsigned    wait_limit;
  int             sweep_first;
  int             sweep_last;
  int unsigned    lead_last;
  int unsigned    bresp_err_pct;
  int unsigned    release_pct;
  int unsigned    command_pct;
  int unsigned    max_release;
  int unsigned    stall_cycles;
  int unsigned    step_cycles;

  // --------------------------------------------------------------------------
  // Design under test
  // --------------------------------------------------------------------------

  logic           clk;
  logic           rst_n;
  logic           req_valid;
  kd_xreq_t       req;
  logic           req_credit;
  logic           rsp_valid;
  logic           rsp_ready;
  kd_xrsp_t       rsp;
  logic           aw_valid;
  logic           aw_ready;
  kd_axi_aw_t     aw;
  logic           w_valid;
  logic           w_ready;
  kd_axi_w_t      w;
  logic           b_valid;
  logic           b_ready;
  kd_axi_b_t      b;
  logic           ar_valid;
  logic           ar_ready;
  kd_axi_ar_t     ar;
  logic           r_valid;
  logic           r_ready;
  kd_axi_r_t      r;
  logic           far_req_valid;
  kd_far_req_t    far_req;
  logic           far_rsp_ready;
  logic           init_done;
  logic           flush_req;
  logic           inval_req;
  journal_count_t journal_limit;
  journal_count_t journal_watermark;
  logic           walk_busy;
  logic           stat_hit;
  logic           stat_miss;
  logic           stat_wb;
  logic           stat_advance;
  logic           err_valid;
  kd_err_e        err_kind;
  paddr_t         err_addr;

  kd_l2slice dut (
    .clk_i              (clk),
    .rst_ni             (rst_n),
    .slice_id_i         (SliceId),
    .req_valid_i        (req_valid),
    .req_i              (req),
    .req_credit_o       (req_credit),
    .rsp_valid_o        (rsp_valid),
    .rsp_ready_i        (rsp_ready),
    .rsp_o              (rsp),
    .m_axi_aw_valid_o   (aw_valid),
    .m_axi_aw_ready_i   (aw_ready),
    .m_axi_aw_o         (aw),
    .m_axi_w_valid_o    (w_valid),
    .m_axi_w_ready_i    (w_ready),
    .m_axi_w_o          (w),
    .m_axi_b_valid_i    (b_valid),
    .m_axi_b_ready_o    (b_ready),
    .m_axi_b_i          (b),
    .m_axi_ar_valid_o   (ar_valid),
    .m_axi_ar_ready_i   (ar_ready),
    .m_axi_ar_o         (ar),
    .m_axi_r_valid_i    (r_valid),
    .m_axi_r_ready_o    (r_ready),
    .m_axi_r_i          (r),
    .far_req_valid_o    (far_req_valid),
    .far_req_ready_i    (1'b1),
    .far_req_o          (far_req),
    .far_rsp_valid_i    (1'b0),
    .far_rsp_ready_o    (far_rsp_ready),
    .far_rsp_i          ('0),
    .init_done_o        (init_done),
    .journal_limit_i    (journal_limit),
    .journal_watermark_i(journal_watermark),
    .flush_req_i        (flush_req),
    .inval_req_i        (inval_req),
    .walk_busy_o        (walk_busy),
    .stat_hit_o         (stat_hit),
    .stat_miss_o        (stat_miss),
    .stat_wb_o          (stat_wb),
    .stat_advance_o     (stat_advance),
    .err_valid_o        (err_valid),
    .err_kind_o         (err_kind),
    .err_addr_o         (err_addr)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // --------------------------------------------------------------------------
  // Reference state
  // --------------------------------------------------------------------------

  // golden holds what a load must return, memory what the AXI side holds.
  // Writes reach memory when their B response is sent, and a read returns
  // memory as it was when its AR was accepted.
  line_data_t golden     [line_addr_t];
  byte_mask_t stored_ever[line_addr_t];
  line_data_t memory     [line_addr_t];
  line_data_t store_data [line_addr_t] [$];
  byte_mask_t store_mask [line_addr_t] [$];
  line_addr_t touched    [          $];

  // A load may also return alt while a host write of its line is not yet
  // covered by an acquire
  typedef struct {
    kd_xrsp_kind_e kind;
    logic          err;
    logic          check_data;
    line_data_t    data;
    logic          alt_ok;
    line_data_t    alt;
    line_addr_t    line;
    logic          acquire;
    int unsigned   host_seen;
    logic          is_release;
  } expect_t;

  // Stores per line in order, with their scope, and how often each byte was
  // stored and written to memory
  typedef int unsigned lane_count_t[LINE_BYTES];

  logic        store_sys        [line_addr_t] [          $];
  lane_count_t stores_seen      [line_addr_t];
  lane_count_t writes_seen      [line_addr_t];
  byte_mask_t  sys_bytes        [line_addr_t];
  int unsigned release_seen     [  src_tag_t] [line_addr_t];
  logic        release_open     [      CORES];
  logic        error_since      [      CORES];
  int unsigned releases_done;
  longint      release_entered  [  src_tag_t];
  longint      last_release;
  longint      longest_release;
  int unsigned releases_err;
  int unsigned bresp_errors;
  int unsigned walk_writes;
  int unsigned walks;
  logic        lost_lines       [line_addr_t];

  expect_t     expected         [  src_tag_t];
  logic        bad_lines        [line_addr_t];
  int unsigned read_errors;
  int unsigned request_errors;
  int unsigned counted;
  logic        refused_lines    [line_addr_t];
  line_addr_t  err_line;
  logic        running;
  int unsigned errors;
  longint      cycle;
  int unsigned next_tag;
  int unsigned credits_returned;
  int unsigned credits_used;
  int unsigned sent;
  int unsigned received;
  int unsigned hits;
  int unsigned misses;
  int unsigned write_backs;
  int unsigned replays;
  int unsigned reads_issued;
  int unsigned forwards;
  int unsigned joins;
  int unsigned reissues;
  int unsigned target_wait;
  int unsigned longest_stall;
  logic        rsp_hold;
  int unsigned conflicts;
  int unsigned refetches;

  // Host writes and acquires
  line_data_t  host_before      [line_addr_t];
  int unsigned host_number      [line_addr_t];
  int unsigned host_writes;
  int unsigned acquires_done;
  logic        acquire_open     [      CORES];

  function automatic line_data_t initial_line(line_addr_t line);
    line_data_t value;
    for (int unsigned word = 0; word < LINE_W / 32; word++) begin
      value[word*32+:32] = 32'(line) * 32'h9e37_79b1 + word * 32'h85eb_ca77 + 32'h1234_5678;
    end
    return value;
  endfunction

  function automatic line_data_t memory_line(line_addr_t line);
    return memory.exists(line) ? memory[line] : initial_line(line);
  endfunction

  function automatic line_data_t golden_line(line_addr_t line);
    return golden.exists(line) ? golden[line] : initial_line(line);
  endfunction

  function automatic line_data_t merge_bytes(line_data_t base, line_data_t over, byte_mask_t sel);
    line_data_t merged;
    for (int unsigned lane = 0; lane < LINE_BYTES; lane++) begin
      merged[lane*8+:8] = sel[lane] ? over[lane*8+:8] : base[lane*8+:8];
    end
    return merged;
  endfunction

  function automatic line_addr_t line_in_set(int unsigned set, int unsigned tag);
    return line_of(SliceId, l2_set_t'(set), l2_tag_t'(tag));
  endfunction

  function automatic void fail(string message);
    errors++;
    $display("[%0d] MISMATCH: %s", cycle, message);
  endfunction

  // --------------------------------------------------------------------------
  // Request driver
  // --------------------------------------------------------------------------

  kd_xreq_t pending[$];

  // One request per cycle while a credit is held
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && req_credit) begin
      credits_returned <= credits_returned + 1;
    end
    if (rst_n && pending.size() != 0 && credits_returned != credits_used) begin
      kd_xreq_t next;
      next = pending.pop_front();
      if (next.op == XOP_SYS_REL) release_entered[next.tag] = cycle + 1;
      credits_used++;
      req_valid <= 1'b1;
      req       <= next;
      sent++;
    end else begin
      req_valid <= 1'b0;
    end
  end

  // Word of an atomic at its byte lanes, in the low bits
  function automatic logic [63:0] lanes_word(line_data_t value, byte_mask_t be);
    logic        [63:0] word;
    int unsigned        count;
    word  = '0;
    count = 0;
    for (int unsigned lane = 0; lane < LINE_BYTES; lane++) begin
      if (be[lane]) begin
        word[count*8+:8] = value[lane*8+:8];
        count++;
      end
    end
    return word;
  endfunction

  function automatic line_data_t word_lanes(line_data_t value, byte_mask_t be, logic [63:0] word);
    line_data_t  placed;
    int unsigned count;
    placed = value;
    count  = 0;
    for (int unsigned lane = 0; lane < LINE_BYTES; lane++) begin
      if (be[lane]) begin
        placed[lane*8+:8] = word[count*8+:8];
        count++;
      end
    end
    return placed;
  endfunction

  // New word of an atomic, from the operation table of the Interface
  // Specification, section 5.5
  function automatic logic [63:0] atomic_word(kd_amo_e amo, kd_amo_size_e size, logic [63:0] old,
                                              logic [63:0] operand, logic [63:0] compare);
    logic [63:0] keep;
    logic [63:0] sum;
    logic        less;
    logic        less_signed;
    keep = (size == AMO_SIZE_64) ? '1 : 64'hffff_ffff;
    sum  = (old + operand) & keep;
    less = (old & keep) < (operand & keep);
    if (size == AMO_SIZE_64) less_signed = $signed(old) < $signed(operand);
    else less_signed = $signed(old[31:0]) < $signed(operand[31:0]);
    unique case (amo)
      AMO_ADD:  return sum;
      AMO_AND:  return old & operand & keep;
      AMO_OR:   return (old | operand) & keep;
      AMO_XOR:  return (old ^ operand) & keep;
      AMO_SMIN: return (less_signed ? old : operand) & keep;
      AMO_SMAX: return (less_signed ? operand : old) & keep;
      AMO_UMIN: return (less ? old : operand) & keep;
      AMO_UMAX: return (less ? operand : old) & keep;
      AMO_XCHG: return operand & keep;
      AMO_CAS:  return (((old ^ compare) & keep) == '0) ? operand & keep : old & keep;
      default:  return old & keep;
    endcase
  endfunction

  task automatic send(kd_xop_e op, kd_scope_e scope, line_addr_t line, byte_mask_t be,
                      line_data_t data, kd_amo_e amo = AMO_ADD, kd_amo_size_e size = AMO_SIZE_32,
                      amo_data_t compare = '0, int source = -1);
    kd_xreq_t request;
    expect_t  entry;
    src_tag_t tag;
    while (pending.size() > 1) begin
      @(posedge clk);
    end

    // The source follows the tag, so tags are skipped up to the wanted core
    if (source >= 0) begin
      while ((next_tag + 1) % CORES != source) next_tag++;
    end
    tag = src_tag_t'(next_tag);
    next_tag++;
    request          = '0;
    request.op       = op;
    request.scope    = scope;
    request.src      = core_id_t'(next_tag % CORES);
    request.tag      = tag;
    request.addr     = line;
    request.be       = be;
    request.data     = data;
    request.amo      = amo;
    request.size     = size;
    request.compare  = compare;
    entry.err        = 1'b0;
    entry.check_data = 1'b1;
    entry.data       = '0;
    entry.alt_ok     = 1'b0;
    entry.alt        = '0;
    entry.line       = line;
    entry.acquire    = 1'b0;
    entry.host_seen  = host_writes;
    entry.is_release = 1'b0;
    unique case (op)
      XOP_READ: begin
        entry.kind = XRSP_DATA;
        entry.data = golden_line(line);
        if (host_before.exists(line) && (scope != SCOPE_SYS || host_number.exists(line))) begin
          entry.alt_ok = 1'b1;
          entry.alt    = host_before[line];
        end
        if (bad_lines.exists(line)) begin
          entry.err        = 1'b1;
          entry.check_data = 1'b0;
        end
      end
      XOP_WRITE: begin
        entry.kind = XRSP_ACK;
        if (be != '0) begin
          golden[line]      = merge_bytes(golden_line(line), data, be);
          stored_ever[line] = (stored_ever.exists(line) ? stored_ever[line] : '0) | be;
          store_data[line].push_back(data);
          store_mask[line].push_back(be);
          store_sys[line].push_back(scope == SCOPE_SYS);
          if (!stores_seen.exists(line)) begin
            stores_seen[line] = '{default: 0};
            writes_seen[line] = '{default: 0};
          end
          for (int unsigned lane = 0; lane < LINE_BYTES; lane++) begin
            stores_seen[line][lane] += 32'(be[lane]);
          end
          if (scope == SCOPE_SYS) begin
            sys_bytes[line] = (sys_bytes.exists(line) ? sys_bytes[line] : '0) | be;
          end
          if (host_before.exists(line)) begin
            host_before[line] = merge_bytes(host_before[line], data, be);
          end
        end
      end
      XOP_SYS_ACQ: begin
        entry.kind                = XRSP_FENCE;
        entry.acquire             = 1'b1;
        acquire_open[request.src] = 1'b1;
      end
      XOP_ATOMIC: begin
        entry.kind = XRSP_DATA;
        if (amo_op_ok(amo) && amo_be_ok(be, size)) begin
          // One line's requests are performed in ingress order, so the
          // atomic sees the line as sent so far
          logic [63:0] old;
          logic [63:0] result;
          old               = lanes_word(golden_line(line), be);
          result            = atomic_word(amo, size, old, lanes_word(data, be), compare);
          entry.data        = word_lanes('0, be, old);
          golden[line]      = word_lanes(golden_line(line), be, result);
          stored_ever[line] = (stored_ever.exists(line) ? stored_ever[line] : '0) | be;
          store_data[line].push_back(golden[line]);
          store_mask[line].push_back(be);
          store_sys[line].push_back(scope == SCOPE_SYS);
          if (!stores_seen.exists(line)) begin
            stores_seen[line] = '{default: 0};
            writes_seen[line] = '{default: 0};
          end
          for (int unsigned lane = 0; lane < LINE_BYTES; lane++) begin
            stores_seen[line][lane] += 32'(be[lane]);
          end
        end else begin
          entry.err        = 1'b1;
          entry.check_data = 1'b0;
        end
      end
      XOP_SYS_REL: begin
        entry.kind                = XRSP_FENCE;
        entry.is_release          = 1'b1;
        release_open[request.src] = 1'b1;
        foreach (sys_bytes[sys_line]) begin
          release_seen[tag][sys_line] = store_data[sys_line].size();
        end
      end
      default: begin
        entry.kind = XRSP_FENCE;
        entry.err  = 1'b1;
      end
    endcase
    expected[tag] = entry;
    if (entry.err && op == XOP_ATOMIC) begin
      refused_lines[line] = 1'b1;
    end else if (!(op inside {XOP_SYS_ACQ, XOP_SYS_REL})) begin
      counted++;
    end
    if (verbose) $display("[%0d] send tag %0d", cycle, tag);
    touched.push_back(line);
    pending.push_back(request);
    @(posedge clk);
  endtask

  task automatic load(line_addr_t line, kd_scope_e scope = SCOPE_WG, int source = -1);
    send(XOP_READ, scope, line, '0, '0, AMO_ADD, AMO_SIZE_32, '0, source);
  endtask

  task automatic store(line_addr_t line, byte_mask_t be, kd_scope_e scope = SCOPE_WG,
                       int source = -1);
    line_data_t data;
    for (int unsigned word = 0; word < LINE_W / 32; word++) begin
      data[word*32+:32] = $urandom();
    end
    send(XOP_WRITE, scope, line, be, data, AMO_ADD, AMO_SIZE_32, '0, source);
  endtask

  // A core has one acquire at a slice at a time, as kd_scope sends them. The
  // source follows the tag, so tags are skipped up to a free core.
  task automatic acquire();
    int found;
    found = -1;
    while (found < 0) begin
      for (int unsigned skip = 0; skip < CORES && found < 0; skip++) begin
        if (!acquire_open[(next_tag+skip+1)%CORES]) found = int'(skip);
      end
      if (found < 0) @(posedge clk);
    end
    next_tag += found;
    send(XOP_SYS_ACQ, SCOPE_SYS, line_addr_t'(SliceId), '0, '0);
  endtask

  // The host changes memory behind the slice. Only bytes that no store has
  // written may change, and no load of the line may be waiting unless its
  // read has already taken memory.
  function automatic void host_write(line_addr_t line, byte_mask_t be, line_data_t data,
                                     logic reads_taken = 1'b0);
    if (stored_ever.exists(line) && (stored_ever[line] & be) != '0) begin
      fail($sformatf("host write of line %h overlaps stored bytes", line));
    end
    foreach (expected[tag]) begin
      if (expected[tag].line == line && expected[tag].kind == XRSP_DATA && !reads_taken) begin
        fail($sformatf("host write of line %h with tag %0d waiting", line, tag));
      end
    end
    if (!host_before.exists(line)) begin
      host_before[line] = golden_line(line);
    end
    host_writes++;
    host_number[line] = host_writes;
    memory[line]      = merge_bytes(memory_line(line), data, be);
    golden[line]      = merge_bytes(golden_line(line), data, be);
  endfunction

  function automatic line_data_t random_line();
    line_data_t data;
    for (int unsigned word = 0; word < LINE_W / 32; word++) begin
      data[word*32+:32] = $urandom();
    end
    return data;
  endfunction

  function automatic byte_mask_t random_be();
    byte_mask_t  be;
    int unsigned choice;
    choice = $urandom_range(3);
    unique case (choice)
      0:       be = '1;
      1:       be = byte_mask_t'(64'hff) << (8 * $urandom_range(7));
      2:       be = {$urandom(), $urandom()};
      default: be = byte_mask_t'(64'hf) << (4 * $urandom_range(15));
    endcase
    return be;
  endfunction

  function automatic logic settled();
    return expected.size() == 0 && pending.size() == 0 && !aw_valid && !w_valid && !ar_valid;
  endfunction

  task automatic wait_responses();
    while (expected.size() != 0 || pending.size() != 0) begin
      @(posedge clk);
    end
  endtask

  task automatic wait_idle();
    int unsigned quiet;
    quiet = 0;
    while (quiet < 50) begin
      @(posedge clk);
      quiet = (settled() ? quiet + 1 : 0);
    end
  endtask

  // Every line touched is loaded once more at the end, through the slice
  task automatic sweep();
    line_addr_t unique_lines[line_addr_t];
    foreach (touched[index]) begin
      unique_lines[touched[index]] = touched[index];
    end
    foreach (unique_lines[line]) begin
      load(line);
    end
    wait_idle();
  endtask

  // --------------------------------------------------------------------------
  // Releases and commands
  // --------------------------------------------------------------------------

  // A release covers every byte stored at system scope before it was sent.
  // Memory must hold that store's value or the value of a later store.
  function automatic void check_release(src_tag_t tag, core_id_t core, logic err);
    releases_done++;
    if (release_entered.exists(tag)) begin
      last_release = cycle - release_entered[tag];
      if (last_release > longest_release) longest_release = last_release;
      release_entered.delete(tag);
    end
    release_open[core] = 1'b0;
    error_since[core]  = 1'b0;
    if (err) begin
      releases_err++;
      if (bresp_errors == 0) begin
        fail($sformatf("release tag %0d answered with err and no write error", tag));
      end
    end else begin
      // A line whose write failed once may stay old in memory, and that
      // failure was reported to an earlier acknowledgement
      foreach (release_seen[tag][line]) begin
        line_data_t held;
        if (lost_lines.exists(line)) continue;
        held = memory_line(line);
        for (int unsigned lane = 0; lane < LINE_BYTES; lane++) begin
          int   last_sys;
          logic found;
          last_sys = -1;
          for (int index = 0; index < int'(release_seen[tag][line]); index++) begin
            if (store_sys[line][index] && store_mask[line][index][lane]) last_sys = index;
          end
          found = (last_sys < 0);
          for (int index = last_sys; !found && index < store_data[line].size(); index++) begin
            found = store_mask[line][index][lane]
                && store_data[line][index][lane*8+:8] == held[lane*8+:8];
          end
          if (!found) begin
            fail($sformatf(
                 "release tag %0d: line %h byte %0d is %h in memory, older than its system store",
                 tag,
                 line,
                 lane,
                 held[lane*8+:8]
                 ));
          end
        end
      end
    end
    release_seen.delete(tag);
  endfunction

  function automatic logic stores_open();
    if (pending.size() != 0) return 1'b1;
    foreach (expected[tag]) begin
      if (expected[tag].kind == XRSP_ACK) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Sent once every store is acknowledged, from a core with no release open
  task automatic system_release();
    logic free;
    while (stores_open()) @(posedge clk);
    do begin
      free = 1'b0;
      for (int unsigned step = 0; step < CORES && !free; step++) begin
        if (release_open[core_id_t'((next_tag+1)%CORES)]) begin
          next_tag++;
        end else begin
          free = 1'b1;
        end
      end
      if (!free) @(posedge clk);
    end while (!free);
    send(XOP_SYS_REL, SCOPE_SYS, line_addr_t'(SliceId), '0, '0);
  endtask

  task automatic wait_release_done();
    while (expected.size() != 0) @(posedge clk);
  endtask

  // Pulse a command and wait for walk_busy_o to fall. It must rise in the
  // cycle after the pulse.
  task automatic command(logic inval, logic wait_done = 1'b1);
    int unsigned waited;
    while (walk_busy) @(posedge clk);
    flush_req <= !inval;
    inval_req <= inval;
    @(posedge clk);
    flush_req <= 1'b0;
    inval_req <= 1'b0;
    @(posedge clk);
    if (!walk_busy) fail("walk_busy_o low in the cycle after a command");
    if (!wait_done) return;
    waited = 0;
    while (walk_busy && waited < 100_000) begin
      @(posedge clk);
      waited++;
    end
    if (walk_busy) fail("walk did not finish");
    if (verbose) $display("[%0d] walk done after %0d cycles", cycle, waited);
  endtask

  // Every byte ever stored is in memory with its newest value
  function automatic void check_flushed();
    foreach (stored_ever[line]) begin
      line_data_t held;
      line_data_t want;
      held = memory_line(line);
      want = golden_line(line);
      for (int unsigned lane = 0; lane < LINE_BYTES; lane++) begin
        if (stored_ever[line][lane] && held[lane*8+:8] != want[lane*8+:8]) begin
          fail($sformatf(
               "line %h byte %0d is %h in memory after a walk, expected %h",
               line,
               lane,
               held[lane*8+:8],
               want[lane*8+:8]
               ));
        end
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Response checker
  // --------------------------------------------------------------------------

  logic port_held;
  logic port_pulse;

  always @(posedge clk) begin
    if (rst_n && port_held) begin
      rsp_ready <= port_pulse;
    end else if (rst_n) begin
      rsp_ready <= !rsp_hold && ($urandom_range(99) < rsp_ready_pct);
    end else begin
      rsp_ready <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && rsp_valid && rsp_ready) begin
      received++;
      if (!expected.exists(rsp.tag)) begin
        fail($sformatf("response with unknown tag %0d", rsp.tag));
      end else begin
        if (expected[rsp.tag].is_release) begin
          check_release(rsp.tag, rsp.dst, rsp.err);
        end else if (rsp.kind != expected[rsp.tag].kind || rsp.err != expected[rsp.tag].err) begin
          fail($sformatf(
               "tag %0d kind %0d err %0d, expected kind %0d err %0d",
               rsp.tag,
               rsp.kind,
               rsp.err,
               expected[rsp.tag].kind,
               expected[rsp.tag].err
               ));
        end
        if (expected[rsp.tag].check_data && !lost_lines.exists(
                expected[rsp.tag].line
            ) && rsp.data != expected[rsp.tag].data &&
                !(expected[rsp.tag].alt_ok && rsp.data == expected[rsp.tag].alt)) begin
          fail($sformatf(
               "tag %0d data\n  got      %h\n  expected %h",
               rsp.tag,
               rsp.data,
               expected[rsp.tag].data
               ));
        end
        if (rsp.src != SliceId || rsp.dst != core_id_t'((32'(rsp.tag) + 1) % CORES)) begin
          fail($sformatf("tag %0d routed to core %0d from slice %0d", rsp.tag, rsp.dst, rsp.src));
        end
        // Host writes made before this acquire was sent are now owed to
        // system loads
        if (expected[rsp.tag].acquire) begin
          line_addr_t covered[$];
          acquires_done++;
          acquire_open[rsp.dst] = 1'b0;
          foreach (host_number[line]) begin
            if (host_number[line] <= expected[rsp.tag].host_seen) begin
              covered.push_back(line);
            end
          end
          foreach (covered[index]) begin
            host_number.delete(covered[index]);
          end
        end
        expected.delete(rsp.tag);
      end
    end
    if (rst_n) begin
      hits += 32'(stat_hit);
      misses += 32'(stat_miss);
      write_backs += 32'(stat_wb);
      replays += 32'(dut.replay);
      forwards += 32'(dut.fwd_rsp_valid && dut.fwd_rsp_ok);
      joins += 32'(dut.mshr_cmd_valid && dut.mshr_cmd.cmd == kd_l2_pkg::MSHR_JOIN);
      reissues += 32'(dut.target_valid && dut.target_ready);
      if (dut.target_valid && !dut.target_ready) begin
        target_wait++;
        if (target_wait > longest_stall) longest_stall = target_wait;
      end else begin
        target_wait = 0;
      end
      conflicts += 32'(dut.u_data.d2_hold);
      refetches += 32'(dut.mshr_cmd_valid && dut.mshr_cmd.cmd == kd_l2_pkg::MSHR_REFETCH);
      walks += 32'(dut.u_journal.start_walk);
      if (err_valid) begin
        err_line = line_addr_t'(err_addr >> OFFSET_W);
        if (err_addr[OFFSET_W-1:0] != '0) begin
          fail($sformatf("error address %h not a line address", err_addr));
        end else if (err_kind == ERR_RRESP && bad_lines.exists(err_line)) begin
          read_errors++;
        end else if (err_kind == ERR_REQUEST && refused_lines.exists(err_line)) begin
          request_errors++;
        end else
        if (err_kind == ERR_BRESP && bresp_err_pct != 0) begin
        end else begin
          fail($sformatf("error event kind %0d address %h", err_kind, err_addr));
        end
      end
      if (far_req_valid || (running && !far_rsp_ready)) begin
        fail("far-atomic port not idle");
      end
    end
    if (!rst_n && (far_rsp_ready || rsp_valid || req_credit || init_done || walk_busy)) begin
      fail("valid or ready output high in reset");
    end
    running <= rst_n;
  end

  // --------------------------------------------------------------------------
  // Trace
  // --------------------------------------------------------------------------

  logic verbose;

  always @(posedge clk) begin
    if (rst_n && verbose) begin
      if (req_valid)
        $display(
            "[%0d] req tag %0d op %0d line %h be %h", cycle, req.tag, req.op, req.addr, req.be
        );
      if (rsp_valid && rsp_ready)
        $display("[%0d] rsp tag %0d kind %0d err %0d", cycle, rsp.tag, rsp.kind, rsp.err);
      if (dut.u_tag.p3_valid_q)
        $display(
            "[%0d] P3 src %0d op %0d line %h hit %0d way %0d mshr %0d replay %0d",
            cycle,
            dut.u_tag.p3_op_q.source,
            dut.u_tag.p3_op_q.op,
            dut.u_tag.p3_op_q.addr,
            dut.u_tag.p3_lookup_q.hit,
            dut.u_tag.p3_lookup_q.hit_way,
            dut.u_tag.p3_lookup_q.mshr_hit,
            dut.u_tag.action.replay
        );
      if (ar_valid && ar_ready) $display("[%0d] AR id %0d addr %h", cycle, ar.id, ar.addr);
      if (aw_valid && aw_ready)
        $display("[%0d] AW id %0d addr %h len %0d", cycle, aw.id, aw.addr, aw.len);
      if (b_valid && b_ready) $display("[%0d] B id %0d", cycle, b.id);
      if (r_valid && r_ready) $display("[%0d] R id %0d last %0d", cycle, r.id, r.last);
      if (dut.mshr_cmd_valid)
        $display("[%0d] MSHR command %0d entry %0d", cycle, dut.mshr_cmd.cmd, dut.mshr_cmd.id);
    end
  end

  // --------------------------------------------------------------------------
  // Epoch monitor
  // --------------------------------------------------------------------------

  // Stage of the watched fill at each advance or clear without one: 0 not in
  // P1 to P4, 1 to 4 the stage. The watched fill is the one of watch_mshr
  // while watch_fill is set.
  logic        watch_fill;
  mshr_id_t    watch_mshr;
  int unsigned fill_stage_seen  [5];
  int unsigned clear_stage_seen [5];
  int unsigned advances;
  int unsigned advance_pulses;
  int unsigned acquire_advances;
  int unsigned delayed_advances;
  int unsigned clears;
  int unsigned parks;
  int unsigned floor_parks;
  int unsigned victim_parks;
  int unsigned answered_parked;
  longint      wait_started;
  longint      longest_wait;
  int unsigned urgent_cycles;
  int unsigned hold_cycles;
  int unsigned held_takes;
  int unsigned passes;
  longint      pass_started;
  longint      longest_pass;
  longint      last_pass;

  function automatic logic watched(logic valid, kd_l2_pkg::kd_l2_op_t op);
    return valid && op.source == kd_l2_pkg::SOURCE_FILL && op.mshr == watch_mshr;
  endfunction

  function automatic int unsigned watched_stage();
    int unsigned stage;
    stage = 0;
    if (watched(dut.u_tag.p1_valid_q, dut.u_tag.p1_op_q)) stage = 1;
    if (watched(dut.u_tag.p2_valid_q, dut.u_tag.p2_op_q)) stage = 2;
    if (watched(dut.u_tag.p3_valid_q, dut.u_tag.p3_op_q)) stage = 3;
    if (dut.u_tag.p4_valid_q && dut.u_tag.p4_action_q.fill
        && dut.u_tag.p4_action_q.cmd.id == watch_mshr)
      stage = 4;
    return stage;
  endfunction

  // Without a stamp no S line with F set may hold the epoch, counting the
  // tag written at P4 in this cycle
  task automatic check_no_fresh_line();
    kd_l2_pkg::tag_row_t row;
    for (int unsigned set = 0; set < L2_SETS; set++) begin
      row = tag_row(set);
      if (dut.u_tag.tag_we && dut.u_tag.tag_waddr == l2_set_t'(set)) row = dut.u_tag.tag_wdata;
      for (int unsigned way = 0; way < L2_WAYS; way++) begin
        if (row[way].valid && row[way].sys && row[way].full
            && row[way].epoch == dut.u_epoch.epoch_q) begin
          fail($sformatf("clear without an advance beside fresh S line, set %0d way %0d", set, way
               ));
        end
      end
    end
  endtask

  // Acquires that reach P3 while an MSHR of their address line is open
  int unsigned acquires_over_mshr = 0;

  always @(posedge clk) begin
    if (rst_n && dut.u_tag.acquire_valid_o && dut.u_tag.p3_lookup_q.mshr_hit) begin
      acquires_over_mshr++;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      advance_pulses += 32'(stat_advance);
      if (dut.u_epoch.advance) begin
        advances++;
        acquire_advances += 32'(dut.u_epoch.acquire_advance);
        delayed_advances += 32'(dut.u_epoch.delayed_advance);
        if (watch_fill) fill_stage_seen[watched_stage()]++;
        if (dut.u_epoch.delayed_advance) begin
          answered_parked += $countones(dut.u_epoch.parked_q);
          if (cycle - wait_started > longest_wait) longest_wait = cycle - wait_started;
        end
        if (dut.u_epoch.flight_q != '0 || dut.wb_credit_take) begin
          fail("advance with a victim in flight or a credit taken at P3");
        end
      end
      if (dut.u_epoch.acquire_clear) begin
        clears++;
        if (watch_fill) clear_stage_seen[watched_stage()]++;
        check_no_fresh_line();
      end
      if (dut.acquire_valid && dut.acquire_park) begin
        if (dut.u_epoch.parked_q == '0) wait_started = cycle;
        parks++;
        floor_parks += 32'(!dut.u_epoch.guard_open);
        victim_parks += 32'(dut.u_epoch.guard_open && dut.u_epoch.flight_q != '0);
      end
      urgent_cycles += 32'(dut.scrub_urgent);
      hold_cycles += 32'(dut.wb_hold);
      held_takes += 32'(dut.wb_hold && dut.wb_credit_take
          && dut.u_tag.p3_op_q.source inside {kd_l2_pkg::SOURCE_CORE, kd_l2_pkg::SOURCE_TARGET});
      if (dut.u_epoch.pass_begin) pass_started = cycle;
      // The floor takes the pass's start epoch one cycle after its end
      if (dut.u_epoch.pass_end) begin
        passes++;
        last_pass = cycle - pass_started + 1;
        if (last_pass > longest_pass) longest_pass = last_pass;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Clear window monitor
  // --------------------------------------------------------------------------

  // Fills written at P4, forward decisions of kd_evict and MSHR reads are
  // counted by their distance from the last acquire or delayed advance that
  // cleared at P3 (-1 to 2), apart for advances and plain clears. The
  // registered clear pulse comes at 1.
  localparam int unsigned WindowFill = 0;
  localparam int unsigned WindowForward = 1;
  localparam int unsigned WindowRead = 2;

  int unsigned                window_seen   [2][3][4];
  int unsigned                since_clear;
  logic                       clear_advance;
  logic                 [2:0] window_prev;
  kd_l2_pkg::mshr_vec_t       late_forward;

  always @(posedge clk) begin
    if (!rst_n) begin
      since_clear   <= 100;
      clear_advance <= 1'b0;
      window_prev   <= '0;
      late_forward  <= '0;
    end else begin
      logic        [2:0] window_now;
      int unsigned       distance;
      window_now[WindowFill]    = dut.u_tag.tag_we && dut.u_tag.p4_valid_q
          && dut.u_tag.p4_action_q.fill;
      window_now[WindowForward] = dut.u_evict.fwd_go;
      window_now[WindowRead] = dut.u_mshr.read_go;
      distance = since_clear + 1;
      if (dut.u_epoch.advance || dut.u_epoch.acquire_clear) begin
        for (int unsigned kind = 0; kind < 3; kind++) begin
          if (window_prev[kind]) window_seen[dut.u_epoch.advance][kind][0]++;
          if (window_now[kind]) window_seen[dut.u_epoch.advance][kind][1]++;
        end
        distance = 0;
      end else if (distance <= 2) begin
        for (int unsigned kind = 0; kind < 3; kind++) begin
          if (window_now[kind]) window_seen[clear_advance][kind][distance+1]++;
        end
      end

      // A fill beside the acquire or in the pulse cycle installs not full
      if (window_now[WindowFill] && distance <= 1
          && dut.u_tag.tag_wdata[dut.u_tag.p4_action_q.way].full) begin
        fail($sformatf("fill installed full %0d cycles after a current clear", distance));
      end
      // From the pulse on, a system entry is no longer forwarded. kd_evict
      // still reads the current bit as set in the pulse cycle and refuses the
      // forward on its answer, so the answer is what gets checked.
      if (dut.u_evict.fwd_rsp_valid_o && late_forward[dut.u_evict.fwd_rsp_o.id]) begin
        if (dut.u_evict.fwd_rsp_ok_o) begin
          fail("system entry forwarded from the cycle of a current clear pulse on");
        end
        late_forward[dut.u_evict.fwd_rsp_o.id] <= 1'b0;
      end
      if (window_now[WindowForward] && (distance == 1 || distance == 2)
          && dut.u_evict.sys_q[dut.u_evict.fwd_req_i.id]) begin
        late_forward[dut.u_evict.fwd_req_i.mshr] <= 1'b1;
      end
      // Every read and forward issued up to the pulse has lost its current bit
      if (distance == 2 && (dut.mshr_current != '0 || dut.u_evict.current_q != '0)) begin
        fail("current bit still set after the clear pulse");
      end

      if (dut.u_epoch.advance || dut.u_epoch.acquire_clear) begin
        since_clear   <= 0;
        clear_advance <= dut.u_epoch.advance;
      end else if (since_clear < 100) begin
        since_clear <= since_clear + 1;
      end
      window_prev <= window_now;
    end
  end

  // No S line is full with a stale E once a pass that started at the current
  // epoch has completed. Read straight from the behavioral tag RAM.
  function automatic kd_l2_pkg::tag_row_t tag_row(int unsigned set);
    return kd_l2_pkg::tag_row_t'(dut.u_tag.u_tags.memory_q[set][kd_l2_pkg::TAG_ROW_W-1:0]);
  endfunction

  function automatic int find_way(line_addr_t line);
    kd_l2_pkg::tag_row_t row;
    row = tag_row(32'(set_of(line)));
    for (int unsigned way = 0; way < L2_WAYS; way++) begin
      if (row[way].valid && row[way].tag == tag_of(line)) return int'(way);
    end
    return -1;
  endfunction

  task automatic check_no_stale_full();
    epoch_t epoch;
    epoch = dut.u_epoch.epoch_q;
    for (int unsigned set = 0; set < L2_SETS; set++) begin
      kd_l2_pkg::tag_row_t row;
      row = tag_row(set);
      for (int unsigned way = 0; way < L2_WAYS; way++) begin
        if (row[way].valid && row[way].sys && row[way].full && row[way].epoch != epoch) begin
          fail($sformatf(
               "set %0d way %0d S and full with epoch %0d at epoch %0d",
               set,
               way,
               row[way].epoch,
               epoch
               ));
        end
      end
    end
  endtask

  task automatic wait_pass_done();
    int unsigned waited;
    waited = 0;
    while ((dut.u_epoch.pass_active_q || dut.u_epoch.floor_q != dut.u_epoch.epoch_q)
           && waited < 20 * L2_SETS) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 20 * L2_SETS) fail("scrub pass did not complete");
  endtask

  // --------------------------------------------------------------------------
  // AXI memory: reads
  // --------------------------------------------------------------------------

  typedef struct {
    logic [AXI_RID_W-1:0] id;
    line_data_t           data;
    logic                 bad;
    longint               due;
    int unsigned          beat;
    line_addr_t           line;
  } read_t;

  read_t       reads       [          $];
  logic        read_hold;
  logic        held_lines  [line_addr_t];
  logic        r_valid_all;
  int unsigned read_pick;
  logic        read_busy   [logic         [AXI_RID_W-1:0]];

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_ready <= 1'b0;
      r_valid  <= 1'b0;
    end else begin
      ar_ready <= ($urandom_range(99) < ar_ready_pct);

      if (ar_valid && ar_ready) begin
        read_t entry;
        if (ar.len != 8'd1 || ar.size != AXI_SIZE_BEAT || ar.burst != AXI_BURST_INCR
            || ar.addr[OFFSET_W-1:0] != '0) begin
          fail($sformatf("bad AR %p", ar));
        end
        if (read_busy.exists(ar.id) && read_busy[ar.id]) begin
          fail($sformatf("AR id %0d reused while in flight", ar.id));
        end
        read_busy[ar.id] = 1'b1;
        entry.id         = ar.id;
        entry.data       = memory_line(line_addr_t'(ar.addr >> OFFSET_W));
        entry.bad        = bad_lines.exists(line_addr_t'(ar.addr >> OFFSET_W));
        entry.due        = cycle + longint'($urandom_range(read_lat_max, read_lat_min));
        entry.beat       = 0;
        entry.line       = line_addr_t'(ar.addr >> OFFSET_W);
        reads.push_back(entry);
        reads_issued++;
      end

      // Beats of different IDs interleave in random order
      if (r_valid && r_ready) begin
        reads[read_pick].beat++;
        if (reads[read_pick].beat == AXI_BEATS) begin
          read_busy[reads[read_pick].id] = 1'b0;
          reads.delete(read_pick);
        end
        r_valid <= 1'b0;
      end
      if (!r_valid || r_ready) begin
        int unsigned ready_count;
        int unsigned choice;
        ready_count = 0;
        foreach (reads[index]) begin
          if (reads[index].due <= cycle && !read_hold && !held_lines.exists(reads[index].line))
            ready_count++;
        end
        if (ready_count != 0 && (r_valid_all || $urandom_range(3) != 0)) begin
          choice = $urandom_range(ready_count - 1);
          foreach (reads[index]) begin
            if (reads[index].due <= cycle && !read_hold && !held_lines.exists(
                    reads[index].line
                )) begin
              if (choice == 0) begin
                read_pick = index;
              end
              choice--;
            end
          end
          r_valid <= 1'b1;
          r.id <= reads[read_pick].id;
          r.data <= reads[read_pick].data[reads[read_pick].beat*AXI_DATA_W+:AXI_DATA_W];
          r.resp  <= (reads[read_pick].bad && reads[read_pick].beat == 0) ? AXI_RESP_SLVERR
                                                                         : AXI_RESP_OKAY;
          r.last <= (reads[read_pick].beat == AXI_BEATS - 1);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // AXI memory: writes
  // --------------------------------------------------------------------------

  typedef struct {
    logic [AXI_WID_W-1:0] id;
    paddr_t               addr;
    int unsigned          beats;
  } write_addr_t;

  typedef struct {
    logic [AXI_WID_W-1:0] id;
    line_addr_t           line;
    line_data_t           data;
    byte_mask_t           strb;
    longint               due;
  } write_t;

  write_addr_t write_addrs [          $];
  kd_axi_w_t   write_beats [          $];
  write_t      writes      [          $];
  int unsigned lines_on_axi[line_addr_t];

  function automatic void check_written_bytes(line_addr_t line, line_data_t data, byte_mask_t strb);
    for (int unsigned lane = 0; lane < LINE_BYTES; lane++) begin
      if (strb[lane]) begin
        logic found;
        found = 1'b0;
        if (stored_ever.exists(line) && stored_ever[line][lane]) begin
          foreach (store_mask[line][index]) begin
            if (store_mask[line][index][lane]
                && store_data[line][index][lane*8+:8] == data[lane*8+:8]) begin
              found = 1'b1;
            end
          end
        end
        if (!found) begin
          fail($sformatf(
               "line %h byte %0d written with %h, never stored", line, lane, data[lane*8+:8]));
        end else begin
          writes_seen[line][lane]++;
          if (writes_seen[line][lane] > stores_seen[line][lane]) begin
            fail($sformatf(
                 "line %h byte %0d written %0d times for %0d stores",
                 line,
                 lane,
                 writes_seen[line][lane],
                 stores_seen[line][lane]
                 ));
          end
        end
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_ready <= 1'b0;
      w_ready  <= 1'b0;
      b_valid  <= 1'b0;
    end else begin
      aw_ready <= ($urandom_range(99) < aw_ready_pct);
      w_ready  <= ($urandom_range(99) < w_ready_pct);

      if (aw_valid && aw_ready) begin
        write_addr_t entry;
        line_addr_t  line;
        line = line_addr_t'(aw.addr >> OFFSET_W);
        if (aw.size != AXI_SIZE_BEAT || aw.burst != AXI_BURST_INCR || aw.len > 8'd1
            || (aw.len == 8'd1 && aw.addr[OFFSET_W-1:0] != '0)
            || (aw.addr[OFFSET_W-1:0] % (AXI_DATA_W / 8)) != 0) begin
          fail($sformatf("bad AW %p", aw));
        end
        if (lines_on_axi.exists(line) && lines_on_axi[line] != 0) begin
          fail($sformatf("second write of line %h on AXI", line));
        end
        lines_on_axi[line] = lines_on_axi.exists(line) ? lines_on_axi[line] + 1 : 1;
        entry.id           = aw.id;
        entry.addr         = aw.addr;
        entry.beats        = 32'(aw.len) + 1;
        write_addrs.push_back(entry);
      end

      // W beats may arrive before their AW
      if (w_valid && w_ready) begin
        if (w.strb == '0) begin
          fail("W beat without strobes");
        end
        write_beats.push_back(w);
      end
      if (write_addrs.size() != 0 && write_beats.size() >= write_addrs[0].beats) begin
        write_t      done;
        int unsigned half;
        half      = write_addrs[0].addr[OFFSET_W-1] ? 1 : 0;
        done.id   = write_addrs[0].id;
        done.line = line_addr_t'(write_addrs[0].addr >> OFFSET_W);
        done.data = '0;
        done.strb = '0;
        for (int unsigned beat = 0; beat < write_addrs[0].beats; beat++) begin
          kd_axi_w_t data_beat;
          data_beat                                     = write_beats.pop_front();
          done.data[(half+beat)*AXI_DATA_W+:AXI_DATA_W] = data_beat.data;
          done.strb[(half+beat)*AXI_STRB_W+:AXI_STRB_W] = data_beat.strb;
          if (data_beat.last != (beat + 1 == write_addrs[0].beats)) begin
            fail("W last misplaced");
          end
        end
        done.due = cycle + longint'($urandom_range(write_lat_max, write_lat_min));
        check_written_bytes(done.line, done.data, done.strb);
        writes.push_back(done);
        void'(write_addrs.pop_front());
      end

      if (b_valid && b_ready) begin
        b_valid <= 1'b0;
      end
      if ((!b_valid || b_ready) && writes.size() != 0 && writes[0].due <= cycle) begin
        write_t done;
        logic   bad;
        done = writes.pop_front();
        bad  = ($urandom_range(99) < bresp_err_pct);
        if (bad) begin
          bresp_errors++;
          lost_lines[done.line] = 1'b1;
          foreach (error_since[core]) error_since[core] = 1'b1;
        end else begin
          memory[done.line] = merge_bytes(memory_line(done.line), done.data, done.strb);
        end
        lines_on_axi[done.line]--;
        if (walk_busy) walk_writes++;
        b_valid <= 1'b1;
        b.id    <= done.id;
        b.resp  <= bad ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Fill reserve monitor
  // --------------------------------------------------------------------------

  line_addr_t  reserve_line;
  logic        release_started;
  logic        fill_issued;
  int unsigned fill_short_cycles;
  int unsigned core_reserved_cycles;
  int unsigned release_pops;
  int unsigned pops_at_fill;
  int unsigned credits_at_release;
  int unsigned fill_credits;
  longint      release_cycle;
  longint      fill_cycle;

  // The cover points of kd_l2tag_cover are counted here as well, because the
  // bench is built without the cover files when coverage is off
  always @(posedge clk) begin
    if (rst_n) begin
      logic short_now;
      short_now = dut.u_tag.fill_valid_i && !dut.u_tag.fill_ready_o
          && 32'(dut.u_tag.rsp_credits_o) < 32'(dut.u_tag.fill_op_i.credits);
      fill_short_cycles += 32'(short_now);
      core_reserved_cycles += 32'(short_now && dut.u_tag.core_valid_i && !dut.u_tag.core_ready_o
          && dut.u_tag.rsp_credits_o != '0);
      // An overdrawn count wraps above the depth
      if (32'(dut.u_tag.credits_q) > kd_l2_pkg::RSP_DEPTH) begin
        fail($sformatf("%0d response credits", dut.u_tag.credits_q));
      end
      if (release_started && rsp_valid && rsp_ready) release_pops++;
      if (!fill_issued && dut.u_tag.fill_ready_o && dut.u_tag.fill_op_i.addr == reserve_line) begin
        fill_issued  = 1'b1;
        pops_at_fill = release_pops;
        fill_cycle   = cycle;
        fill_credits = 32'(dut.u_tag.fill_op_i.credits);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------

  // Cycles from reset release to the last initial credit
  task automatic check_reset();
    int unsigned waited;
    int unsigned pulses;
    waited = 0;
    pulses = 0;
    while (pulses < INGRESS_DEPTH && waited < L2_SETS + 200) begin
      @(posedge clk);
      waited++;
      if (rst_n && req_credit) pulses++;
    end
    if (verbose) $display("last initial credit %0d cycles after reset release", waited);
    if (pulses != INGRESS_DEPTH || waited > L2_SETS + 64) begin
      fail($sformatf(
           "%0d credits after %0d cycles, expected %0d within %0d",
           pulses,
           waited,
           INGRESS_DEPTH,
           L2_SETS + 64
           ));
    end
    repeat (20) @(posedge clk);
    if (credits_returned != INGRESS_DEPTH) begin
      fail($sformatf("%0d credits after initialization", credits_returned));
    end
  endtask

  task automatic test_first_access();
    line_addr_t line;
    line = line_in_set(3, 7);
    load(line);
    load(line);
    store(line_in_set(4, 1), byte_mask_t'(64'h0000_00ff_0000_ff00));
    load(line_in_set(4, 1));
    wait_idle();
    load(line);
    wait_idle();
    if (hits == 0 || misses == 0) begin
      fail($sformatf("hit and miss counters %0d %0d", hits, misses));
    end
  endtask

  // Loads and stores on a few lines, so misses, joins and hits mix
  task automatic test_mix();
    for (int unsigned count = 0; count < op_count; count++) begin
      line_addr_t line;
      line = line_in_set($urandom_range(7), $urandom_range(5));
      if ($urandom_range(1)) begin
        load(line, $urandom_range(4) == 0 ? SCOPE_SYS : SCOPE_DEV);
      end else begin
        store(line, random_be(), $urandom_range(4) == 0 ? SCOPE_SYS : SCOPE_WG);
      end
    end
    wait_idle();
  endtask

  // Partial stores to more lines than one set holds, then loads of each,
  // newest first so the lines still present merge their fills
  task automatic test_evict();
    for (int unsigned tag = 0; tag < L2_WAYS * 3; tag++) begin
      store(line_in_set(5, tag), byte_mask_t'(64'hff) << (8 * (tag % 8)));
    end
    for (int tag = L2_WAYS * 3 - 1; tag >= 0; tag--) begin
      load(line_in_set(5, tag));
    end
    wait_idle();
    if (write_backs == 0) begin
      fail("no write-back seen");
    end
  endtask

  // A full dirty line is evicted and read again at once. The system-scope
  // load behind the first read cannot use a forward from a non-S entry.
  task automatic test_read_behind_write();
    for (int unsigned round = 0; round < 8; round++) begin
      line_addr_t line;
      line = line_in_set(9, 100 + round);
      load(line);
      store(line, random_be());
      wait_idle();
      for (int unsigned tag = 0; tag < L2_WAYS; tag++) begin
        load(line_in_set(9, 200 + round * L2_WAYS + tag));
      end
      load(line, SCOPE_DEV);
      load(line, SCOPE_SYS);
      store(line, random_be());
      load(line);
      wait_idle();
    end
  endtask

  // A store and a load join a load miss, so the fill leaves both to be
  // re-issued. Hits behind a stopped response port take every credit but
  // the one of the fill, so the re-issued store waits at P0 with its payload
  // until the port opens again.
  task automatic test_target_stall();
    for (int unsigned round = 0; round < op_count; round++) begin
      line_addr_t  line;
      line_addr_t  hit_line;
      int unsigned waited;

      line     = line_in_set(round % L2_SETS, 300 + round);
      hit_line = line_in_set((round + 1) % L2_SETS, 400 + round);
      load(hit_line);
      wait_idle();

      // Miss with two joined targets, fill held back
      rsp_hold  = 1'b1;
      read_hold = 1'b1;
      load(line);
      store(line, random_be());
      load(line);
      while (pending.size() != 0) @(posedge clk);
      repeat (8) @(posedge clk);

      // Hits until one credit is left for the fill
      while (dut.u_tag.credits_q > 1) begin
        load(hit_line);
        while (pending.size() != 0) @(posedge clk);
        repeat (8) @(posedge clk);
      end
      read_hold = 1'b0;

      waited    = 0;
      while (!(dut.target_valid && !dut.target_ready) && waited < 1000) begin
        @(posedge clk);
        waited++;
      end
      repeat (stall_cycles) @(posedge clk);
      rsp_hold = 1'b0;
      wait_idle();
    end
    if (longest_stall < stall_cycles) begin
      fail($sformatf("longest target stall %0d cycles, %0d needed", longest_stall, stall_cycles));
    end
  endtask

  // More misses than MSHRs, behind a slow memory
  task automatic test_mshr_full();
    for (int unsigned count = 0; count < L2_MSHRS * 2; count++) begin
      load(line_in_set(count % L2_SETS, 1 + count / L2_SETS));
    end
    wait_idle();
    if (replays == 0) begin
      fail("no replay seen");
    end
  endtask

  // Random traffic over a few sets with more lines than ways
  task automatic test_random();
    for (int unsigned count = 0; count < op_count; count++) begin
      line_addr_t line;
      kd_scope_e  scope;
      line = line_in_set($urandom_range(random_sets - 1) % L2_SETS,
                         $urandom_range(L2_WAYS + random_extra));
      scope = kd_scope_e'($urandom_range(2));
      if (acquire_pct != 0 && $urandom_range(99) < acquire_pct) begin
        acquire();
        continue;
      end
      unique case ($urandom_range(
          19
      ))
        0:                      send(XOP_ATOMIC, SCOPE_DEV, line, byte_mask_t'(64'h7), '0);
        1:                      load(line, SCOPE_SYS);
        2, 3, 4, 5, 6, 7, 8, 9: store(line, random_be(), scope);
        default:                load(line, scope);
      endcase
    end
    wait_idle();
  endtask

  // Device and workgroup atomics of every code on a few words of lines in two
  // sets, between loads and stores, with enough lines to evict the results
  task automatic test_atomic();
    for (int unsigned count = 0; count < op_count; count++) begin
      line_addr_t   line;
      kd_amo_size_e size;
      byte_mask_t   be;
      line_data_t   data;
      amo_data_t    compare;
      line = line_in_set(2 + $urandom_range(1), $urandom_range(L2_WAYS + 2));
      size = kd_amo_size_e'($urandom_range(1));
      be = (size == AMO_SIZE_64) ? byte_mask_t'(8'hff) << (8 * $urandom_range(1)) :
          byte_mask_t'(4'hf) << (4 * $urandom_range(3));
      for (int unsigned word = 0; word < LINE_W / 32; word++) begin
        data[word*32+:32] = $urandom();
      end
      compare = $urandom_range(1) ? lanes_word(golden_line(line), be) : {$urandom(), $urandom()};
      unique case ($urandom_range(
          5
      ))
        0: load(line, SCOPE_DEV);
        1: store(line, random_be(), SCOPE_DEV);
        default:
        send(XOP_ATOMIC, kd_scope_e'($urandom_range(1)), line, be, data, kd_amo_e'($urandom_range(9
             )), size, compare);
      endcase
    end
    wait_idle();
  endtask

  // Hits on resident lines at full rate. Each slice must keep up with 0.9
  // requests per cycle for the L2-resident stream.
  task automatic test_stream();
    longint      started;
    real         rate;
    int unsigned first;
    for (int unsigned index = 0; index < 256; index++) begin
      load(line_in_set(index % L2_SETS, 1 + index / L2_SETS));
    end
    wait_idle();
    first   = received;
    started = cycle;
    for (int unsigned count = 0; count < op_count; count++) begin
      int unsigned index;
      index = $urandom_range(255);
      load(line_in_set(index % L2_SETS, 1 + index / L2_SETS));
    end
    while (expected.size() != 0) begin
      @(posedge clk);
    end
    rate = real'(received - first) / real'(cycle - started);
    $display("stream: %0d loads in %0d cycles, %0.3f per cycle", received - first, cycle - started,
             rate);
    if (rate < 0.9) begin
      fail($sformatf("stream rate %0.3f below 0.9", rate));
    end
  endtask

  // Every read of one line returns SLVERR. Loads of it, joined or not, are
  // answered with err and the line is never installed full. The ways of the
  // set are dirtied first, so a stale dirty mask left in the way that the
  // failed line takes would reach memory with the later store.
  task automatic test_read_error();
    line_addr_t bad;
    for (int unsigned tag = 0; tag < L2_WAYS; tag++) begin
      store(line_in_set(6, 100 + tag), byte_mask_t'(64'h0f0f_0f0f_0f0f_0f0f) << (tag % 4));
    end
    wait_idle();
    bad            = line_in_set(6, 3);
    bad_lines[bad] = 1'b1;
    for (int unsigned round = 0; round < 6; round++) begin
      load(bad);
      load(line_in_set(6, 4 + round));
      load(bad, SCOPE_DEV);
      load(bad);
      wait_idle();
    end
    if (read_errors == 0) begin
      fail("no read error reported");
    end
    bad_lines.delete();
    store(bad, byte_mask_t'(64'h8000_0000_0000_0001));
    for (int unsigned tag = 0; tag < 2 * L2_WAYS; tag++) begin
      load(line_in_set(6, 200 + tag));
    end
    load(bad);
    wait_idle();
  endtask

  // Two-way sets only. Line X is written back and held there by a slow B,
  // written again in full, and evicted a second time by the load just ahead
  // of a load of X. That load must not take the older write-back entry.
  task automatic test_forward_behind_evict();
    line_addr_t line_x;
    line_x = line_in_set(1, 10);
    for (int unsigned round = 0; round < 4; round++) begin
      line_addr_t line_a;
      line_addr_t line_b;
      line_addr_t line_c;
      line_a = line_in_set(1, 20 + 3 * round);
      line_b = line_in_set(1, 21 + 3 * round);
      line_c = line_in_set(1, 22 + 3 * round);
      store(line_x, '1);
      wait_idle();
      load(line_a);
      wait_idle();
      load(line_b);
      wait_idle();
      store(line_x, '1);
      wait_idle();
      load(line_b);
      wait_idle();
      load(line_c);
      load(line_x);
      wait_idle();
      repeat (2 * write_lat_max) @(posedge clk);
    end
  endtask

  // Clean, dirty and non-S lines of one set take the host's bytes after an
  // acquire, and the dirty bytes survive the refill merge
  task automatic test_acquire();
    for (int unsigned round = 0; round < op_count; round++) begin
      int unsigned set;
      line_addr_t  clean;
      line_addr_t  dirty;
      line_addr_t  plain;
      byte_mask_t  stored;
      set    = $urandom_range(L2_SETS - 1);
      clean  = line_in_set(set, 300 + 3 * round);
      dirty  = line_in_set(set, 301 + 3 * round);
      plain  = line_in_set(set, 302 + 3 * round);
      stored = random_be();
      load(clean, SCOPE_SYS);
      store(dirty, stored, SCOPE_SYS);
      load(dirty, SCOPE_SYS);
      load(plain, SCOPE_DEV);
      wait_idle();
      host_write(clean, random_be(), random_line());
      host_write(dirty, ~stored, random_line());
      host_write(plain, random_be(), random_line());
      load(clean, SCOPE_SYS);
      acquire();
      wait_responses();
      load(clean, SCOPE_SYS);
      load(dirty, SCOPE_SYS);
      load(plain, SCOPE_SYS);
      load(plain, SCOPE_DEV);
      load(clean, SCOPE_DEV);
      wait_idle();
    end
  endtask

  // One set of the last row holds a stale clean line, a stale dirty line, a
  // stale line whose MSHR waits on a held read and a non-S line. A pass
  // invalidates only the first and takes F from the next two.
  task automatic test_scrub();
    for (int unsigned round = 0; round < op_count; round++) begin
      int unsigned         set;
      line_addr_t          clean;
      line_addr_t          dirty;
      line_addr_t          held;
      line_addr_t          plain;
      epoch_t              epoch;
      int                  way;
      kd_l2_pkg::tag_row_t row;
      set   = L2_SETS - 1 - round % 4;
      clean = line_in_set(set, 400 + 4 * round);
      dirty = line_in_set(set, 401 + 4 * round);
      held  = line_in_set(set, 402 + 4 * round);
      plain = line_in_set(set, 403 + 4 * round);
      store(dirty, byte_mask_t'(64'h00ff_0000_0000_ff00), SCOPE_SYS);
      load(clean, SCOPE_SYS);
      load(dirty, SCOPE_SYS);
      load(held, SCOPE_SYS);
      load(plain, SCOPE_DEV);
      wait_idle();
      wait_pass_done();
      host_write(held, '1, random_line());
      host_write(clean, byte_mask_t'(64'hff), random_line());
      read_hold = 1'b1;
      acquire();
      wait_responses();
      load(held, SCOPE_SYS);
      wait_pass_done();
      epoch = dut.u_epoch.epoch_q;
      row   = tag_row(set);
      if (find_way(clean) >= 0) begin
        fail($sformatf("stale clean line %h kept", clean));
      end
      way = find_way(dirty);
      if (way < 0 || row[way].full || !row[way].dirty || row[way].epoch != epoch) begin
        fail($sformatf("stale dirty line %h not kept without F", dirty));
      end
      way = find_way(held);
      if (way < 0 || row[way].full) begin
        fail($sformatf("stale line %h under an MSHR not kept without F", held));
      end
      way = find_way(plain);
      if (way < 0 || !row[way].full || row[way].sys) begin
        fail($sformatf("non-S line %h changed by the scrubber", plain));
      end
      check_no_stale_full();
      read_hold = 1'b0;
      wait_idle();
      load(clean, SCOPE_SYS);
      load(dirty, SCOPE_SYS);
      load(held, SCOPE_SYS);
      wait_idle();
    end
  endtask

  // Acquires back to back, each after a fill, faster than the scrubber. The
  // one that would bring the epoch back to the floor is parked until a pass
  // ends, and a line filled before the first acquire is not fresh when the
  // epoch returns to its value.
  task automatic test_wrap();
    for (int unsigned round = 0; round < op_count; round++) begin
      line_addr_t line;
      line = line_in_set(L2_SETS - 1 - $urandom_range(L2_SETS / 4), 500 + round);
      load(line, SCOPE_SYS);
      wait_idle();
      acquire();
      wait_responses();
      wait_pass_done();
      if (last_pass != L2_SETS + 5) begin
        fail($sformatf("pass in an idle pipeline took %0d cycles", last_pass));
      end
      load(line, SCOPE_SYS);
      wait_idle();
      wait_pass_done();
      host_write(line, '1, random_line());
      for (int unsigned count = 0; count < (1 << EPOCH_W); count++) begin
        stamp_fill(1200 + 32 * round + count);
        acquire();
      end
      wait_responses();
      load(line, SCOPE_SYS);
      wait_idle();
    end
  endtask

  // A system load of a new line, answered, so its fill has passed P3 and
  // the next acquire must advance
  task automatic stamp_fill(int unsigned tag);
    load(line_in_set(tag % L2_SETS, tag), SCOPE_SYS);
    wait_responses();
  endtask

  // Every core acquires at once with the guard closed. All are parked, one
  // delayed advance answers them, and loads sent behind them are answered
  // first.
  task automatic test_acquire_park();
    for (int unsigned round = 0; round < op_count; round++) begin
      line_addr_t  resident;
      int unsigned advances_before;
      int unsigned answered;
      resident = line_in_set(round % L2_SETS, 1400 + round);
      load(resident, SCOPE_DEV);
      wait_idle();
      wait_pass_done();
      for (int unsigned count = 0; count + 1 < (1 << EPOCH_W); count++) begin
        stamp_fill(1500 + 32 * round + count);
        acquire();
      end
      stamp_fill(1500 + 32 * round + 31);
      if (dut.u_epoch.guard_open) fail("guard still open after a burst of advances");
      advances_before = advances;
      answered        = acquires_done;
      for (int unsigned core = 0; core < CORES; core++) begin
        acquire();
      end
      for (int unsigned count = 0; count < 8; count++) begin
        load(resident, SCOPE_DEV);
      end
      while (expected.size() > CORES) @(posedge clk);
      if (acquires_done != answered) begin
        fail("a parked acquire was answered before the loads behind it");
      end
      wait_responses();
      if (advances != advances_before + 1) begin
        fail($sformatf("%0d advances for %0d parked acquires", advances - advances_before, CORES));
      end
      wait_idle();
    end
  endtask

  // Acquires with no fill between them clear the current bits without an
  // advance. A read held across such an acquire installs its line not full,
  // and the acquire is answered while the read is still held.
  task automatic test_acquire_no_advance();
    for (int unsigned round = 0; round < op_count; round++) begin
      line_addr_t  line;
      line_addr_t  held;
      int unsigned advances_before;
      int unsigned answered;
      int unsigned waited;
      line = line_in_set(round % L2_SETS, 1600 + 2 * round);
      held = line_in_set((round + 1) % L2_SETS, 1601 + 2 * round);
      load(line, SCOPE_SYS);
      wait_idle();
      acquire();
      wait_responses();
      advances_before = advances;
      host_write(line, random_be(), random_line());
      acquire();
      acquire();
      wait_responses();
      if (advances != advances_before) fail("acquire advanced with no fill since the last advance");
      load(line, SCOPE_SYS);
      wait_idle();
      acquire();
      wait_responses();
      read_hold = 1'b1;
      load(held, SCOPE_SYS);
      while (reads.size() == 0) @(posedge clk);
      host_write(held, '1, random_line(), 1'b1);
      advances_before = advances;
      answered        = acquires_done;
      acquire();
      waited = 0;
      while (acquires_done == answered && waited < 200) begin
        @(posedge clk);
        waited++;
      end
      if (acquires_done == answered) fail("acquire not answered while a read was held");
      if (advances != advances_before) fail("acquire advanced with the only fill held");
      read_hold = 1'b0;
      wait_idle();
      load(held, SCOPE_SYS);
      wait_idle();
    end
  endtask

  // A system acquire carries the slice number as its address. The line of
  // that number is evicted, missed and its read held, so every acquire looks
  // up an open MSHR, while a second line of the set is loaded and stored
  // around it.
  task automatic test_acquire_over_mshr();
    line_addr_t  fence_line;
    int unsigned filler;
    fence_line = line_addr_t'(SliceId);
    filler     = 0;
    for (int unsigned round = 0; round < op_count; round++) begin
      line_addr_t neighbour;
      neighbour = line_of(SliceId, set_of(fence_line), l2_tag_t'(700 + round));

      // Evict the fence line
      for (int unsigned count = 0; count < 4 * L2_WAYS; count++) begin
        if (find_way(fence_line) < 0) break;
        load(line_of(SliceId, set_of(fence_line), l2_tag_t'(800 + filler)));
        filler++;
        wait_idle();
      end
      if (find_way(fence_line) >= 0) fail("line of the slice number not evicted");

      read_hold = 1'b1;
      load(fence_line, kd_scope_e'($urandom_range(2)));
      load(neighbour);
      acquire();
      store(neighbour, random_be());
      acquire();
      load(fence_line);
      while (pending.size() != 0) @(posedge clk);
      repeat (8) @(posedge clk);

      read_hold = 1'b0;
      wait_idle();
    end
    if (acquires_over_mshr < op_count) begin
      fail($sformatf(
           "%0d acquires met an open MSHR of their line, %0d needed", acquires_over_mshr, op_count
           ));
    end
  endtask

  // Review row 19. A dirty, full and fresh S line is the victim of a store,
  // and an acquire follows the store at a swept distance, so it is parked
  // while the victim is between P3 and kd_evict or meets it just before. The
  // write response is slow, so a system load after the acquire finds the
  // entry and must not be forwarded its clean bytes.
  task automatic test_delayed_advance_victim();
    int unsigned index;
    index = 0;
    for (int offset = sweep_first; offset <= sweep_last; offset++) begin
      for (int unsigned repeat_count = 0; repeat_count < op_count; repeat_count++) begin
        int unsigned set;
        line_addr_t  victim;
        byte_mask_t  stored;
        set    = index % L2_SETS;
        victim = line_in_set(set, 1700 + 64 * index);
        stored = byte_mask_t'(64'hff) << (8 * $urandom_range(7));
        load(victim, SCOPE_SYS);
        wait_idle();
        store(victim, stored, SCOPE_SYS);
        for (int unsigned way = 1; way < L2_WAYS; way++) begin
          load(line_in_set(set, 1700 + 64 * index + way), SCOPE_DEV);
        end
        wait_idle();
        host_write(victim, ~stored, random_line());
        store(line_in_set(set, 1700 + 64 * index + L2_WAYS), '1);
        repeat (offset) @(posedge clk);
        acquire();
        wait_responses();
        load(victim, SCOPE_SYS);
        wait_idle();
        index++;
      end
    end
  endtask

  // Review row 20. Stores that each evict a dirty line stream through the
  // slice while a stamped acquire is parked beside their victims. The hold
  // drains the victims, so the acquire is answered within the limit.
  task automatic test_parked_acquire_stream();
    for (int unsigned set = 0; set < random_sets; set++) begin
      for (int unsigned way = 0; way < L2_WAYS; way++) begin
        store(line_in_set(set, 1800 + way), random_be());
      end
    end
    wait_idle();
    for (int unsigned round = 0; round < 4; round++) begin
      stamp_fill(1900 + round);
      for (int unsigned count = 0; count < op_count; count++) begin
        store(line_in_set(count % random_sets, 2000 + 1000 * round + count), random_be());
        if (count == op_count / 2) acquire();
      end
      wait_idle();
    end
  endtask

  // Review row 21. As the advance sweep, but the stamp flag is clear when the
  // acquire passes P3, so the acquire clears the current bits without an
  // advance at each distance from the fill. A fill that passed P3 before the
  // acquire has stamped, and the acquire then advances.
  task automatic test_noadvance_fill_sweep();
    int unsigned index;
    index = 0;
    for (int offset = sweep_first; offset <= sweep_last; offset++) begin
      for (int unsigned repeat_count = 0; repeat_count < op_count; repeat_count++) begin
        line_addr_t  line;
        int unsigned answered;
        line = line_in_set(index % L2_SETS, 2600 + index);
        index++;
        acquire();
        wait_responses();
        if (dut.u_epoch.stamp_q) fail("stamp flag set after an acquire");
        answered  = acquires_done;
        read_hold = 1'b1;
        load(line, SCOPE_SYS);
        while (reads.size() == 0) @(posedge clk);
        watch_mshr = mshr_id_t'(reads[0].id);
        watch_fill = 1'b1;
        host_write(line, '1, random_line(), 1'b1);
        if (offset < 0) begin
          acquire();
          repeat (-offset) @(posedge clk);
          read_hold = 1'b0;
        end else begin
          read_hold = 1'b0;
          repeat (offset) @(posedge clk);
          acquire();
        end
        while (acquires_done == answered) @(posedge clk);
        load(line, SCOPE_SYS);
        wait_idle();
        watch_fill = 1'b0;
        load(line, SCOPE_SYS);
        wait_idle();
      end
    end
    $display("fill stage at a clear without an advance: none %0d, P1 %0d, P2 %0d, P3 %0d, P4 %0d",
             clear_stage_seen[0], clear_stage_seen[1], clear_stage_seen[2], clear_stage_seen[3],
             clear_stage_seen[4]);
    $display("fill stage at an advance: none %0d, P1 %0d, P2 %0d, P3 %0d, P4 %0d",
             fill_stage_seen[0], fill_stage_seen[1], fill_stage_seen[2], fill_stage_seen[3],
             fill_stage_seen[4]);
    if (clear_stage_seen[1] == 0 || clear_stage_seen[2] == 0 || fill_stage_seen[4] == 0) begin
      fail("clear not seen with the fill in P1 and P2, or advance not with the fill in P4");
    end
  endtask

  // A system load misses and its read takes memory before a host write. The
  // read is then released and an acquire sent at a swept offset, so the
  // advance meets the fill in each stage it can. Both the load sent after the
  // acquire and the one after that must see the host's bytes.
  task automatic test_acquire_fill_sweep();
    int unsigned index;
    index = 0;
    for (int offset = sweep_first; offset <= sweep_last; offset++) begin
      for (int unsigned repeat_count = 0; repeat_count < op_count; repeat_count++) begin
        line_addr_t  line;
        int unsigned answered;
        line     = line_in_set(index % L2_SETS, 600 + index);
        answered = acquires_done;
        index++;
        read_hold = 1'b1;
        load(line, SCOPE_SYS);
        while (reads.size() == 0) @(posedge clk);
        watch_mshr = mshr_id_t'(reads[0].id);
        watch_fill = 1'b1;
        host_write(line, '1, random_line(), 1'b1);
        if (offset < 0) begin
          acquire();
          repeat (-offset) @(posedge clk);
          read_hold = 1'b0;
        end else begin
          read_hold = 1'b0;
          repeat (offset) @(posedge clk);
          acquire();
        end
        while (acquires_done == answered) @(posedge clk);
        load(line, SCOPE_SYS);
        wait_idle();
        watch_fill = 1'b0;
        load(line, SCOPE_SYS);
        wait_idle();
      end
    end
    $display("fill stage at the advance: none %0d, P1 %0d, P2 %0d, P3 %0d, P4 %0d",
             fill_stage_seen[0], fill_stage_seen[1], fill_stage_seen[2], fill_stage_seen[3],
             fill_stage_seen[4]);
    if (fill_stage_seen[1] == 0 || fill_stage_seen[2] == 0 || fill_stage_seen[4] == 0) begin
      fail("advance not seen with the fill in P1, P2 and P4");
    end
  endtask

  // A fill, a forward and an MSHR read meet every cycle around a clear. A
  // system line is evicted dirty into a write-back entry with a slow write
  // response, and a second line waits on a held read. The host rewrites the
  // clean bytes of both and of a third, absent line. The held read is
  // released, and system loads of the evicted and the absent line are sent,
  // at a swept distance from an acquire. Every system load after the answer
  // must see the host's bytes. Odd rounds start with the stamp flag clear, so
  // the acquire may clear without an advance.
  task automatic test_clear_window_sweep();
    int unsigned index;
    index = 0;
    for (int unsigned lead = 0; lead <= lead_last; lead++) begin
      for (int offset = sweep_first; offset <= sweep_last; offset++) begin
        for (int unsigned repeat_count = 0; repeat_count < op_count; repeat_count++) begin
          line_addr_t  evicted;
          line_addr_t  filled;
          line_addr_t  absent;
          byte_mask_t  stored;
          int unsigned answered;
          int unsigned other;
          logic        plain;
          plain   = (repeat_count % 2 == 1);
          evicted = line_in_set(index % L2_SETS, 3000 + 16 * index);
          filled  = line_in_set((index + 1) % L2_SETS, 3001 + 16 * index);
          absent  = line_in_set((index + 2) % L2_SETS, 3002 + 16 * index);
          stored  = byte_mask_t'(64'hff) << (8 * $urandom_range(7));
          index++;

          // Evicted line, written back full and S
          if (!plain) begin
            load(evicted, SCOPE_SYS);
            wait_idle();
            store(evicted, stored, SCOPE_SYS);
            wait_idle();
            other = 0;
            while (find_way(
                evicted
            ) >= 0 && other < 4 * L2_WAYS) begin
              load(line_in_set(32'(set_of(evicted)), 3003 + 16 * index + other), SCOPE_DEV);
              wait_idle();
              other++;
            end
            if (find_way(evicted) >= 0) fail("line not evicted");
            host_write(evicted, ~stored, random_line());
          end else begin
            acquire();
            wait_responses();
          end

          // Held read, absent line
          answered  = acquires_done;
          read_hold = 1'b1;
          load(filled, SCOPE_SYS);
          while (reads.size() == 0) @(posedge clk);
          host_write(filled, '1, random_line(), 1'b1);
          host_write(absent, '1, random_line());

          // A plain round holds the read until the answer when the acquire
          // comes last, so that no fill stamps ahead of it
          if (offset < 0) begin
            acquire();
            repeat (-offset) @(posedge clk);
          end
          // The released fill takes P3 ahead of an acquire in the same cycle,
          // which pushes the acquire one cycle on at a fixed offset. Each lead
          // moves that cycle, so the offsets it skips are reached on another
          // pass.
          if (!plain || offset < 0) begin
            read_hold = 1'b0;
            repeat (lead) @(posedge clk);
          end
          if (!plain) load(evicted, SCOPE_SYS);
          load(absent, SCOPE_SYS);
          if (offset >= 0) begin
            repeat (offset) @(posedge clk);
            acquire();
          end
          while (acquires_done == answered) @(posedge clk);
          read_hold = 1'b0;

          if (!plain) load(evicted, SCOPE_SYS);
          load(filled, SCOPE_SYS);
          load(absent, SCOPE_SYS);
          wait_idle();
        end
      end
    end
    for (int unsigned advance = 0; advance < 2; advance++) begin
      $display("%s: fills %0d %0d %0d %0d, forwards %0d %0d %0d %0d, reads %0d %0d %0d %0d",
               advance ? "cycles -1 to 2 from an advance" : "cycles -1 to 2 from a plain clear",
               window_seen[advance][WindowFill][0], window_seen[advance][WindowFill][1],
               window_seen[advance][WindowFill][2], window_seen[advance][WindowFill][3],
               window_seen[advance][WindowForward][0], window_seen[advance][WindowForward][1],
               window_seen[advance][WindowForward][2], window_seen[advance][WindowForward][3],
               window_seen[advance][WindowRead][0], window_seen[advance][WindowRead][1],
               window_seen[advance][WindowRead][2], window_seen[advance][WindowRead][3]);
    end
    // P4 holds the acquire in the pulse cycle, so no fill is written there.
    // A full S fill one cycle ahead of a clear has stamped, so only an
    // advance meets fills at -1 and 0 here.
    if (window_seen[1][WindowFill][0] == 0 || window_seen[1][WindowFill][1] == 0
        || window_seen[1][WindowFill][3] == 0) begin
      fail("fill not seen at each reachable cycle around a clear");
    end
    if (window_seen[0][WindowFill][2] != 0 || window_seen[1][WindowFill][2] != 0) begin
      fail("fill written at P4 in the cycle of the clear pulse");
    end
    for (int unsigned distance = 0; distance < 4; distance++) begin
      if (window_seen[1][WindowForward][distance] == 0 || window_seen[1][WindowRead][distance] == 0
          || window_seen[0][WindowRead][distance] == 0) begin
        fail($sformatf("forward or read not seen %0d cycles from a clear", int'(distance) - 1));
      end
    end
  endtask

  // Partial system stores to lines spread over the sets, a few device stores
  // beside them, then a release. Two rounds, so the second drain meets lines
  // that the first one cleaned.
  task automatic test_release_drain();
    longint      started;
    int unsigned lines;
    lines = (L2_SETS * L2_WAYS < 64) ? L2_SETS * L2_WAYS / 2 : 64;
    for (int unsigned round = 0; round < 2; round++) begin
      for (int unsigned index = 0; index < lines; index++) begin
        store(line_in_set(index % L2_SETS, 1 + index / L2_SETS),
              byte_mask_t'(64'h0000_00ff) << (8 * ((index + round) % 8)), SCOPE_SYS);
        if (index % 8 == 0) begin
          store(line_in_set((index + 3) % L2_SETS, 500 + index), random_be(), SCOPE_DEV);
        end
      end
      wait_idle();
      started = cycle;
      system_release();
      wait_release_done();
      $display("release_drain: round %0d, %0d lines, release answered after %0d cycles", round,
               lines, cycle - started);
      if (max_release != 0 && cycle - started > max_release) begin
        fail($sformatf("release took %0d cycles, more than %0d", cycle - started, max_release));
      end
    end
  endtask

  // More system-dirty lines than the journal limit, so the release walks
  // the tags. The second round is journaled again behind the walk.
  task automatic test_release_overflow();
    for (int unsigned round = 0; round < 3; round++) begin
      for (int unsigned index = 0; index < 3 * 32'(journal_limit) + 2; index++) begin
        store(line_in_set((index * 3) % L2_SETS, 1 + (index % 2)), random_be(), SCOPE_SYS);
      end
      if (round == 1) begin
        store(line_in_set(1, 40), random_be(), SCOPE_SYS);
      end
      wait_idle();
      system_release();
      wait_release_done();
    end
    if (walks == 0) fail("no tag walk seen");
  endtask

  // Enough system stores to pass the watermark, and no release. The drain
  // writes them back on its own.
  task automatic test_release_watermark();
    int unsigned early;
    for (int unsigned index = 0; index < 3 * 32'(journal_watermark); index++) begin
      store(line_in_set(index % L2_SETS, 7), byte_mask_t'(64'hf0f0), SCOPE_SYS);
    end
    wait_idle();
    repeat (200) @(posedge clk);
    if (write_backs < 2 * 32'(journal_watermark)) begin
      fail($sformatf("%0d write-backs without a release", write_backs));
    end
    early = write_backs;
    system_release();
    wait_release_done();
    if (verbose) $display("%0d write-backs before the release", early);
  endtask

  // A partial system line is drained while a load holds it in an MSHR, so
  // the fill that lands later must not make the drained bytes dirty again
  task automatic test_release_locked();
    for (int unsigned round = 0; round < 6; round++) begin
      line_addr_t line;
      line = line_in_set(2 + round, 30);
      store(line, byte_mask_t'(64'h00ff_0000_0000_ff00), SCOPE_SYS);
      wait_idle();
      load(line, SCOPE_DEV);
      repeat (12) @(posedge clk);
      system_release();
      wait_idle();
      for (int unsigned tag = 0; tag < L2_WAYS + 1; tag++) begin
        load(line_in_set(2 + round, 60 + tag));
      end
      wait_idle();
    end
  endtask

  // Stores of every scope, then a flush or an invalidate. After an
  // invalidate the host rewrites every line, and every load must see it.
  task automatic test_walk(logic inval);
    line_addr_t lines[line_addr_t];
    for (int unsigned count = 0; count < op_count; count++) begin
      line_addr_t line;
      line        = line_in_set($urandom_range(random_sets - 1) % L2_SETS, $urandom_range(L2_WAYS));
      lines[line] = line;
      if ($urandom_range(2) == 0) begin
        load(line, kd_scope_e'($urandom_range(2)));
      end else begin
        store(line, random_be(), kd_scope_e'($urandom_range(2)));
      end
    end
    wait_idle();
    command(inval);
    check_flushed();
    if (inval) begin
      foreach (lines[line]) begin
        line_data_t host;
        for (int unsigned word = 0; word < LINE_W / 32; word++) begin
          host[word*32+:32] = $urandom();
        end
        memory[line] = host;
        golden[line] = host;
      end
    end
  endtask

  // Random traffic with releases, flushes and invalidates among it, and a
  // flush at the end that must leave memory equal to the stores
  task automatic test_release_random();
    for (int unsigned count = 0; count < op_count; count++) begin
      line_addr_t  line;
      kd_scope_e   scope;
      int unsigned roll;
      line = line_in_set($urandom_range(random_sets - 1) % L2_SETS,
                         $urandom_range(L2_WAYS + random_extra));
      scope = kd_scope_e'($urandom_range(2));
      roll = $urandom_range(999);
      if (roll < 10 * release_pct) begin
        system_release();
      end else if (roll < 10 * (release_pct + command_pct)) begin
        if (!walk_busy) command($urandom_range(1), 1'b0);
      end else if (roll < 550) begin
        store(line, random_be(), scope);
      end else begin
        load(line, scope);
      end
    end
    wait_idle();
    command(1'b0);
    if (bresp_errors == 0) check_flushed();
    if (releases_done == 0) fail("no release answered");
  endtask

  // A fill of a full target list is offered short of response credits while
  // core hits of other lines queue behind it. The port then opens for one
  // cycle in every step_cycles, so each step pops one response and returns
  // one credit, and the fill must issue by the pop that brings the count up
  // to its leading loads.
  task automatic test_fill_reserve();
    line_addr_t  resident    [$];
    int unsigned level;
    int unsigned needed;
    int unsigned steps;
    logic        stream_done;

    // Resident lines away from the fill set
    for (int unsigned set = 1; set < 4; set++) begin
      for (int unsigned way = 0; way < L2_WAYS; way++) begin
        resident.push_back(line_in_set(set, 1 + way));
      end
    end
    foreach (resident[index]) load(resident[index]);
    wait_idle();

    // Park a full target list behind a held read
    reserve_line = line_in_set(0, 50);
    port_held    = 1'b1;
    read_hold    = 1'b1;
    for (int unsigned count = 0; count < L2_TARGETS; count++) load(reserve_line);
    while (pending.size() != 0) @(posedge clk);
    repeat (10 * L2_TARGETS) @(posedge clk);

    // Fill the queue until fewer credits are left than the fill needs
    level = L2_TARGETS / 2;
    while (32'(dut.u_tag.credits_q) > level) begin
      load(resident[$urandom_range(resident.size()-1)]);
      while (pending.size() != 0) @(posedge clk);
      repeat (8) @(posedge clk);
    end

    // Offer the fill, then stream hits behind it and release in steps
    read_hold = 1'b0;
    while (!dut.u_tag.fill_valid_i) @(posedge clk);
    stream_done = 1'b0;
    fork
      begin
        for (int unsigned count = 0; count < op_count; count++) begin
          load(resident[$urandom_range(resident.size()-1)]);
        end
        stream_done = 1'b1;
      end
      begin
        repeat (4 * step_cycles) @(posedge clk);
        credits_at_release = 32'(dut.u_tag.credits_q);
        release_cycle      = cycle;
        release_started    = 1'b1;
        steps              = 0;
        while (!fill_issued && steps < 8 * kd_l2_pkg::RSP_DEPTH) begin
          port_pulse = 1'b1;
          @(posedge clk);
          port_pulse = 1'b0;
          repeat (step_cycles - 1) @(posedge clk);
          steps++;
        end
        port_held = 1'b0;
      end
    join
    wait_idle();

    // Bound and coverage
    needed = L2_TARGETS - credits_at_release;
    $display("fill reserve: %0d credits at release, fill issued after %0d pops and %0d cycles",
             credits_at_release, pops_at_fill, fill_cycle - release_cycle);
    $display("%0d cycles short of credits, %0d with a core request held", fill_short_cycles,
             core_reserved_cycles);
    if (credits_at_release >= L2_TARGETS) begin
      fail($sformatf("%0d credits left at release, not short of the fill", credits_at_release));
    end else if (!fill_issued) begin
      fail("fill of the full target list never issued");
    end else if (pops_at_fill > needed || fill_cycle - release_cycle > longint'(needed * step_cycles))
    begin
      fail($sformatf(
           "fill issued after %0d pops and %0d cycles, bound %0d pops and %0d cycles",
           pops_at_fill,
           fill_cycle - release_cycle,
           needed,
           needed * step_cycles
           ));
    end
    if (fill_issued && fill_credits != L2_TARGETS) begin
      fail($sformatf("fill answered %0d leading loads, expected %0d", fill_credits, L2_TARGETS));
    end
    if (fill_short_cycles == 0 || core_reserved_cycles == 0) begin
      fail("no fill short of credits with a core request held behind it");
    end
  endtask

  `include "tb_l2slice_bringup_p0.svh"

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------

  // Reset falls before the first clock edge, so every flop sees it
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "first_access";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("rsp_ready_pct=%d", rsp_ready_pct)) rsp_ready_pct = 80;
    if (!$value$plusargs("ar_ready_pct=%d", ar_ready_pct)) ar_ready_pct = 70;
    if (!$value$plusargs("aw_ready_pct=%d", aw_ready_pct)) aw_ready_pct = 70;
    if (!$value$plusargs("w_ready_pct=%d", w_ready_pct)) w_ready_pct = 70;
    if (!$value$plusargs("read_lat_min=%d", read_lat_min)) read_lat_min = 4;
    if (!$value$plusargs("read_lat_max=%d", read_lat_max)) read_lat_max = 40;
    if (!$value$plusargs("write_lat_min=%d", write_lat_min)) write_lat_min = 4;
    if (!$value$plusargs("write_lat_max=%d", write_lat_max)) write_lat_max = 40;
    if (!$value$plusargs("ops=%d", op_count)) op_count = 2000;
    if (!$value$plusargs("sets=%d", random_sets)) random_sets = 8;
    if (!$value$plusargs("extra_lines=%d", random_extra)) random_extra = 8;
    if (!$value$plusargs("acquire_pct=%d", acquire_pct)) acquire_pct = 0;
    if (!$value$plusargs("need_passes=%d", need_passes)) need_passes = 0;
    if (!$value$plusargs("need_floor_parks=%d", need_floor_parks)) need_floor_parks = 0;
    if (!$value$plusargs("need_victim_parks=%d", need_victim_parks)) need_victim_parks = 0;
    if (!$value$plusargs("need_clears=%d", need_clears)) need_clears = 0;
    if (!$value$plusargs("wait_limit=%d", wait_limit)) wait_limit = L2_SETS + 8;
    if (!$value$plusargs("sweep_first=%d", sweep_first)) sweep_first = -8;
    if (!$value$plusargs("sweep_last=%d", sweep_last)) sweep_last = 14;
    if (!$value$plusargs("lead_last=%d", lead_last)) lead_last = 0;
    if (!$value$plusargs("bresp_err_pct=%d", bresp_err_pct)) bresp_err_pct = 0;
    if (!$value$plusargs("release_pct=%d", release_pct)) release_pct = 0;
    if (!$value$plusargs("command_pct=%d", command_pct)) command_pct = 0;
    if (!$value$plusargs("max_release=%d", max_release)) max_release = 0;
    if (!$value$plusargs("stall_cycles=%d", stall_cycles)) stall_cycles = 20;
    if (!$value$plusargs("step=%d", step_cycles)) step_cycles = 8;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 4;
    if (!$value$plusargs("maint_wait=%d", maint_wait_limit)) maint_wait_limit = 8;
    if (!$value$plusargs("max_maint_wait=%d", max_maint_wait)) max_maint_wait = 0;
    if (!$value$plusargs("limit=%d", journal_limit))
      journal_limit = journal_count_t'(JOURNAL_DEPTH);
    if (!$value$plusargs("watermark=%d", journal_watermark)) journal_watermark = '0;
    verbose     = $test$plusargs("verbose");
    r_valid_all = $test$plusargs("r_valid_all");
    void'($urandom(seed));

    cycle                   = 0;
    errors                  = 0;
    next_tag                = 0;
    credits_returned        = 0;
    credits_used            = 0;
    sent                    = 0;
    received                = 0;
    hits                    = 0;
    misses                  = 0;
    write_backs             = 0;
    replays                 = 0;
    reads_issued            = 0;
    forwards                = 0;
    joins                   = 0;
    reissues                = 0;
    target_wait             = 0;
    longest_stall           = 0;
    rsp_hold                = 1'b0;
    conflicts               = 0;
    refetches               = 0;
    read_errors             = 0;
    request_errors          = 0;
    counted                 = 0;
    host_writes             = 0;
    acquires_done           = 0;
    read_hold               = 1'b0;
    port_held               = 1'b0;
    port_pulse              = 1'b0;
    reserve_line            = '0;
    release_started         = 1'b0;
    fill_issued             = 1'b0;
    release_pops            = 0;
    pops_at_fill            = 0;
    fill_credits            = 0;
    release_cycle           = 0;
    fill_cycle              = 0;
    fill_short_cycles       = 0;
    core_reserved_cycles    = 0;
    credits_at_release      = 0;
    watch_fill              = 1'b0;
    watch_mshr              = '0;
    fill_stage_seen         = '{default: 0};
    clear_stage_seen        = '{default: 0};
    window_seen             = '{default: '{default: '{default: 0}}};
    advances                = 0;
    advance_pulses          = 0;
    acquire_advances        = 0;
    delayed_advances        = 0;
    clears                  = 0;
    parks                   = 0;
    floor_parks             = 0;
    victim_parks            = 0;
    answered_parked         = 0;
    wait_started            = 0;
    longest_wait            = 0;
    urgent_cycles           = 0;
    hold_cycles             = 0;
    held_takes              = 0;
    passes                  = 0;
    pass_started            = 0;
    longest_pass            = 0;
    last_pass               = 0;
    req                     = '0;
    flush_req               = 1'b0;
    inval_req               = 1'b0;
    releases_done           = 0;
    last_release            = 0;
    p0_watch                = 1'b0;
    p0_step_errors          = 0;
    follow_seen             = '{default: '{default: '{default: '{default: 0}}}};
    maint_wait              = 0;
    longest_maint_wait      = 0;
    maint_long_waits        = 0;
    urgent_fill_offers      = 0;
    urgent_writer_offers    = 0;
    urgent_fill_takes       = 0;
    urgent_writer_takes     = 0;
    urgent_set_takes        = 0;
    set_field_differs       = '{default: 0};
    release_before_p0       = 1'b0;
    set0_internal_taken     = -100;
    maint_open              = 1'b0;
    maint_set               = 0;
    release_short_cycles    = 0;
    release_core_takes      = 0;
    release_drain_ops       = 0;
    release_internal_waits  = 0;
    fill_data_hold_until    = -100;
    release_offer_cycles    = 0;
    release_free_offers     = 0;
    release_conflict_offers = 0;
    release_refusals        = 0;
    release_watch           = 1'b0;
    fresh_tag               = 0;
    longest_release         = 0;
    releases_err            = 0;
    bresp_errors            = 0;
    walk_writes             = 0;
    walks                   = 0;
    foreach (release_open[core]) release_open[core] = 1'b0;
    foreach (acquire_open[core]) acquire_open[core] = 1'b0;
    foreach (error_since[core]) error_since[core] = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    check_reset();
    case (test_name)
      "first_access":           test_first_access();
      "mix":                    test_mix();
      "evict":                  test_evict();
      "read_behind_write":      test_read_behind_write();
      "mshr_full":              test_mshr_full();
      "target_stall":           test_target_stall();
      "random":                 test_random();
      "stream":                 test_stream();
      "read_error":             test_read_error();
      "forward_behind_evict":   test_forward_behind_evict();
      "atomic":                 test_atomic();
      "acquire":                test_acquire();
      "scrub":                  test_scrub();
      "wrap":                   test_wrap();
      "acquire_fill_sweep":     test_acquire_fill_sweep();
      "acquire_park":           test_acquire_park();
      "acquire_no_advance":     test_acquire_no_advance();
      "acquire_over_mshr":      test_acquire_over_mshr();
      "delayed_advance_victim": test_delayed_advance_victim();
      "parked_acquire_stream":  test_parked_acquire_stream();
      "noadvance_fill_sweep":   test_noadvance_fill_sweep();
      "clear_window_sweep":     test_clear_window_sweep();
      "release_drain":          test_release_drain();
      "release_overflow":       test_release_overflow();
      "release_watermark":      test_release_watermark();
      "release_locked":         test_release_locked();
      "flush":                  test_walk(1'b0);
      "inval":                  test_walk(1'b1);
      "release_random":         test_release_random();
      "fill_reserve":           test_fill_reserve();
      "wb_credit_starve":       test_wb_credit_starve();
      "urgent_walk":            test_urgent_walk();
      "release_behind_fills":   test_release_behind_fills();
      "follow_sweep":           test_follow_sweep();
      default:                  fail($sformatf("unknown test %s", test_name));
    endcase
    sweep();

    $display("%s: %0d requests, %0d responses, %0d hits, %0d misses, %0d write-backs", test_name,
             sent, received, hits, misses, write_backs);
    $display("%0d replays, %0d reads, %0d forwards, %0d joins", replays, reads_issued, forwards,
             joins);
    $display("%0d re-issued, longest stall %0d, %0d refetches, %0d fill hold cycles", reissues,
             longest_stall, refetches, conflicts);
    $display("%0d releases (%0d with err), %0d walks, %0d walk writes, %0d write errors",
             releases_done, releases_err, walks, walk_writes, bresp_errors);
    if (hits + misses != counted) begin
      fail($sformatf("%0d hits and %0d misses for %0d loads and stores", hits, misses, counted));
    end
    if (refused_lines.size() != 0 && request_errors == 0) begin
      fail("no request error reported");
    end
    $display("%0d acquires: %0d advanced, %0d cleared without an advance, %0d parked",
             acquires_done, acquire_advances, clears, parks);
    $display("%0d parked on the floor, %0d beside victims, %0d delayed advances, longest wait %0d",
             floor_parks, victim_parks, delayed_advances, longest_wait);
    $display("%0d scrub passes, longest %0d cycles, %0d urgent cycles, %0d hold cycles", passes,
             longest_pass, urgent_cycles, hold_cycles);
    if (acquires_done != acquire_advances + clears + parks || answered_parked != parks) begin
      fail($sformatf(
           "%0d acquires answered for %0d advanced, %0d cleared and %0d parked (%0d served)",
           acquires_done,
           acquire_advances,
           clears,
           parks,
           answered_parked
           ));
    end
    if (advances != acquire_advances + delayed_advances || advance_pulses != advances) begin
      fail($sformatf("%0d advances, %0d counter pulses", advances, advance_pulses));
    end
    if (held_takes != 0) begin
      fail($sformatf("%0d credits taken under the hold", held_takes));
    end
    if (passes < need_passes || floor_parks < need_floor_parks || victim_parks < need_victim_parks
        || clears < need_clears) begin
      fail($sformatf(
           "%0d passes, %0d floor parks, %0d victim parks, %0d clears; %0d, %0d, %0d, %0d needed",
           passes,
           floor_parks,
           victim_parks,
           clears,
           need_passes,
           need_floor_parks,
           need_victim_parks,
           need_clears
           ));
    end
    if (longest_wait > longint'(wait_limit)) begin
      fail($sformatf("acquire waited %0d cycles, limit %0d", longest_wait, wait_limit));
    end
    if (floor_parks != 0 && urgent_cycles == 0) begin
      fail("scrubber never urgent while an acquire waited");
    end
    if (errors == 0 && expected.size() == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d mismatches, %0d responses missing", errors, expected.size());
    end
    $finish;
  end

  initial begin
    longint watchdog_cycles;
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = WatchdogCycles;
    #(10 * watchdog_cycles);
    $display("TEST FAILED: watchdog, %0d responses missing", expected.size());
    foreach (expected[tag]) begin
      $display("  waiting for tag %0d", tag);
    end
    $finish;
  end

endmodule

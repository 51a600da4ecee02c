// ============================================================================
// tb_l2slice_cases.svh
// Directed cases and final checks of the slice testbench
// ============================================================================

// ----------------------------------------------------------------------------
// Directed cases
// ----------------------------------------------------------------------------

// Loads and stores of every kind join a line whose fill is pending
task automatic secondary_lists();
  for (int unsigned round = 0; round < rounds; round++) begin
    line_addr_t  line;
    int unsigned count;
    line = fresh_line(random_set());
    if (chance(70)) enqueue(load_of(line, random_src()));
    else enqueue(store_of(line, random_src(), random_shape(0)));
    count = $urandom_range(L2_TARGETS + 2, 2);
    for (int unsigned i = 0; i < count; i++) begin
      if (chance(50)) enqueue(load_of(line, random_src()));
      else enqueue(store_of(line, random_src(), random_shape(zero_pct)));
    end
    wait_backlog(4);
    if (round % 4 == 3) wait_idle();
  end
endtask

// A store allocates without a read, and the next load merges memory under it
task automatic store_no_fetch();
  for (int unsigned round = 0; round < rounds; round++) begin
    line_addr_t   line;
    bench_request store;
    bench_request load;
    int unsigned  reads;
    line  = fresh_line(random_set());
    store = store_of(line, random_src(), chance(50) ? MASK_RANDOM : MASK_RUN);
    enqueue(store);
    if (chance(50)) enqueue(store_of(line, random_src(), MASK_SINGLE));
    wait_idle();
    wait_cycles(16);
    if (port.reads_of(line) != 0) begin
      model.fail($sformatf("store to absent line %h read memory", line));
    end
    load = load_of(line, random_src());
    enqueue(load);
    if (chance(50)) enqueue(store_of(line, random_src(), MASK_RANDOM));
    wait_idle();
    reads = port.reads_of(line);
    if (reads == 0) model.fail($sformatf("load of partial line %h did not read memory", line));
    load = load_of(line, random_src());
    enqueue(load);
    wait_idle();
    if (port.reads_of(line) != reads) begin
      model.fail($sformatf("load of filled line %h read memory again", line));
    end
  end
endtask

// Evict a line by missing on more lines of its set than there are ways
task automatic evict_until_written(line_addr_t line, output logic written);
  l2_set_t set;
  set     = set_of(line);
  written = 1'b0;
  for (int unsigned i = 0; i < FlushRounds && !written; i++) begin
    bench_request load;
    load = load_of(fresh_line(set), random_src());
    enqueue(load);
    wait_response(load);
    written = port.write_pending(line);
  end
endtask

// Two write-backs of one line while AW is blocked, so the second combines
// into the first or waits for its response
task automatic write_combining();
  for (int unsigned round = 0; round < rounds; round++) begin
    line_addr_t line;
    l2_set_t    set;
    set           = random_set();
    line          = fresh_line(set);
    port.aw_block = 1'b1;
    enqueue(store_of(line, random_src(), MASK_LOWER));
    wait_idle();
    for (int unsigned i = 0; i < FlushRounds; i++) enqueue(load_of(fresh_line(set), random_src()));
    wait_idle();
    enqueue(store_of(line, random_src(), chance(50) ? MASK_UPPER : MASK_RANDOM));
    wait_idle();
    for (int unsigned i = 0; i < FlushRounds; i++) enqueue(load_of(fresh_line(set), random_src()));
    wait_idle();
    port.aw_block = 1'b0;
    enqueue(load_of(line, random_src()));
    wait_quiet();
  end
endtask

// A load of a line with a write-back on AXI is forwarded when the entry
// holds the whole line, and otherwise waits for B before reading memory.
// The third shape adds a younger partial write-back of the line behind the
// whole one, which must stop the forward.
task automatic writeback_hold();
  for (int unsigned round = 0; round < rounds; round++) begin
    line_addr_t   line;
    bench_request load;
    logic         written;
    int unsigned  shape;
    int unsigned  reads;
    shape          = round % 3;
    port.b_lat_min = (shape == 2) ? 800 : 300;
    port.b_lat_max = port.b_lat_min + 100;
    line           = fresh_line(random_set());
    if (shape != 1) begin
      load = load_of(line, random_src());
      enqueue(load);
      wait_response(load);
    end
    enqueue(store_of(line, random_src(), MASK_RANDOM));
    wait_idle();
    evict_until_written(line, written);
    if (!written) continue;
    if (shape == 2) begin
      core_id_t src;
      src = random_src();
      enqueue(store_of(line, src, MASK_RANDOM));
      enqueue(load_of(line, src));
      for (int unsigned i = 0; i < FlushRounds; i++) begin
        enqueue(load_of(fresh_line(set_of(line)), random_src()));
      end
      enqueue(load_of(line, src));
      wait_idle();
      if (port.write_pending(line)) younger_entries++;
    end
    reads = port.reads_of(line);
    load  = make_request(XOP_READ, random_src(), line, '0, SCOPE_DEV);
    enqueue(load);
    wait_response(load);
    if (shape == 0) begin
      if (port.reads_of(line) != reads) begin
        model.fail($sformatf("load of line %h with a whole write-back pending read memory", line));
      end else begin
        forwards++;
      end
    end else if (shape == 1) begin
      if (port.reads_of(line) == reads) begin
        model.fail($sformatf("load of partial line %h answered without a read", line));
      end else if (port.last_ar[line] < port.last_b[line]) begin
        model.fail($sformatf("line %h read before its write-back had B", line));
      end else begin
        held_reads++;
      end
    end
  end
  port.b_lat_min = knob("b_lat_min", 2);
  port.b_lat_max = knob("b_lat_max", 40);
endtask

// Fills the MSHRs, then sends a same-source store and load behind each miss
task automatic mshr_pressure();
  for (int unsigned round = 0; round < rounds; round++) begin
    for (int unsigned i = 0; i < 2 * L2_MSHRS; i++) begin
      line_addr_t line;
      core_id_t   src;
      line = fresh_line(random_set());
      src  = random_src();
      enqueue(load_of(line, src));
      if (chance(50)) begin
        enqueue(store_of(line, src, random_shape(0)));
        enqueue(load_of(line, src));
      end
    end
    wait_idle();
  end
endtask

// More requests on one pending line than it has targets
task automatic target_pressure();
  for (int unsigned round = 0; round < rounds; round++) begin
    line_addr_t line;
    line = fresh_line(random_set());
    enqueue(load_of(line, random_src()));
    for (int unsigned i = 0; i < 2 * L2_TARGETS; i++) begin
      if (chance(50)) enqueue(load_of(line, random_src()));
      else enqueue(store_of(line, random_src(), random_shape(0)));
    end
    wait_idle();
  end
endtask

// Misses on every way of a set, then more requests to that set
task automatic ways_locked();
  for (int unsigned round = 0; round < rounds; round++) begin
    l2_set_t set;
    set = random_set();
    for (int unsigned i = 0; i < L2_WAYS; i++) enqueue(load_of(fresh_line(set), random_src()));
    for (int unsigned wait_count = 0; wait_count < 40; wait_count++) begin
      if (send_queue.size() == 0 && reads_in_set(set) >= L2_WAYS) break;
      @(posedge clk_i);
    end
    if (reads_in_set(set) >= L2_WAYS) replay_cases++;
    enqueue(load_of(fresh_line(set), random_src()));
    enqueue(store_of(fresh_line(set), random_src(), random_shape(0)));
    enqueue(load_of(fresh_line(set), random_src()));
    wait_idle();
  end
endtask

function automatic int unsigned reads_in_set(l2_set_t set);
  int unsigned count;
  count = 0;
  foreach (port.read_busy[line]) begin
    if (set_of(line) == set && port.read_busy[line] != 0) count++;
  end
  return count;
endfunction

// A store issued in each cycle around its line's fill, then a load of it
task automatic fill_store_sweep();
  for (int offset = -8; offset <= 16; offset++) begin
    for (int unsigned pass = 0; pass < 2; pass++) begin
      line_addr_t   line;
      bench_request store;
      bench_request load;
      core_id_t     src;
      line              = fresh_line(random_set());
      src               = random_src();
      port.hold_active  = 1'b1;
      port.hold_line    = line;
      port.hold_release = 1'b0;
      enqueue(load_of(line, src));
      while (port.reads_of(line) == 0) @(posedge clk_i);
      wait_cycles(4);
      store = store_of(line, pass == 0 ? src : random_src(), MASK_RANDOM);
      if (offset < 0) begin
        enqueue(store);
        wait_cycles(-offset);
        port.hold_release = 1'b1;
      end else begin
        port.hold_release = 1'b1;
        wait_cycles(offset);
        enqueue(store);
      end
      wait_response(store);
      port.hold_active = 1'b0;
      load             = load_of(line, src);
      enqueue(load);
      wait_idle();
      if (port.last_r_done.exists(line)) begin
        sweep_offsets[int'(store.accept-port.last_r_done[line])] = 1'b1;
      end
    end
  end
endtask

// Lines that differ only in byte-address bits 7:6 and share this home slice
task automatic alias_low_bits();
  for (int unsigned round = 0; round < rounds; round++) begin
    line_addr_t upper;
    upper = line_addr_t'({$urandom, $urandom}) & ~line_addr_t'(3);
    for (int unsigned low = 0; low < 4; low++) begin
      line_addr_t line;
      line = upper | line_addr_t'(low);
      if (slice_of(line) != slice_id) continue;
      alias_lines++;
      enqueue(store_of(line, random_src(), MASK_FULL));
    end
    wait_idle();
    for (int unsigned low = 0; low < 4; low++) begin
      line_addr_t line;
      line = upper | line_addr_t'(low);
      if (slice_of(line) != slice_id) continue;
      enqueue(store_of(line, random_src(), MASK_RANDOM));
      enqueue(load_of(line, random_src()));
    end
    wait_idle();
  end
endtask

// Malformed atomics between stores and loads of one line
task automatic refused_ops();
  for (int unsigned round = 0; round < rounds; round++) begin
    line_addr_t line;
    line = pool_line($urandom_range(pool_sets - 1), $urandom_range(pool_tags - 1));
    enqueue(store_of(line, random_src(), random_shape(0)));
    enqueue(refused_of(line));
    enqueue(load_of(line, random_src()));
    enqueue(refused_of(line));
    enqueue(load_of(line, random_src()));
    wait_backlog(4);
  end
endtask

// Atomics of every scope join a line whose fill is pending, between loads
// and stores of several sources. The device atomics are re-issued from the
// list in order, and a system atomic in the list sends the line far and has
// the requests behind it served from a new read.
task automatic atomic_lists();
  for (int unsigned round = 0; round < rounds; round++) begin
    line_addr_t  line;
    int unsigned count;
    line = fresh_line(random_set());
    case ($urandom_range(
        2
    ))
      0:       enqueue(load_of(line, random_src()));
      1:       enqueue(local_atomic_of(line, random_src()));
      default: enqueue(far_atomic_of(line, random_src()));
    endcase
    count = $urandom_range(L2_TARGETS + 2, 2);
    for (int unsigned i = 0; i < count; i++) begin
      int unsigned roll;
      roll = $urandom_range(99);
      if (roll < 35) enqueue(local_atomic_of(line, random_src()));
      else if (roll < 50) enqueue(far_atomic_of(line, random_src()));
      else if (roll < 75) enqueue(load_of(line, random_src()));
      else enqueue(store_of(line, random_src(), random_shape(0)));
    end
    wait_backlog(4);
    if (round % 4 == 3) wait_idle();
  end
endtask

// Device atomics of several sources to one resident line, sent back to back
// with every ready high. Each waits on the set-conflict check for the one
// before it, so their responses leave exactly AtomicGap cycles apart.
task automatic atomic_rate();
  for (int unsigned round = 0; round < rounds; round++) begin
    line_addr_t   line;
    bench_request load;
    bench_request batch[$];
    line = fresh_line(random_set());
    load = load_of(line, random_src());
    enqueue(load);
    wait_idle();
    wait_cycles(8);
    for (int unsigned i = 0; i < AtomicBatch; i++) begin
      bench_request atomic;
      atomic = atomic_of(line, core_id_t'(i % CORES), SCOPE_DEV);
      batch.push_back(atomic);
      enqueue(atomic);
    end
    wait_idle();
    for (int unsigned i = 1; i < AtomicBatch; i++) begin
      longint gap;
      gap = batch[i].response - batch[i-1].response;
      atomic_gaps++;
      if (gap != longint'(AtomicGap)) begin
        model.fail($sformatf(
                   "atomics %0d and %0d to line %h answered %0d cycles apart", i - 1, i, line, gap
                   ));
      end
    end
  end
endtask

// A system atomic to a line whose dirty bytes are still on their way to
// memory, either written back by this atomic or evicted just before it. The
// far end checks that no write of the line waits for B when the request
// arrives.
task automatic far_writeback();
  port.b_lat_min = 150;
  port.b_lat_max = 250;
  for (int unsigned round = 0; round < rounds; round++) begin
    line_addr_t   line;
    bench_request atomic;
    logic         written;
    line = fresh_line(random_set());
    enqueue(load_of(line, random_src()));
    enqueue(store_of(line, random_src(), MASK_RANDOM));
    wait_idle();
    if (round % 2 == 1) evict_until_written(line, written);
    atomic = far_atomic_of(line, random_src());
    enqueue(atomic);
    enqueue(load_of(line, random_src()));
    enqueue(local_atomic_of(line, random_src()));
    enqueue(load_of(line, random_src()));
    wait_idle();
  end
  port.b_lat_min = knob("b_lat_min", 2);
  port.b_lat_max = knob("b_lat_max", 40);
endtask

// ----------------------------------------------------------------------------
// Flush and final checks
// ----------------------------------------------------------------------------

// No flush command is used, so each set that holds stored lines takes
// twice as many misses as it has ways. Tree PLRU under misses alone visits
// every way, so every dirty line leaves.
task automatic flush_by_eviction();
  logic used_sets[l2_set_t];
  port.errors_on = 1'b0;
  wait_idle();
  foreach (model.stores[line]) used_sets[set_of(line)] = 1'b1;
  for (int unsigned round = 0; round < FlushRounds; round++) begin
    foreach (used_sets[set]) begin
      enqueue(make_request(
              XOP_READ,
              random_src(),
              line_of(
                  slice_id, set, FlushTagBase + l2_tag_t'(round)
              ),
              '0,
              SCOPE_DEV
              ));
    end
    wait_idle();
  end
  wait_quiet();
endtask

function automatic void require(logic condition, string message);
  if (!condition) model.fail({"case not reached: ", message});
endfunction

task automatic finish_test();
  int unsigned reads_before_flush;
  int unsigned counted;
  reads_before_flush = port.ar_total;
  flush_by_eviction();
  model.check_image();

  // Port counters
  counted = stat_hits + stat_misses;
  if (counted < answered_ok || counted > answered_ok + answered_err) begin
    model.fail($sformatf(
               "%0d hits and misses counted for %0d answered loads and stores (%0d with be zero)",
               counted,
               answered_ok + answered_err,
               zero_stores
               ));
  end
  if (stat_wbs != port.b_handshakes - b_at_reset) begin
    model.fail(
        $sformatf(
        "%0d write-backs counted for %0d B responses", stat_wbs, port.b_handshakes - b_at_reset));
  end
  if (credits != INGRESS_DEPTH) model.fail($sformatf("%0d credits held when idle", credits));

  // Error logging
  if (port.rresp_injected != 0 && load_errors + store_errors != 0 && rresp_events == 0) begin
    model.fail("read errors answered but none logged");
  end
  if (port.bresp_injected != 0 && bresp_events == 0) model.fail("write errors not logged");

  // Cases reached
  if (max_reads != 0) begin
    require(reads_before_flush <= max_reads, $sformatf(
            "%0d memory reads for at most %0d lines", reads_before_flush, max_reads));
  end
  require(port.max_reads_out >= need_reads_out, $sformatf(
          "%0d reads outstanding", port.max_reads_out));
  require(port.max_writes_out >= need_writes_out, $sformatf(
          "%0d writes outstanding", port.max_writes_out));
  require(port.interleaved >= need_interleaved, $sformatf("%0d interleaved beats", port.interleaved
          ));
  require(secondary_loads >= need_secondary && secondary_stores >= need_secondary, $sformatf(
          "%0d loads and %0d stores joined pending fills", secondary_loads, secondary_stores));
  require(port.partial_beats >= need_partial, $sformatf(
          "%0d partial write beats", port.partial_beats));
  require(
      port.one_beat_lower >= need_one_beat && port.one_beat_upper >= need_one_beat &&
          port.two_beat >= need_one_beat,
      $sformatf(
      "%0d lower, %0d upper and %0d two-beat writes",
      port.one_beat_lower,
      port.one_beat_upper,
      port.two_beat
      ));
  require(load_errors + store_errors >= need_rresp, $sformatf(
          "%0d requests answered with a read error", load_errors + store_errors));
  require(port.bresp_injected >= need_bresp, $sformatf(
          "%0d write errors injected", port.bresp_injected));
  require(refused_answered >= need_refused, $sformatf(
          "%0d malformed atomics and system fences answered", refused_answered));
  require(atomics_answered >= need_atomics, $sformatf("%0d atomics answered", atomics_answered));
  require(far_answered >= need_far, $sformatf("%0d system atomics answered", far_answered));
  require(far_behind_write >= need_far_behind_write, $sformatf(
          "%0d far requests sent after a write-back of their line", far_behind_write));
  require(atomic_joins >= need_atomic_joins, $sformatf(
          "%0d atomics sent while a fill of their line was pending", atomic_joins));
  if (far_err_lines.num() != 0 && far_events == 0)
    model.fail("far errors answered but none logged");
  require(reset_count >= resets, $sformatf("%0d resets", reset_count));
  case (test_name)
    "writeback_hold":
    require(
        forwards >= 2 && held_reads >= 2 && younger_entries >= 2, $sformatf(
        "%0d forwards, %0d held reads, %0d younger entries", forwards, held_reads, younger_entries
        ));
    "fill_store_sweep":
    require(sweep_offsets.num() >= 20, $sformatf(
            "%0d store offsets around the fill", sweep_offsets.num()));
    "ways_locked":
    require(replay_cases >= rounds / 2, $sformatf("%0d sets with every way locked", replay_cases));
    "alias_low_bits": require(alias_lines >= rounds, $sformatf("%0d aliasing lines", alias_lines));
    "atomic_rate":
    require(atomic_gaps >= rounds * (AtomicBatch - 1), $sformatf(
            "%0d atomic response gaps measured", atomic_gaps));
    default: ;
  endcase

  $display("%s: %0d load checks, %0d store acks, %0d byte writes, %0d image bytes", test_name,
           model.load_checks, model.store_acks, model.byte_writes, model.image_bytes);
  $display("%s: %0d reads, %0d writes, %0d read errors, %0d write errors, %0d order-only",
           test_name, port.ar_total, port.b_handshakes, port.rresp_injected, port.bresp_injected,
           model.order_only);
  $display("%s: %0d atomics, %0d system atomics, %0d far errors, %0d deferred byte writes",
           test_name, model.atomic_checks, far_answered, far_events, model.deferred_writes);
  if (model.failures != 0) begin
    $fatal(1, "%s: %0d checks failed", test_name, model.failures);
  end
  if (model.checks() < min_checks) begin
    $fatal(1, "%s: only %0d checks ran, %0d required", test_name, model.checks(), min_checks);
  end
  $display("TEST PASSED");
  $finish;
endtask

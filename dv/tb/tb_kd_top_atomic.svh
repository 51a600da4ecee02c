// ============================================================================
// tb_kd_top_atomic.svh
// Top-level tests of atomics and far atomics
// ============================================================================

// --------------------------------------------------------------------------
// Streams
// --------------------------------------------------------------------------

// Every answer is kept against the operation that asked for it, because
// responses of one core may come back in any order. An operation that is
// never answered was answered with err.
class kd_tb_trace_stream extends kd_tb_stream;

  kd_tb_op_t  issued   [$];
  line_data_t results  [$];
  bit         answered [$];
  int         gaps     [$];
  int         ready_at;

  function new(int start = 0);
    ready_at = start;
  endfunction

  function void add(kd_tb_op_t op, int gap = 0);
    queue.push_back(op);
    gaps.push_back(gap);
  endfunction

  virtual function bit next(output kd_tb_op_t op);
    if (queue.size() == 0 || env.cycle < ready_at) begin
      return 1'b0;
    end
    op = queue.pop_front();
    void'(gaps.pop_front());
    if (gaps.size() != 0) begin
      ready_at = env.cycle + gaps[0];
    end
    issued.push_back(op);
    results.push_back('0);
    answered.push_back(1'b0);
    return 1'b1;
  endfunction

  virtual function void observe(kd_tb_op_t op, line_data_t data);
    foreach (issued[position]) begin
      if (!answered[position] && issued[position] == op) begin
        answered[position] = 1'b1;
        results[position]  = data;
        return;
      end
    end
  endfunction

  // Result of the n-th operation of the given kind, in program order
  function line_data_t result_of(kd_op_e kind, int unsigned number);
    int unsigned seen;
    seen = 0;
    foreach (issued[position]) begin
      if (issued[position].op == kind) begin
        if (seen == number) begin
          if (!answered[position]) begin
            env.fail($sformatf("%s got no data", op_name(issued[position])));
          end
          return results[position];
        end
        seen++;
      end
    end
    env.fail($sformatf("no operation %0d of kind %s", number, kind.name()));
    return '0;
  endfunction

  function amo_data_t old_of(int unsigned number);
    kd_tb_op_t   op;
    int unsigned seen;
    seen = 0;
    foreach (issued[position]) begin
      if (issued[position].op == OP_ATOMIC) begin
        if (seen == number) begin
          op = issued[position];
          return amo_extract(result_of(OP_ATOMIC, number), op.be, op.size);
        end
        seen++;
      end
    end
    return '0;
  endfunction

  function int unsigned unanswered();
    unanswered = 0;
    foreach (answered[position]) begin
      unanswered += !answered[position] && issued[position].op != OP_FENCE;
    end
  endfunction

endclass

// --------------------------------------------------------------------------
// Port monitors
// --------------------------------------------------------------------------

localparam int unsigned AtomicWriteIds = 1 << AXI_WID_W;
localparam int unsigned HoldLatency = 600;

int         atomic_aw_cycle   [line_addr_t];
int         atomic_b_cycle    [line_addr_t];
int         atomic_far_cycle  [line_addr_t];
int         atomic_far_count  [line_addr_t];
int         atomic_taken_cycle[line_addr_t];
line_addr_t atomic_write_line [     SLICES] [AtomicWriteIds];

always @(posedge clk_i) begin
  line_addr_t line;
  if (rst_ni) begin
    for (int slice = 0; slice < SLICES; slice++) begin
      if (aw_valid[slice] && aw_ready[slice]) begin
        line                                   = line_addr_t'(aw[slice].addr >> OFFSET_W);
        atomic_aw_cycle[line]                  = env.cycle;
        atomic_write_line[slice][aw[slice].id] = line;
      end
      if (b_valid[slice] && b_ready[slice]) begin
        atomic_b_cycle[atomic_write_line[slice][b[slice].id]] = env.cycle;
      end
      if (far_req_valid[slice] && far_req_ready[slice]) begin
        line                   = line_addr_t'(far_req[slice].addr >> OFFSET_W);
        atomic_far_cycle[line] = env.cycle;
        atomic_far_count[line] = atomic_far_count.exists(line) ? atomic_far_count[line] + 1 : 1;
      end
    end
    for (int core = 0; core < CORES; core++) begin
      if (core_req_valid[core] && core_req_ready[core] && core_req[core].op == OP_ATOMIC) begin
        atomic_taken_cycle[core_req[core].addr] = env.cycle;
      end
    end
  end
end

// --------------------------------------------------------------------------
// Helpers
// --------------------------------------------------------------------------

function automatic amo_data_t pattern_word(line_addr_t line, byte_mask_t be, kd_amo_size_e size);
  return amo_extract(kd_ref_memory::pattern(line), be, size);
endfunction

function automatic line_data_t with_word(line_data_t line, kd_tb_op_t op, amo_data_t word);
  return merged(line, op.be, amo_place(word, op.be, op.size));
endfunction

function automatic amo_data_t result_for(kd_tb_op_t op, amo_data_t old);
  return amo_result(op.amo, op.size, old, amo_extract(op.data, op.be, op.size), op.compare);
endfunction

function automatic void expect_word(string what, amo_data_t seen, amo_data_t expected);
  directed_checks++;
  if (seen != expected) begin
    env.fail($sformatf("%s: 0x%016h, expected 0x%016h", what, seen, expected));
  end
endfunction

task automatic run_trace(int unsigned core, kd_tb_trace_stream trace);
  env.streams[core] = trace;
  settle();
endtask

// Stores to enough other lines of a line's set that the line is evicted
function automatic void add_evictions(kd_tb_trace_stream trace, line_addr_t line,
                                      int unsigned first_tag, int unsigned count,
                                      kd_tb_random random);
  for (int unsigned tag = 0; tag < count; tag++) begin
    trace.add(store_op(
              line_in_set(
                  slice_of_line(line), set_of_line(line), 64'h5_0000 + 64'(first_tag + tag)
              ),
              SCOPE_DEV,
              random.store_mask() | byte_mask_t'(1),
              random.line_data()
              ), int'(random.below(4)));
  end
endfunction

// Waits for the first AXI read or write of a line
task automatic wait_for(bit write, line_addr_t line, int unsigned limit);
  int started;
  started = env.cycle;
  while (write ? !atomic_aw_cycle.exists(
      line
  ) : !directed_reads.exists(
      line
  )) begin
    @(negedge clk_i);
    if (env.cycle - started > int'(limit)) begin
      env.fail($sformatf(
               "no AXI %s of line 0x%09h within %0d cycles", write ? "write" : "read", line, limit
               ));
    end
  end
endtask

function automatic bit listed(int unsigned value, int unsigned values[$]);
  foreach (values[position]) begin
    if (values[position] == value) begin
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

function automatic logic [APB_ADDR_W-1:0] slice_counter(int unsigned slice,
                                                        logic [APB_ADDR_W-1:0] offset);
  return CSR_SLICE_BASE + APB_ADDR_W'(slice) * CSR_SLICE_STRIDE + offset;
endfunction

task automatic read_register(logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data);
  logic slverr;
  apb_read(addr, data, slverr);
  if (slverr) begin
    env.fail($sformatf("APB read of 0x%03h ended with PSLVERR", addr));
  end
endtask

// --------------------------------------------------------------------------
// Every operation and size
// --------------------------------------------------------------------------

// A known word is stored, changed by one atomic and read back. Operands
// and old values differ in sign half of the time, which separates the
// signed and unsigned compares.
task automatic test_atomic_ops();
  kd_tb_random       random;
  kd_tb_trace_stream trace;
  kd_tb_op_t         atomic;
  line_addr_t        line;
  amo_data_t         initial_word;
  amo_data_t         compare;
  line_data_t        expected;
  kd_scope_e         scope;
  int unsigned       number;
  int unsigned       core;
  int unsigned       word;

  random = random_for(30);
  number = 0;
  foreach (LoadScopes[scope_index]) begin
    scope = LoadScopes[scope_index];
    for (int amo = 0; amo < 10; amo++) begin
      for (int size = 0; size < 2; size++) begin
        line = fresh_line(600 + number);
        core = number % CORES;
        word = random.below((size == 1) ? 8 : 16);
        initial_word = random.next64();
        compare = random.chance(50) ? initial_word : random.next64();
        atomic = atomic_op(line, scope, kd_amo_e'(amo), kd_amo_size_e'(size), word, random.next64(),
                           compare);
        initial_word &= amo_size_mask(atomic.size);

        trace = new();
        trace.add(store_op(
                  line, SCOPE_DEV, atomic.be, amo_place(initial_word, atomic.be, atomic.size)));
        trace.add(atomic);
        trace.add(load_op(line, SCOPE_DEV));
        run_trace(core, trace);

        expected =
            with_word(kd_ref_memory::pattern(line), atomic, result_for(atomic, initial_word));
        expect_word({op_name(atomic), ", old value"}, trace.old_of(0), initial_word);
        expect_line({op_name(atomic), ", load after it"}, line, trace.result_of(OP_LOAD, 0),
                    expected);
        number++;
      end
    end
  end
  require("atomics answered", env.atomics_answered, number);
  require("far requests", env.far_requests, number / 3);
endtask

// --------------------------------------------------------------------------
// Device atomic on another core's dirty bytes
// --------------------------------------------------------------------------

// Core 1 leaves some bytes of the line dirty in the L2, covering the word
// fully, partly or not at all. The line is present and full in half of the
// rounds, where the atomic must be performed without a memory read.
task automatic test_atomic_dirty_hit(int unsigned rounds);
  kd_tb_random       random;
  kd_tb_trace_stream trace;
  kd_tb_op_t         atomic;
  line_addr_t        line;
  line_data_t        current;
  line_data_t        seen;
  byte_mask_t        mask;
  line_data_t        data;
  bit                present;
  int unsigned       reads_before;
  int unsigned       hits;
  int unsigned       other;

  random = random_for(31);
  hits   = 0;
  other  = (CORES > 1) ? 1 : 0;
  for (int unsigned round = 0; round < rounds; round++) begin
    line = fresh_line(700 + round);
    current = kd_ref_memory::pattern(line);
    present = round % 2 == 0;
    atomic = atomic_op(
        line,
        (round % 4 < 2) ? SCOPE_DEV : SCOPE_WG,
        kd_amo_e'(random.below(
            10
        )),
        kd_amo_size_e'(random.below(
            2
        )),
        0,
        random.next64(),
        random.next64()
    );
    atomic.be = atomic.be << ((atomic.size == AMO_SIZE_64 ? 8 : 4) * random.below(4));
    atomic.data = amo_place(random.next64(), atomic.be, atomic.size);

    if (present) begin
      load_line(other, line, SCOPE_DEV, seen);
      expect_line("device load before the stores", line, seen, current);
    end
    case (round % 3)
      0:       mask = random.store_mask() | atomic.be;
      1:       mask = (random.store_mask() & ~atomic.be) | (atomic.be & (atomic.be << 1));
      default: mask = random.store_mask() & ~atomic.be;
    endcase
    mask |= byte_mask_t'(1) << amo_offset(~atomic.be);
    data = random.line_data();
    store_line(other, line, SCOPE_DEV, mask, data);
    current      = merged(current, mask, data);
    reads_before = directed_reads.exists(line) ? directed_reads[line] : 0;

    trace        = new();
    trace.add(atomic);
    trace.add(load_op(line, SCOPE_DEV));
    run_trace(0, trace);
    expect_word({op_name(atomic), ", old value"}, trace.old_of(0), amo_extract(
                current, atomic.be, atomic.size));
    current = with_word(current, atomic, result_for(atomic, trace.old_of(0)));
    expect_line("device load after the atomic", line, trace.result_of(OP_LOAD, 0), current);
    if (present) begin
      hits += (directed_reads.exists(line) ? directed_reads[line] : 0) == reads_before;
    end
    read_back(CORES - 1, line, current, $sformatf("dirty-hit round %0d", round));
  end
  $display("[%0d] %0d of %0d atomics on a present line needed no memory read", env.cycle, hits,
           (rounds + 1) / 2);
  expect_count("atomics on a present line served without a read", hits, (rounds + 1) / 2);
  require("atomics answered", env.atomics_answered, rounds);
endtask

// --------------------------------------------------------------------------
// Atomic on a line held in the L1
// --------------------------------------------------------------------------

// Core 0 holds the line in its L1 from a workgroup load. Its own atomic must
// remove the copy, so its next workgroup load sees the result.
task automatic test_atomic_l1_copy(int unsigned rounds);
  kd_tb_random       random;
  kd_tb_trace_stream trace;
  kd_tb_op_t         atomic;
  line_addr_t        line;
  line_data_t        current;
  line_data_t        seen;
  kd_scope_e         scope;

  random = random_for(41);
  for (int unsigned round = 0; round < rounds; round++) begin
    line = fresh_line(1500 + round);
    current = kd_ref_memory::pattern(line);
    scope = LoadScopes[round%3];
    atomic = atomic_op(
        line,
        scope,
        kd_amo_e'(random.below(
            10
        )),
        kd_amo_size_e'(random.below(
            2
        )),
        random.below(
            2
        ),
        random.next64(),
        random.next64()
    );
    load_line(0, line, SCOPE_WG, seen);
    expect_line("workgroup load that fills the L1", line, seen, current);

    trace = new();
    trace.add(atomic);
    trace.add(load_op(line, SCOPE_WG), int'(random.below(3)));
    run_trace(0, trace);
    expect_word({op_name(atomic), ", old value"}, trace.old_of(0), amo_extract(
                current, atomic.be, atomic.size));
    current = with_word(current, atomic, result_for(atomic, trace.old_of(0)));
    expect_line("workgroup load after the atomic", line, trace.result_of(OP_LOAD, 0), current);
  end
  require("atomics answered", env.atomics_answered, rounds);
endtask

// --------------------------------------------------------------------------
// Exact counters
// --------------------------------------------------------------------------

// The old values of increments by one form one chain, so each value from
// the start to the end is returned exactly once
function automatic void check_chain(string what, amo_data_t olds[$], amo_data_t start,
                                    amo_data_t final_word, kd_amo_size_e size);
  bit          seen   [amo_data_t];
  amo_data_t   offset;
  int unsigned total;
  total = olds.size();
  foreach (olds[position]) begin
    offset = (olds[position] - start) & amo_size_mask(size);
    if (offset >= amo_data_t'(total)) begin
      env.fail($sformatf(
               "%s: old value 0x%016h outside the chain from 0x%016h", what, olds[position], start
               ));
    end
    if (seen.exists(offset)) begin
      env.fail($sformatf("%s: old value 0x%016h returned twice", what, olds[position]));
    end
    seen[offset] = 1'b1;
  end
  expect_word({what, ", final word"}, final_word, (start + amo_data_t'(total)) & amo_size_mask(size
              ));
  $display("[%0d] %s: %0d increments form one chain", env.cycle, what, total);
endfunction

// Every core adds one to the same word at device and workgroup scope
task automatic test_atomic_counter(int unsigned increments);
  kd_tb_random       random;
  kd_tb_trace_stream traces    [CORES];
  kd_tb_op_t         increment;
  line_addr_t        line;
  amo_data_t         olds      [    $];
  amo_data_t         start;
  line_data_t        seen;

  random = random_for(32);
  for (int size = 0; size < 2; size++) begin
    line = fresh_line(800 + size);
    start = pattern_word(line, (size == 1) ? byte_mask_t'(8'hff) : byte_mask_t'(4'hf),
                         kd_amo_size_e'(size));
    olds.delete();
    for (int unsigned core = 0; core < CORES; core++) begin
      traces[core] = new(env.cycle + int'(random.below(20)));
      for (int unsigned count = 0; count < increments; count++) begin
        increment = atomic_op(line, random.chance(25) ? SCOPE_WG : SCOPE_DEV, AMO_ADD,
                              kd_amo_size_e'(size), 0, 1);
        traces[core].add(increment, int'(random.below(6)));
      end
      env.streams[core] = traces[core];
    end
    settle();
    for (int unsigned core = 0; core < CORES; core++) begin
      for (int unsigned count = 0; count < increments; count++) begin
        olds.push_back(traces[core].old_of(count));
      end
    end
    load_line(0, line, SCOPE_DEV, seen);
    check_chain($sformatf("%0d-bit device counter", size ? 64 : 32), olds, start, amo_extract(
                seen, (size == 1) ? byte_mask_t'(8'hff) : byte_mask_t'(4'hf), kd_amo_size_e'(size)),
                kd_amo_size_e'(size));
  end
  require("atomics answered", env.atomics_answered, 2 * CORES * increments);
endtask

// The host and two cores increment word 0 with system atomics while the
// line's other bytes are dirty in the L2. Stores to the line's set evict
// it, and releases of the given scope write it back.
task automatic test_sys_atomic_counter(int unsigned increments, int unsigned host_increments,
                                       kd_scope_e release_scope);
  kd_tb_random       random;
  kd_tb_trace_stream traces    [2];
  kd_tb_trace_stream last;
  kd_tb_op_t         increment;
  line_addr_t        line;
  amo_data_t         olds      [$];
  amo_data_t         start;
  amo_data_t         old;
  line_data_t        contents;
  int unsigned       cores     [2];
  int unsigned       host_done;
  int unsigned       evictions;

  random   = random_for(33);
  line     = fresh_line(810);
  start    = pattern_word(line, byte_mask_t'(8'hff), AMO_SIZE_64);
  cores[0] = 0;
  cores[1] = CORES - 1;
  store_line(cores[1], line, SCOPE_DEV, byte_mask_t'(64'hff00), random.line_data());

  evictions = 0;
  for (int unsigned thread = 0; thread < 2; thread++) begin
    traces[thread] = new(env.cycle + int'(random.below(30)));
    for (int unsigned count = 0; count < increments; count++) begin
      increment = atomic_op(line, SCOPE_SYS, AMO_ADD, AMO_SIZE_64, 0, 1);
      traces[thread].add(increment, int'(random.below(40)));
      case ((thread == 0 && count == 0) ? 0 : random.below(
          6
      ))
        0: begin
          add_evictions(traces[thread], line, 100 * thread + 10 * count, L2_WAYS + 2, random);
          evictions++;
        end
        1:       traces[thread].add(fence_op(FENCE_REL, release_scope), int'(random.below(10)));
        2: begin
          traces[thread].add(
              store_op(line, SCOPE_DEV, byte_mask_t'(64'hff00) & random.next64(), random.line_data()
              ), int'(random.below(10)));
        end
        default: ;
      endcase
    end
    traces[thread].add(fence_op(FENCE_REL, release_scope));
  end

  olds.delete();
  host_done             = 0;
  env.streams[cores[0]] = traces[0];
  env.streams[cores[1]] = traces[1];
  while (!env.idle() || host_done < host_increments) begin
    repeat (20 + random.below(60)) @(negedge clk_i);
    if (host_done < host_increments) begin
      contents = env.memory.read(line);
      old      = amo_extract(contents, byte_mask_t'(8'hff), AMO_SIZE_64);
      olds.push_back(old);
      env.model.host_write(line, line_data_t'(old + 1), byte_mask_t'(8'hff), env.cycle);
      host_done++;
    end
  end
  settle();

  for (int unsigned thread = 0; thread < 2; thread++) begin
    for (int unsigned count = 0; count < increments; count++) begin
      olds.push_back(traces[thread].old_of(count));
    end
  end
  check_chain("memory word after the system atomics", olds, start, amo_extract(
              env.memory.read(line), byte_mask_t'(8'hff), AMO_SIZE_64), AMO_SIZE_64);

  // A device load may keep a copy from before the last host increment, so
  // the end value is read with a system atomic
  last = new();
  last.add(atomic_op(line, SCOPE_SYS, AMO_ADD, AMO_SIZE_64, 0, 0));
  run_trace(0, last);
  expect_word("system add of zero after the increments", last.old_of(0),
              start + amo_data_t'(olds.size()));
  require("evicting store groups", evictions, 1);
  require("far requests", env.far_requests, 2 * increments);
endtask

// --------------------------------------------------------------------------
// Far atomic behind a write-back
// --------------------------------------------------------------------------

// The stored word is evicted while memory answers writes only after
// HoldLatency cycles, and a system atomic to it must wait for the B response
task automatic test_far_after_writeback(int unsigned rounds);
  kd_tb_random       random;
  kd_tb_trace_stream trace;
  kd_tb_op_t         atomic;
  line_addr_t        line;
  amo_data_t         stored;
  int unsigned       other;
  int unsigned       overlapped;

  random     = random_for(34);
  other      = (CORES > 1) ? 1 : 0;
  overlapped = 0;
  for (int unsigned round = 0; round < rounds; round++) begin
    line = fresh_line(820 + round);
    stored = random.next64();
    atomic = atomic_op(
        line,
        SCOPE_SYS,
        (round % 2 == 0) ? AMO_ADD : kd_amo_e'(random.below(
            10
        )),
        (round % 3 == 2) ? AMO_SIZE_32 : AMO_SIZE_64,
        0,
        1,
        random.next64()
    );
    stored &= amo_size_mask(atomic.size);
    store_line(0, line, SCOPE_DEV, atomic.be, amo_place(stored, atomic.be, atomic.size));

    env.latency = HoldLatency;
    trace       = new();
    add_evictions(trace, line, 1000 * round, 2 * L2_WAYS, random);
    env.streams[other] = trace;
    wait_for(1'b1, line, 4000);
    env.latency = NormalLatency;

    trace       = new();
    trace.add(atomic);
    trace.add(load_op(line, SCOPE_DEV));
    env.streams[0] = trace;
    settle();

    expect_word({op_name(atomic), ", old value"}, trace.old_of(0), stored);
    expect_word("memory word after the far atomic", amo_extract(
                env.memory.read(line), atomic.be, atomic.size), result_for(atomic, stored));
    expect_word("device load after the far atomic", amo_extract(
                trace.result_of(OP_LOAD, 0), atomic.be, atomic.size), result_for(atomic, stored));
    if (!atomic_far_cycle.exists(line) || atomic_far_cycle[line] <= atomic_b_cycle[line]) begin
      env.fail($sformatf("far request of line 0x%09h did not follow the B response", line));
    end
    overlapped += atomic_taken_cycle[line] < atomic_b_cycle[line];
    $display("[%0d] round %0d: atomic taken %0d, B %0d, far request %0d", env.cycle, round,
             atomic_taken_cycle[line], atomic_b_cycle[line], atomic_far_cycle[line]);
  end
  require("atomics taken before the B response", overlapped, rounds);
endtask

// --------------------------------------------------------------------------
// Atomics and stores behind one miss
// --------------------------------------------------------------------------

// With the line's read answered only after HoldLatency cycles, two adds, a
// compare-and-swap, a store of the next word and a load all wait in one MSHR
task automatic test_atomic_target_chain(int unsigned rounds);
  kd_tb_random       random;
  kd_tb_trace_stream trace;
  kd_tb_op_t         first;
  kd_tb_op_t         second;
  kd_tb_op_t         swap;
  line_addr_t        line;
  kd_amo_size_e      size;
  kd_scope_e         scope;
  amo_data_t         start;
  amo_data_t         sum;
  amo_data_t         swapped;
  byte_mask_t        next_word;
  line_data_t        stored;
  line_data_t        expected;

  random = random_for(35);
  for (int unsigned round = 0; round < rounds; round++) begin
    line        = fresh_line(900 + round);
    size        = (round % 2 == 0) ? AMO_SIZE_64 : AMO_SIZE_32;
    scope       = (round % 4 < 2) ? SCOPE_DEV : SCOPE_WG;
    first       = atomic_op(line, scope, AMO_ADD, size, 0, random.next64());
    second      = atomic_op(line, scope, AMO_ADD, size, 0, random.next64());
    start       = amo_extract(kd_ref_memory::pattern(line), first.be, size);
    sum         = result_for(second, result_for(first, start));
    swapped     = random.next64() & amo_size_mask(size);
    swap        = atomic_op(line, scope, AMO_CAS, size, 0, swapped, sum);
    next_word   = first.be << ((size == AMO_SIZE_64) ? 8 : 4);
    stored      = random.line_data();

    env.latency = HoldLatency;
    trace       = new();
    trace.add(first);
    trace.add(second);
    trace.add(swap);
    trace.add(store_op(line, scope, next_word, stored));
    trace.add(load_op(line, SCOPE_DEV));
    env.streams[0] = trace;
    wait_for(1'b0, line, 200);
    env.latency = NormalLatency;
    settle();

    expect_word("first add, old value", trace.old_of(0), start);
    expect_word("second add, old value", trace.old_of(1), result_for(first, start));
    expect_word("compare-and-swap, old value", trace.old_of(2), sum);
    expected = merged(with_word(kd_ref_memory::pattern(line), swap, swapped), next_word, stored);
    expect_line("load behind the chain", line, trace.result_of(OP_LOAD, 0), expected);
    read_back(CORES - 1, line, expected, $sformatf("target chain round %0d", round));
  end
endtask

// A system acquire clears the MSHR's current bit while a device add and a
// store wait for the delayed read
task automatic test_acquire_during_fill_targets(int unsigned rounds);
  kd_tb_random       random;
  kd_tb_trace_stream trace;
  kd_tb_op_t         add;
  line_addr_t        line;
  amo_data_t         stored;
  line_data_t        seen;
  int unsigned       other;

  random = random_for(36);
  other  = (CORES > 1) ? 1 : 0;
  for (int unsigned round = 0; round < rounds; round++) begin
    line        = fresh_line(950 + round);
    add         = atomic_op(line, SCOPE_DEV, AMO_ADD, AMO_SIZE_64, 0, random.next64());
    stored      = random.next64();

    env.latency = HoldLatency;
    trace       = new();
    trace.add(add);
    trace.add(store_op(line, SCOPE_DEV, add.be, amo_place(stored, add.be, add.size)));
    env.streams[0] = trace;
    wait_for(1'b0, line, 200);
    repeat (2 + random.below(20)) @(negedge clk_i);
    set_queue(other, '{fence_op(FENCE_ACQ, SCOPE_SYS)});
    env.latency = NormalLatency;
    settle();

    expect_word("device add, old value", trace.old_of(0), pattern_word(line, add.be, add.size));
    load_line(other, line, SCOPE_DEV, seen);
    expect_word("word after the store behind the add", amo_extract(seen, add.be, add.size), stored);
  end
endtask

// A store joins a system load whose read is delayed, and a system acquire of
// another core clears the entry's current bit before the data returns. The
// host writes byte 8 after the read was issued, so a second system load must
// read the line again.
task automatic test_refetch_after_join(int unsigned rounds);
  kd_tb_random       random;
  kd_tb_trace_stream trace;
  line_addr_t        line;
  line_data_t        current;
  line_data_t        stored;
  line_data_t        host;
  line_data_t        seen;
  int unsigned       other;

  random = random_for(42);
  other  = (CORES > 1) ? 1 : 0;
  for (int unsigned round = 0; round < rounds; round++) begin
    line        = fresh_line(1600 + round);
    current     = kd_ref_memory::pattern(line);
    stored      = random.line_data();
    host        = random.line_data();

    env.latency = HoldLatency;
    trace       = new();
    trace.add(load_op(line, SCOPE_SYS));
    trace.add(store_op(line, SCOPE_DEV, byte_mask_t'(1), stored));
    env.streams[0] = trace;
    wait_for(1'b0, line, 200);
    repeat (20) @(negedge clk_i);
    env.model.host_write(line, host, byte_mask_t'(1 << 8), env.cycle);
    set_queue(other, '{fence_op(FENCE_ACQ, SCOPE_SYS)});
    env.latency = NormalLatency;
    settle();

    expect_line("system load ahead of the store", line, trace.result_of(OP_LOAD, 0), current);
    current = merged(merged(current, byte_mask_t'(1), stored), byte_mask_t'(1 << 8), host);
    load_line(0, line, SCOPE_SYS, seen);
    expect_line("system load after the acquire", line, seen, current);
  end
endtask

// --------------------------------------------------------------------------
// System load behind a workgroup copy
// --------------------------------------------------------------------------

localparam int unsigned HoldCycles = 400;

// Slice HITS and MISSES together count every core request that reaches a
// slice, so a load answered by the L1 leaves their sum unchanged. This is
// the only view of the crossbar request that the ports give.
task automatic slice_requests(output longint unsigned total);
  logic [APB_DATA_W-1:0] value;
  total = 0;
  for (int unsigned slice = 0; slice < SLICES; slice++) begin
    read_register(slice_counter(slice, CSR_SLICE_HITS), value);
    total += value;
    read_register(slice_counter(slice, CSR_SLICE_MISSES), value);
    total += value;
  end
endtask

// Runs a list on core 0. The line's held B response is freed once the list
// has waited HoldCycles, because a request may rightly wait for it.
task automatic run_holding(line_addr_t line, kd_tb_op_t ops[$], output kd_tb_record_stream record);
  int started;
  record         = new();
  record.queue   = ops;
  env.streams[0] = record;
  started        = env.cycle;
  do begin
    @(negedge clk_i);
    if (env.hold_writes.exists(line) && env.cycle - started > int'(HoldCycles)) begin
      env.hold_writes.delete(line);
      $display("[%0d] B response of line 0x%09h freed after %0d cycles", env.cycle, line,
               HoldCycles);
    end
  end while (!env.idle());
endtask

// One load from core 0, checked for whether it reached a slice
task automatic counted_load(line_addr_t line, kd_scope_e scope, int unsigned reached,
                            output line_data_t data);
  kd_tb_record_stream record;
  longint unsigned    requests_before;
  longint unsigned    requests_after;
  slice_requests(requests_before);
  run_holding(line, '{load_op(line, scope)}, record);
  repeat (CounterDelay) @(negedge clk_i);
  slice_requests(requests_after);
  expect_count($sformatf("%s load of line 0x%09h, requests reaching a slice", scope.name(), line),
               int'(requests_after - requests_before), int'(reached));
  if (record.answers.size() != 1) begin
    env.fail($sformatf("%s load of line 0x%09h gave no data", scope.name(), line));
  end
  data = record.answers[0];
endtask

// A device atomic leaves word 0 dirty and the line not S. The line is
// evicted with its B response held, so a workgroup load after the system
// acquire may be answered from the write-back entry with the old byte 8 and
// fill the L1. Device and system loads must still go to the slice, and the
// system load must return the host's byte 8.
task automatic test_l1_sys_load_non_s(int unsigned rounds);
  kd_tb_random        random;
  kd_tb_trace_stream  trace;
  kd_tb_record_stream record;
  kd_tb_op_t          atomic;
  line_addr_t         line;
  line_data_t         current;
  line_data_t         host_data;
  line_data_t         seen;
  byte_mask_t         host_byte;
  byte_mask_t         others;
  int unsigned        other;
  int unsigned        held_loads;
  int                 waited;

  random     = random_for(43);
  other      = CORES - 1;
  host_byte  = byte_mask_t'(1) << 8;
  others     = ~host_byte;
  held_loads = 0;
  for (int unsigned round = 0; round < rounds; round++) begin
    line = fresh_line(1700 + round);
    current = kd_ref_memory::pattern(line);
    atomic = atomic_op(
        line,
        SCOPE_DEV,
        (round % 2 == 0) ? AMO_ADD : AMO_XCHG,
        AMO_SIZE_64,
        0,
        random.next64() | 64'h1
    );

    // Device atomic on word 0
    trace = new();
    trace.add(atomic);
    run_trace(0, trace);
    expect_word({op_name(atomic), ", old value"}, trace.old_of(0), amo_extract(
                current, atomic.be, atomic.size));
    current               = with_word(current, atomic, result_for(atomic, trace.old_of(0)));

    // Eviction with the B response held
    env.hold_writes[line] = 1'b1;
    evict_line(other, line, 40 + round);

    // Host byte 8, always different from the pattern
    host_data         = random.line_data();
    host_data[8*8+:8] = byte_at(current, 8) ^ 8'(1 + random.below(255));
    host_write(line, host_byte, host_data);

    // Acquire, workgroup miss and workgroup hit
    run_holding(line, '{fence_op(FENCE_ACQ, SCOPE_SYS)}, record);
    counted_load(line, SCOPE_WG, 1, seen);
    expect_bytes("workgroup load after the acquire", line, seen, others, current);
    counted_load(line, SCOPE_WG, 0, seen);
    expect_bytes("workgroup load from the L1", line, seen, others, current);

    // In odd rounds a device load bypasses the copy and removes it
    if (round % 2 == 1) begin
      counted_load(line, SCOPE_DEV, 1, seen);
      expect_bytes("device load behind the L1 copy", line, seen, others, current);
      counted_load(line, SCOPE_WG, 1, seen);
      expect_bytes("workgroup load after the device load", line, seen, others, current);
      counted_load(line, SCOPE_WG, 0, seen);
      expect_bytes("workgroup load from the refilled L1", line, seen, others, current);
    end

    current = merged(current, host_byte, host_data);
    held_loads += env.hold_writes.exists(line);
    counted_load(line, SCOPE_SYS, 1, seen);
    expect_line("system load behind the L1 copy", line, seen, current);
    counted_load(line, SCOPE_WG, 1, seen);
    expect_bytes("workgroup load after the system load", line, seen, others, current);

    // The write-back carries word 0 only
    env.hold_writes.delete(line);
    waited = 0;
    while (!atomic_b_cycle.exists(
        line
    )) begin
      @(negedge clk_i);
      if (++waited > 2000) begin
        env.fail($sformatf("no B response for line 0x%09h within 2000 cycles", line));
      end
    end
    expect_line("memory after the write-back", line, env.memory.read(line), current);
  end
  $display("[%0d] %0d of %0d system loads issued with the B response still held", env.cycle,
           held_loads, rounds);
  require("directed checks", longint'(directed_checks + acquire_checks),
          longint'(10 * rounds + 6 * (rounds / 2)));
endtask

// --------------------------------------------------------------------------
// System atomic with a load right behind it
// --------------------------------------------------------------------------

task automatic test_sys_atomic_then_load(int unsigned rounds);
  kd_tb_random       random;
  kd_tb_trace_stream trace;
  kd_tb_op_t         atomic;
  line_addr_t        line;
  line_data_t        current;
  line_data_t        seen;
  line_data_t        data;

  random = random_for(37);
  for (int unsigned round = 0; round < rounds; round++) begin
    line = fresh_line(1000 + round);
    current = kd_ref_memory::pattern(line);
    atomic = atomic_op(
        line,
        SCOPE_SYS,
        kd_amo_e'(round % 10),
        kd_amo_size_e'(random.below(
            2
        )),
        0,
        random.next64(),
        random.chance(
            50
        ) ? pattern_word(
            line, byte_mask_t'(8'hff), AMO_SIZE_64) : random.next64()
    );
    if (round % 2 == 1) begin
      load_line(0, line, SCOPE_DEV, seen);
    end
    data  = random.line_data();
    trace = new();
    trace.add(store_op(line, SCOPE_DEV, byte_mask_t'(1 << 8), data));
    trace.add(atomic);
    trace.add(load_op(line, SCOPE_DEV));
    run_trace(0, trace);

    current = merged(current, byte_mask_t'(1 << 8), data);
    expect_word({op_name(atomic), ", old value"}, trace.old_of(0), amo_extract(
                current, atomic.be, atomic.size));
    current = with_word(current, atomic, result_for(atomic, trace.old_of(0)));
    expect_line("device load right behind the system atomic", line, trace.result_of(OP_LOAD, 0),
                current);
    read_back(CORES - 1, line, current, $sformatf("system atomic round %0d", round));
  end
endtask

// --------------------------------------------------------------------------
// System atomic over two equal stores
// --------------------------------------------------------------------------

// Two system stores give the word one value, so the write-back before the
// far request matches both of them. The far atomic then replaces the word in
// memory, and device stores and loads of the line follow until the model
// prunes the atomic's record. The system release that ends each round must
// accept the atomic's result in memory for the two stores.
task automatic test_far_atomic_twin_stores(int unsigned rounds);
  kd_tb_random       random;
  kd_tb_trace_stream trace;
  kd_tb_op_t         atomic;
  line_addr_t        line;
  line_data_t        twin;
  amo_data_t         stored;
  amo_data_t         later;

  random = random_for(63);
  for (int unsigned round = 0; round < rounds; round++) begin
    line   = fresh_line(1100 + round);
    atomic = atomic_op(line, SCOPE_SYS, AMO_ADD, AMO_SIZE_64, round % 8, random.next64() | 1);
    twin   = random.line_data();
    stored = amo_extract(twin, atomic.be, atomic.size);

    trace  = new();
    trace.add(store_op(line, SCOPE_SYS, atomic.be, twin));
    trace.add(store_op(line, SCOPE_SYS, atomic.be, twin));
    trace.add(atomic);
    run_trace(0, trace);
    expect_word({op_name(atomic), ", old value"}, trace.old_of(0), stored);
    expect_word("memory word after the far atomic", amo_extract(
                env.memory.read(line), atomic.be, atomic.size), result_for(atomic, stored));

    // No later store may carry the result, or it would explain memory
    trace = new();
    for (int unsigned step = 0; step < 2 * kd_ref_pkg::PRUNE_LENGTH; step++) begin
      later = ~result_for(atomic, stored) ^ {8{8'(step)}};
      trace.add(store_op(line, SCOPE_DEV, atomic.be, amo_place(later, atomic.be, atomic.size)));
      trace.add(load_op(line, SCOPE_DEV));
    end
    trace.add(fence_op(FENCE_REL, SCOPE_SYS));
    run_trace(0, trace);
  end
endtask

// --------------------------------------------------------------------------
// Errors
// --------------------------------------------------------------------------

// Every far atomic fails first, one at a time, so the first error logged is
// known. Mixed traffic with some failing far atomics follows.
task automatic test_far_errors(int unsigned requests);
  kd_tb_random                        random;
  kd_tb_trace_stream                  trace;
  kd_tb_op_t                          atomic;
  line_addr_t                         lines       [$];
  line_addr_t                         shared      [$];
  line_addr_t                         inputs      [$];
  line_addr_t                         audit_lines [$];
  line_data_t                         seen;
  logic              [APB_DATA_W-1:0] status;
  logic              [APB_DATA_W-1:0] addr_low;
  logic              [APB_DATA_W-1:0] addr_high;
  paddr_t                             first_error;

  random = random_for(38);
  read_register(CSR_ERR_STATUS, status);
  expect_count("ERR_STATUS before the errors", int'(status), 0);

  env.far_error_percent = 100;
  for (int unsigned count = 0; count < 2 * SLICES; count++) begin
    lines.push_back(fresh_line(1100 + count));
    atomic = atomic_op(
        lines[count],
        SCOPE_SYS,
        kd_amo_e'(random.below(
            10
        )),
        kd_amo_size_e'(random.below(
            2
        )),
        0,
        random.next64(),
        random.next64()
    );
    trace = new();
    trace.add(atomic);
    run_trace(count % CORES, trace);
    expect_count({op_name(atomic), ", error answers"}, trace.unanswered(), 1);
  end
  first_error = {lines[0], OFFSET_W'(0)};
  repeat (8) @(negedge clk_i);
  read_register(CSR_ERR_STATUS, status);
  read_register(CSR_ERR_ADDR_LO, addr_low);
  read_register(CSR_ERR_ADDR_HI, addr_high);
  $display("[%0d] ERR_STATUS 0x%08h, ERR_ADDR 0x%02h_%08h, kind %0d", env.cycle, status,
           addr_high[7:0], addr_low, addr_high[10:8]);
  expect_count("ERR_STATUS after far errors", int'(status), 1 << ERR_FAR);
  expect_count("ERR_ADDR_LO", int'(addr_low), int'(first_error[31:0]));
  expect_count("ERR_ADDR_HI address", int'(addr_high[7:0]), int'(first_error[39:32]));
  expect_count("ERR_ADDR_HI kind", int'(addr_high[10:8]), int'(ERR_FAR));
  expect_count("error answers", int'(env.atomic_errors), int'(2 * SLICES));

  // A failed far atomic leaves memory alone
  foreach (lines[position]) begin
    load_line(0, lines[position], SCOPE_DEV, seen);
    expect_line("load after a failed far atomic", lines[position], seen, kd_ref_memory::pattern(
                lines[position]));
  end

  env.far_error_percent = 30;
  env.atomic_percent    = 20;
  shared_lines(random, shared);
  start_mix(shared, inputs, requests, 1200);
  wait_idle("traffic with far errors");
  env.far_error_percent = 0;
  all_lines(shared, audit_lines);
  audit(audit_lines);
  require("far errors in the traffic", env.far_errors, 2 * SLICES + 1);
endtask

// Malformed atomics fail in the core group. Nothing reaches a slice, so no
// memory access, no far request, no count and no logged error follows.
task automatic test_atomic_malformed();
  kd_tb_random                        random;
  kd_tb_trace_stream                  trace;
  kd_tb_op_t                          atomic;
  kd_tb_op_t                          ops          [     $];
  line_addr_t                         line;
  line_data_t                         seen;
  logic              [APB_DATA_W-1:0] counts_before[SLICES] [2];
  logic              [APB_DATA_W-1:0] after;
  logic              [APB_DATA_W-1:0] status;
  longint                             far_before;
  int unsigned                        count;
  kd_scope_e                          scope;

  random = random_for(39);
  for (int unsigned slice = 0; slice < SLICES; slice++) begin
    read_register(slice_counter(slice, CSR_SLICE_HITS), counts_before[slice][0]);
    read_register(slice_counter(slice, CSR_SLICE_MISSES), counts_before[slice][1]);
  end
  far_before = env.far_requests;

  count      = 0;
  for (int scope_number = 0; scope_number < 4; scope_number++) begin
    scope = kd_scope_e'(scope_number);
    line  = fresh_line(1300 + scope_number);
    ops.delete();
    for (int amo = 10; amo < 16; amo++) begin
      atomic     = atomic_op(line, scope, AMO_ADD, kd_amo_size_e'(amo % 2), 0, random.next64());
      atomic.amo = kd_amo_e'(amo);
      ops.push_back(atomic);
    end
    atomic    = atomic_op(line, scope, AMO_ADD, AMO_SIZE_32, 0, 1);
    atomic.be = '0;
    ops.push_back(atomic);
    atomic.be = byte_mask_t'(8'hff);
    ops.push_back(atomic);
    atomic.be = byte_mask_t'(8'h1e);
    ops.push_back(atomic);
    atomic.be = byte_mask_t'(8'hff) << 4;
    ops.push_back(atomic);
    atomic    = atomic_op(line, scope, AMO_ADD, AMO_SIZE_64, 0, 1);
    atomic.be = byte_mask_t'(8'h0f);
    ops.push_back(atomic);
    atomic.be = byte_mask_t'(8'hff) << 4;
    ops.push_back(atomic);
    atomic.be = byte_mask_t'(8'hff) | (byte_mask_t'(8'hff) << 8);
    ops.push_back(atomic);
    if (scope == SCOPE_RSVD) begin
      ops.push_back(atomic_op(line, scope, AMO_XCHG, AMO_SIZE_64, 1, random.next64()));
    end

    trace = new();
    foreach (ops[position]) begin
      if (!atomic_malformed(ops[position])) begin
        env.fail($sformatf("%s is not malformed", op_name(ops[position])));
      end
      trace.add(ops[position], int'(random.below(3)));
      count++;
    end
    run_trace(scope_number % CORES, trace);
  end
  repeat (8) @(negedge clk_i);

  expect_count("malformed atomics answered with err", int'(env.malformed_answered), int'(count));
  expect_count("far requests", int'(env.far_requests - far_before), 0);
  for (int scope_number = 0; scope_number < 4; scope_number++) begin
    line = fresh_line(1300 + scope_number);
    expect_count($sformatf("reads of line 0x%09h", line), directed_reads.exists(line), 0);
    expect_count($sformatf("writes of line 0x%09h", line), atomic_aw_cycle.exists(line), 0);
  end
  for (int unsigned slice = 0; slice < SLICES; slice++) begin
    read_register(slice_counter(slice, CSR_SLICE_HITS), after);
    expect_count($sformatf("slice %0d hits", slice), int'(after), int'(counts_before[slice][0]));
    read_register(slice_counter(slice, CSR_SLICE_MISSES), after);
    expect_count($sformatf("slice %0d misses", slice), int'(after), int'(counts_before[slice][1]));
  end
  read_register(CSR_ERR_STATUS, status);
  expect_count("ERR_STATUS", int'(status), 0);

  // The lines still work
  for (int scope_number = 0; scope_number < 3; scope_number++) begin
    line   = fresh_line(1300 + scope_number);
    atomic = atomic_op(line, kd_scope_e'(scope_number), AMO_ADD, AMO_SIZE_64, 0, 1);
    trace  = new();
    trace.add(atomic);
    trace.add(load_op(line, SCOPE_DEV));
    run_trace(0, trace);
    expect_word("atomic after the malformed ones", trace.old_of(0), pattern_word(
                line, atomic.be, atomic.size));
    seen = with_word(
        kd_ref_memory::pattern(
            line
        ),
        atomic,
        result_for(
            atomic, pattern_word(line, atomic.be, atomic.size))
    );
    expect_line("load after the malformed atomics", line, trace.result_of(OP_LOAD, 0), seen);
  end
endtask

// --------------------------------------------------------------------------
// Reset with atomics in flight
// --------------------------------------------------------------------------

// Far responses are held so that far atomics are in flight at reset. Before
// the reset every core turns to atomics only, so the request held through
// reset, taken in the first cycle of ready, is an atomic.
task automatic test_atomic_reset(int unsigned requests);
  kd_tb_random       random;
  kd_tb_trace_stream traces             [CORES];
  line_addr_t        shared             [    $];
  line_addr_t        inputs             [    $];
  line_addr_t        lines              [    $];
  int unsigned       in_flight;
  int unsigned       presenting_atomics;
  line_addr_t        line;
  kd_scope_e         scope;
  kd_amo_e           amo;

  random                = random_for(40);
  env.atomic_percent    = 30;
  env.far_ready_percent = 30;
  shared_lines(random, shared);
  for (int unsigned round = 0; round < 2; round++) begin
    start_mix(shared, inputs, requests, 1400 + round * 10);
    repeat (requests / 4 + random.below(requests / 4)) @(negedge clk_i);

    // Atomics only from here on
    for (int unsigned core = 0; core < CORES; core++) begin
      traces[core] = new();
      for (int unsigned count = 0; count < 200; count++) begin
        line  = shared[random.below(shared.size())];
        scope = LoadScopes[random.below(3)];
        amo   = kd_amo_e'(random.below(10));
        traces[core].add(
            atomic_op(
            line, scope, amo, AMO_SIZE_64, random.below(8), random.next64(), random.next64()));
      end
      env.streams[core] = traces[core];
    end
    repeat (20) @(negedge clk_i);
    foreach (env.far_hold[slice]) begin
      env.far_hold[slice] = 1'b1;
    end
    repeat (200) @(negedge clk_i);
    if (env.idle()) begin
      env.fail("traffic finished before the reset");
    end

    in_flight          = env.far_done.size();
    presenting_atomics = 0;
    for (int unsigned core = 0; core < CORES; core++) begin
      presenting_atomics += core_req_valid[core] && core_req[core].op == OP_ATOMIC;
    end
    $display("[%0d] reset with %0d far atomics in flight, %0d cores presenting an atomic",
             env.cycle, in_flight, presenting_atomics);
    require("far atomics in flight at reset", in_flight, 1);
    require("cores presenting an atomic at reset", presenting_atomics, 1);

    env.hold_in_reset = 1'b1;
    apply_reset();
    env.hold_in_reset = 1'b0;
    foreach (env.far_hold[slice]) begin
      env.far_hold[slice] = 1'b0;
    end
    wait_idle($sformatf("atomics after reset %0d", round));
  end
  env.atomic_percent    = 0;
  env.far_ready_percent = 100;
  all_lines(shared, lines);
  audit(lines);
  require("atomics answered", env.atomics_answered, CORES * 200);
endtask

// --------------------------------------------------------------------------
// Litmus tests
// --------------------------------------------------------------------------

localparam int unsigned LitmusLines = 8;
localparam int unsigned LitmusSpread = 96;

// Word 0 of each location takes a new value every iteration. A read sees
// the new value (1) or the one before it (0), and anything else fails.
amo_data_t   litmus_current  [line_addr_t];
int unsigned litmus_histogram[string];

function automatic kd_tb_op_t litmus_write(line_addr_t line, amo_data_t value, bit atomic);
  if (atomic) begin
    return atomic_op(line, SCOPE_DEV, AMO_XCHG, AMO_SIZE_64, 0, value);
  end
  return store_op(line, SCOPE_DEV, byte_mask_t'(8'hff), line_data_t'(value));
endfunction

function automatic kd_tb_op_t litmus_read(line_addr_t line, bit atomic);
  if (atomic) begin
    return atomic_op(line, SCOPE_DEV, AMO_OR, AMO_SIZE_64, 0, 0);
  end
  return load_op(line, SCOPE_DEV);
endfunction

function automatic int litmus_outcome(kd_tb_trace_stream trace, int unsigned number,
                                      line_addr_t line, amo_data_t value);
  kd_tb_op_t   op;
  line_data_t  data;
  amo_data_t   seen;
  int unsigned reads;
  reads = 0;
  foreach (trace.issued[position]) begin
    op = trace.issued[position];
    if (op.op == OP_LOAD || (op.op == OP_ATOMIC && op.amo == AMO_OR)) begin
      if (reads == number) begin
        if (!trace.answered[position]) begin
          env.fail($sformatf("litmus %s got no data", op_name(op)));
        end
        data = trace.results[position];
        seen = data[63:0];
        if (seen == value) begin
          return 1;
        end
        if (seen == litmus_current[line]) begin
          return 0;
        end
        env.fail($sformatf(
                 "litmus read of line 0x%09h saw 0x%016h, neither 0x%016h nor 0x%016h",
                 line,
                 seen,
                 value,
                 litmus_current[line]
                 ));
      end
      reads++;
    end
  end
  env.fail("litmus read missing");
  return -1;
endfunction

function automatic void litmus_count(string outcome);
  litmus_histogram[outcome] = litmus_histogram.exists(outcome) ? litmus_histogram[outcome] + 1 : 1;
endfunction

function automatic void litmus_report(string name, string forbidden);
  int unsigned total;
  string       mark;
  total = 0;
  foreach (litmus_histogram[outcome]) begin
    mark = "";
    if (outcome == forbidden) begin
      mark = "  forbidden";
    end
    $display("litmus %s: %s %6d%s", name, outcome, litmus_histogram[outcome], mark);
    total += litmus_histogram[outcome];
  end
  $display("litmus %s: %0d iterations", name, total);
  if (litmus_histogram.exists(forbidden)) begin
    env.fail($sformatf(
             "litmus %s: forbidden outcome %s seen %0d times",
             name,
             forbidden,
             litmus_histogram[forbidden]
             ));
  end
endfunction

// Distinct cores, each its own workgroup
function automatic void litmus_cores(kd_tb_random random, int unsigned count,
                                     ref int unsigned cores[$]);
  int unsigned core;
  cores.delete();
  while (cores.size() < count) begin
    core = random.below(CORES);
    if (!listed(core, cores)) begin
      cores.push_back(core);
    end
  end
endfunction

task automatic litmus_setup(ref line_addr_t lines[$]);
  kd_tb_trace_stream trace;
  line_data_t        data;
  litmus_histogram.delete();
  lines.delete();
  trace = new();
  for (int unsigned number = 0; number < LitmusLines; number++) begin
    lines.push_back(line_in_set(number % SLICES, (40 + number) % L2_SETS, 64'h6_0000 + 64'(number)
                    ));
    data                          = kd_ref_memory::pattern(lines[number]);
    litmus_current[lines[number]] = data[63:0];
    trace.add(load_op(lines[number], SCOPE_DEV));
  end
  run_trace(0, trace);
endtask

function automatic void litmus_pick(kd_tb_random random, line_addr_t lines[$], int unsigned count,
                                    ref line_addr_t picked[$]);
  int unsigned chosen [$];
  int unsigned number;
  picked.delete();
  while (chosen.size() < count) begin
    number = random.below(lines.size());
    if (!listed(number, chosen)) begin
      chosen.push_back(number);
      picked.push_back(lines[number]);
    end
  end
endfunction

function automatic kd_tb_trace_stream litmus_thread(kd_tb_random random, int start);
  kd_tb_trace_stream trace;
  trace = new(start + int'(random.below(LitmusSpread)));
  return trace;
endfunction

// Message passing: data, release, flag against flag, acquire, data
task automatic test_litmus_mp(int unsigned iterations, bit atomics);
  kd_tb_random       random;
  kd_tb_trace_stream writer;
  kd_tb_trace_stream reader;
  line_addr_t        lines      [$];
  line_addr_t        picked     [$];
  int unsigned       cores      [$];
  amo_data_t         data_value;
  amo_data_t         flag_value;
  int                flag_seen;
  int                data_seen;
  int                start;

  random = random_for(50);
  litmus_setup(lines);
  for (int unsigned iteration = 0; iteration < iterations; iteration++) begin
    litmus_pick(random, lines, 2, picked);
    litmus_cores(random, 2, cores);
    data_value = {32'(iteration + 1), 32'h0d0d_0001};
    flag_value = {32'(iteration + 1), 32'h0f0f_0002};
    start      = env.cycle + 2;

    writer     = litmus_thread(random, start);
    writer.add(litmus_write(picked[0], data_value, atomics && random.chance(50)));
    writer.add(fence_op(FENCE_REL, SCOPE_DEV), int'(random.below(6)));
    writer.add(litmus_write(picked[1], flag_value, atomics), int'(random.below(6)));
    reader = litmus_thread(random, start);
    reader.add(litmus_read(picked[1], atomics));
    reader.add(fence_op(FENCE_ACQ, SCOPE_DEV), int'(random.below(6)));
    reader.add(litmus_read(picked[0], atomics && random.chance(50)), int'(random.below(6)));
    env.streams[cores[0]] = writer;
    env.streams[cores[1]] = reader;
    settle();

    flag_seen = litmus_outcome(reader, 0, picked[1], flag_value);
    data_seen = litmus_outcome(reader, 1, picked[0], data_value);
    litmus_count($sformatf("flag=%0d data=%0d", flag_seen, data_seen));
    litmus_current[picked[0]] = data_value;
    litmus_current[picked[1]] = flag_value;
  end
  litmus_report(atomics ? "mp" : "mp plain", "flag=1 data=0");
endtask

// Store buffering with full fences on both sides
task automatic test_litmus_sb(int unsigned iterations, bit atomics);
  kd_tb_random       random;
  kd_tb_trace_stream threads[2];
  line_addr_t        lines  [$];
  line_addr_t        picked [$];
  int unsigned       cores  [$];
  amo_data_t         values [2];
  int                seen   [2];
  int                start;

  random = random_for(51);
  litmus_setup(lines);
  for (int unsigned iteration = 0; iteration < iterations; iteration++) begin
    litmus_pick(random, lines, 2, picked);
    litmus_cores(random, 2, cores);
    start = env.cycle + 2;
    for (int unsigned thread = 0; thread < 2; thread++) begin
      values[thread]  = {32'(iteration + 1), 32'(thread + 1)};
      threads[thread] = litmus_thread(random, start);
      threads[thread].add(litmus_write(picked[thread], values[thread], atomics && random.chance(75)
                          ));
      threads[thread].add(fence_op(FENCE_ACQREL, SCOPE_DEV), int'(random.below(6)));
      threads[thread].add(litmus_read(picked[1-thread], atomics && random.chance(75)),
                          int'(random.below(6)));
      env.streams[cores[thread]] = threads[thread];
    end
    settle();

    for (int unsigned thread = 0; thread < 2; thread++) begin
      seen[thread] = litmus_outcome(threads[thread], 0, picked[1-thread], values[1-thread]);
    end
    litmus_count($sformatf("r0=%0d r1=%0d", seen[0], seen[1]));
    litmus_current[picked[0]] = values[0];
    litmus_current[picked[1]] = values[1];
  end
  litmus_report(atomics ? "sb" : "sb plain", "r0=0 r1=0");
endtask

// Independent reads of independent writes, with acquires between the reads
task automatic test_litmus_iriw(int unsigned iterations, bit atomics);
  kd_tb_random       random;
  kd_tb_trace_stream writers[2];
  kd_tb_trace_stream readers[2];
  line_addr_t        lines  [$];
  line_addr_t        picked [$];
  int unsigned       cores  [$];
  amo_data_t         values [2];
  int                seen   [2] [2];
  int                start;

  if (CORES < 4) begin
    env.fail("IRIW needs four cores");
  end
  random = random_for(52);
  litmus_setup(lines);
  for (int unsigned iteration = 0; iteration < iterations; iteration++) begin
    litmus_pick(random, lines, 2, picked);
    litmus_cores(random, 4, cores);
    start = env.cycle + 2;
    for (int unsigned thread = 0; thread < 2; thread++) begin
      values[thread]  = {32'(iteration + 1), 32'(thread + 1)};
      writers[thread] = litmus_thread(random, start);
      writers[thread].add(litmus_write(picked[thread], values[thread], atomics));
      readers[thread] = litmus_thread(random, start);
      readers[thread].add(litmus_read(picked[thread], atomics && random.chance(75)));
      readers[thread].add(fence_op(FENCE_ACQ, SCOPE_DEV), int'(random.below(4)));
      readers[thread].add(litmus_read(picked[1-thread], atomics && random.chance(75)),
                          int'(random.below(4)));
      env.streams[cores[thread]]   = writers[thread];
      env.streams[cores[2+thread]] = readers[thread];
    end
    settle();

    for (int unsigned thread = 0; thread < 2; thread++) begin
      seen[thread][0] = litmus_outcome(readers[thread], 0, picked[thread], values[thread]);
      seen[thread][1] = litmus_outcome(readers[thread], 1, picked[1-thread], values[1-thread]);
    end
    litmus_count($sformatf(
                 "x=%0d y=%0d | y=%0d x=%0d", seen[0][0], seen[0][1], seen[1][0], seen[1][1]));
    litmus_current[picked[0]] = values[0];
    litmus_current[picked[1]] = values[1];
  end
  litmus_report(atomics ? "iriw" : "iriw plain", "x=1 y=0 | y=1 x=0");
endtask

// --------------------------------------------------------------------------
// Dispatch
// --------------------------------------------------------------------------

task automatic run_atomic_test(string name, output bit found);
  int unsigned iterations;
  int unsigned requests;
  int unsigned rounds;
  if (!$value$plusargs("iterations=%d", iterations)) begin
    iterations = 200;
  end
  if (!$value$plusargs("requests=%d", requests)) begin
    requests = 1000;
  end
  if (!$value$plusargs("rounds=%d", rounds)) begin
    rounds = 8;
  end
  found = 1'b1;
  case (name)
    "atomic_ops":                  test_atomic_ops();
    "atomic_dirty_hit":            test_atomic_dirty_hit(rounds);
    "atomic_counter":              test_atomic_counter(rounds);
    "atomic_l1_copy":              test_atomic_l1_copy(rounds);
    "sys_atomic_host_counter":     test_sys_atomic_counter(rounds, rounds / 2, SCOPE_SYS);
    "sys_atomic_counter":          test_sys_atomic_counter(rounds, rounds / 2, SCOPE_DEV);
    "far_atomic_after_writeback":  test_far_after_writeback(rounds);
    "atomic_target_chain":         test_atomic_target_chain(rounds);
    "acquire_during_fill_targets": test_acquire_during_fill_targets(rounds);
    "sys_atomic_then_load":        test_sys_atomic_then_load(rounds);
    "far_atomic_twin_stores":      test_far_atomic_twin_stores(rounds);
    "refetch_after_join":          test_refetch_after_join(rounds);
    "l1_sys_load_non_s":           test_l1_sys_load_non_s(rounds);
    "far_errors":                  test_far_errors(requests);
    "atomic_malformed":            test_atomic_malformed();
    "atomic_reset":                test_atomic_reset(requests);
    "litmus_mp":                   test_litmus_mp(iterations, 1'b1);
    "litmus_mp_plain":             test_litmus_mp(iterations, 1'b0);
    "litmus_sb":                   test_litmus_sb(iterations, 1'b1);
    "litmus_sb_plain":             test_litmus_sb(iterations, 1'b0);
    "litmus_iriw":                 test_litmus_iriw(iterations, 1'b1);
    "litmus_iriw_plain":           test_litmus_iriw(iterations, 1'b0);
    default:                       found = 1'b0;
  endcase
endtask

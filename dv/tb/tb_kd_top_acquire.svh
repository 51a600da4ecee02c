// ============================================================================
// tb_kd_top_acquire.svh
// Top-level tests of system acquires and the epoch
// ============================================================================

// --------------------------------------------------------------------------
// Constants
// --------------------------------------------------------------------------

localparam int unsigned EpochSpan = 1 << EPOCH_W;
localparam int unsigned WriteIds = 1 << AXI_WID_W;
localparam int unsigned NormalLatency = 80;
localparam int unsigned HeldLatency = 1500;
localparam int unsigned SlowFillLatency = 12000;
localparam line_addr_t BufferBase = line_addr_t'(34'h0_0500_0000);
localparam line_addr_t EvictTagBase = line_addr_t'(34'h0_0009_0000);
localparam int unsigned PressureLines = (CORES == 8) ? 1024 : 4;
localparam int unsigned BufferLines = (CORES == 8) ? 64 : 12;
localparam int unsigned WrapCores = 4;
localparam int unsigned WrapStagger = 32;
localparam int unsigned ShareLatency = 8;

// --------------------------------------------------------------------------
// Streams
// --------------------------------------------------------------------------

// Random loads at every scope, system acquires, and stores that write only
// the bytes the GPU owns in each buffer line
class kd_tb_buffer_stream extends kd_tb_stream;

  kd_tb_random random;
  line_addr_t  lines           [$];
  byte_mask_t  gpu_masks       [$];
  int unsigned remaining;
  int unsigned acquire_percent;
  int unsigned store_percent;
  int unsigned system_percent;

  function new(kd_tb_random random, int unsigned count);
    this.random          = random;
    this.remaining       = count;
    this.acquire_percent = 4;
    this.store_percent   = 30;
    this.system_percent  = 40;
  endfunction

  virtual function bit next(output kd_tb_op_t op);
    int unsigned position;
    kd_scope_e   scope;
    byte_mask_t  mask;
    if (queue.size() != 0) begin
      return super.next(op);
    end
    if (remaining == 0) begin
      return 1'b0;
    end
    remaining--;

    if (random.chance(acquire_percent)) begin
      op = fence_op(FENCE_ACQ, SCOPE_SYS);
      return 1'b1;
    end

    position = random.below(lines.size());
    if (random.chance(system_percent)) begin
      scope = SCOPE_SYS;
    end else begin
      scope = random.chance(50) ? SCOPE_DEV : SCOPE_WG;
    end
    mask = random.store_mask() & gpu_masks[position];
    if (random.chance(store_percent) && mask != '0) begin
      op = store_op(lines[position], (scope == SCOPE_WG) ? SCOPE_DEV : scope, mask,
                    random.line_data());
    end else begin
      op = load_op(lines[position], scope);
    end
    return 1'b1;
  endfunction

  virtual function bit done();
    return remaining == 0 && queue.size() == 0;
  endfunction

endclass

// Keeps each load answer with its line and scope, since answers to loads
// of different lines may come in any order
class kd_tb_keyed_stream extends kd_tb_record_stream;

  line_addr_t answer_lines [$];
  kd_scope_e  answer_scopes[$];

  virtual function void observe(kd_tb_op_t op, line_data_t data);
    super.observe(op, data);
    if (op.op == OP_LOAD) begin
      answer_lines.push_back(op.addr);
      answer_scopes.push_back(op.scope);
    end
  endfunction

  function line_data_t answer(line_addr_t line, kd_scope_e scope);
    foreach (answers[position]) begin
      if (answer_lines[position] == line && answer_scopes[position] == scope) begin
        return answers[position];
      end
    end
    env.fail($sformatf("no %s load answer for line 0x%09h", scope.name(), line));
    return '0;
  endfunction

endclass

// Polls a flag byte with a system acquire before every system load
class kd_tb_system_poll_stream extends kd_tb_record_stream;

  line_addr_t        flag;
  logic        [7:0] idle_value;
  int unsigned       polls;
  int unsigned       limit;
  bit                polling;
  bit                seen;

  function new(line_addr_t flag, int unsigned limit);
    this.flag       = flag;
    this.idle_value = byte_at(kd_ref_memory::pattern(flag), 0);
    this.polls      = 0;
    this.limit      = limit;
    this.polling    = 1'b0;
    this.seen       = 1'b0;
  endfunction

  virtual function bit next(output kd_tb_op_t op);
    if (queue.size() != 0) begin
      return super.next(op);
    end
    if (polling || seen) begin
      return 1'b0;
    end
    polling = 1'b1;
    queue.push_back(load_op(flag, SCOPE_SYS));
    op = fence_op(FENCE_ACQ, SCOPE_SYS);
    return 1'b1;
  endfunction

  virtual function void observe(kd_tb_op_t op, line_data_t data);
    if (!(op.op == OP_LOAD && op.addr == flag && polling)) begin
      super.observe(op, data);
      return;
    end
    polling = 1'b0;
    polls++;
    if (byte_at(data, 0) != idle_value) begin
      seen = 1'b1;
    end else if (polls > limit) begin
      env.fail($sformatf("flag 0x%09h still 0x%02h after %0d system polls", flag, idle_value, polls
               ));
    end
  endfunction

  virtual function bit done();
    return seen && !polling && queue.size() == 0;
  endfunction

endclass

// --------------------------------------------------------------------------
// Port monitors
// --------------------------------------------------------------------------

int          acquire_started     [      CORES] [req_id_t];
int          acquire_latencies   [          $];
int          acquire_last_answer;
int          acquire_aw_cycle    [line_addr_t];
int          acquire_b_cycle     [line_addr_t];
line_addr_t  acquire_write_line  [     SLICES] [WriteIds];
int unsigned acquire_checks;

function automatic int unsigned acquires_open();
  int unsigned count;
  count = 0;
  foreach (acquire_started[core]) begin
    count += acquire_started[core].num();
  end
  return count;
endfunction

always @(posedge clk_i or negedge rst_ni) begin
  line_addr_t line;
  if (!rst_ni) begin
    foreach (acquire_started[core]) begin
      acquire_started[core].delete();
    end
  end else begin
    for (int core = 0; core < CORES; core++) begin
      if (core_rsp_valid[core] && core_rsp[core].kind == RSP_FENCE && acquire_started[core].exists(
              core_rsp[core].id
          )) begin
        acquire_latencies.push_back(env.cycle - acquire_started[core][core_rsp[core].id]);
        acquire_started[core].delete(core_rsp[core].id);
        acquire_last_answer = env.cycle;
      end
      if (core_req_valid[core] && core_req_ready[core] && core_req[core].op == OP_FENCE
          && core_req[core].scope == SCOPE_SYS
          && core_req[core].fence inside {FENCE_ACQ, FENCE_ACQREL}) begin
        acquire_started[core][core_req[core].id] = env.cycle;
      end
    end
    for (int slice = 0; slice < SLICES; slice++) begin
      if (aw_valid[slice] && aw_ready[slice]) begin
        line                                    = line_addr_t'(aw[slice].addr >> OFFSET_W);
        acquire_write_line[slice][aw[slice].id] = line;
        acquire_aw_cycle[line]                  = env.cycle;
      end
      if (b_valid[slice] && b_ready[slice]) begin
        acquire_b_cycle[acquire_write_line[slice][b[slice].id]] = env.cycle;
      end
    end
  end
end

// --------------------------------------------------------------------------
// Helpers
// --------------------------------------------------------------------------

function automatic bit core_quiet(int unsigned core);
  return env.streams[core].done() && env.outstanding[core] == 0 && env.presenting[core] == 0;
endfunction

task automatic settle_core(int unsigned core);
  while (!core_quiet(
      core
  )) begin
    @(negedge clk_i);
  end
endtask

// Runs a list on one core while other cores may still be busy
task automatic run_on(int unsigned core, kd_tb_op_t ops[$], output kd_tb_record_stream record);
  record            = new();
  record.queue      = ops;
  env.streams[core] = record;
  do begin
    @(negedge clk_i);
  end while (!core_quiet(
      core
  ));
endtask

task automatic run_keyed(int unsigned core, kd_tb_op_t ops[$], output kd_tb_keyed_stream record);
  record            = new();
  record.queue      = ops;
  env.streams[core] = record;
  do begin
    @(negedge clk_i);
  end while (!core_quiet(
      core
  ));
endtask

task automatic system_acquire(int unsigned core);
  kd_tb_record_stream record;
  run_on(core, '{fence_op(FENCE_ACQ, SCOPE_SYS)}, record);
endtask

task automatic system_load(int unsigned core, line_addr_t line, output line_data_t data);
  kd_tb_record_stream record;
  run_on(core, '{load_op(line, SCOPE_SYS)}, record);
  if (record.answers.size() != 1) begin
    env.fail($sformatf("core %0d system load of line 0x%09h gave no data", core, line));
  end
  data = record.answers[0];
endtask

// The line enters the model first, so loads in flight keep the old contents
// as a legal value
function automatic void host_write(line_addr_t line, byte_mask_t mask, line_data_t data);
  void'(env.model.line_state(line));
  env.model.host_write(line, data, mask, env.cycle);
endfunction

function automatic void expect_bytes(string what, line_addr_t line, line_data_t seen,
                                     byte_mask_t mask, line_data_t expected);
  acquire_checks++;
  for (int unsigned index = 0; index < LINE_BYTES; index++) begin
    if (mask[index] && byte_at(seen, index) != byte_at(expected, index)) begin
      env.fail($sformatf(
               "%s of line 0x%09h: byte %0d is 0x%02h, expected 0x%02h",
               what,
               line,
               index,
               byte_at(
                   seen, index
               ),
               byte_at(
                   expected, index
               )
               ));
    end
  end
endfunction

function automatic line_addr_t acquire_line(int unsigned number);
  return fresh_line(2000 + number);
endfunction

function automatic line_addr_t same_set(line_addr_t line, int unsigned number);
  return line_in_set(slice_of_line(line), set_of_line(line), 64'(EvictTagBase) + 64'(number));
endfunction

// Reads issued from now on answer after the given latency
function automatic void memory_latency(int unsigned latency);
  env.latency = latency;
endfunction

task automatic wait_read(line_addr_t line, int unsigned reads_before);
  int waited;
  waited = 0;
  while (!(directed_reads.exists(
      line
  ) && directed_reads[line] > reads_before)) begin
    @(negedge clk_i);
    if (++waited > 2000) begin
      env.fail($sformatf("no AXI read of line 0x%09h within 2000 cycles", line));
    end
  end
endtask

function automatic int unsigned reads_of(line_addr_t line);
  return directed_reads.exists(line) ? directed_reads[line] : 0;
endfunction

// Full-line stores to other lines of the set until the line's write-back
// is on AXI. The B response then follows after the current latency.
task automatic evict_line(int unsigned core, line_addr_t line, int unsigned number);
  kd_tb_record_stream record;
  kd_tb_random        random;
  int                 issued_before;
  random        = random_for(3000 + number);
  issued_before = acquire_aw_cycle.exists(line) ? acquire_aw_cycle[line] : -1;
  for (int unsigned count = 0; count < 4 * L2_WAYS; count++) begin
    run_on(core,
           '{store_op(same_set(line, number * 64 + count), SCOPE_DEV, '1, random.line_data())},
           record);
    repeat (24) @(negedge clk_i);
    if (acquire_aw_cycle.exists(line) && acquire_aw_cycle[line] != issued_before) begin
      return;
    end
  end
  env.fail($sformatf("line 0x%09h not written back after %0d stores to its set", line, 4 * L2_WAYS
           ));
endtask

// Device loads from the given cores over a pool of lines, to fill every
// slice pipeline so that the scrubber finds few idle slots
task automatic start_pressure(int unsigned first_core, ref kd_tb_pool_stream pools[CORES]);
  kd_tb_op_t ops[CORES][$];
  if (first_core >= CORES) begin
    return;
  end
  for (int unsigned line = 0; line < PressureLines; line++) begin
    ops[first_core+line%(CORES-first_core)].push_back(load_op(
                                                      PoolBase + line_addr_t'(line), SCOPE_DEV));
  end
  for (int unsigned core = first_core; core < CORES; core++) begin
    set_queue(core, ops[core]);
  end
  wait_idle("pressure warm-up");
  for (int unsigned core = first_core; core < CORES; core++) begin
    pools[core]       = new(random_for(3100 + core), PoolBase, PressureLines, SCOPE_DEV);
    env.streams[core] = pools[core];
  end
endtask

task automatic stop_pressure(int unsigned first_core, ref kd_tb_pool_stream pools[CORES]);
  for (int unsigned core = first_core; core < CORES; core++) begin
    pools[core].stop = 1'b1;
  end
  wait_idle("pressure drained");
endtask

// An acquire that took longer than a scrub pass has waited on the floor
function automatic int unsigned report_acquires(string what, int unsigned first);
  int          longest;
  longint      total;
  int unsigned count;
  int unsigned waited;
  longest = 0;
  total   = 0;
  waited  = 0;
  count   = acquire_latencies.size() - first;
  for (int unsigned position = first; position < acquire_latencies.size(); position++) begin
    total += acquire_latencies[position];
    longest = (acquire_latencies[position] > longest) ? acquire_latencies[position] : longest;
    waited += acquire_latencies[position] > int'(L2_SETS);
  end
  if (count != 0) begin
    $display("%s: %0d system acquires, mean %0d cycles, longest %0d, %0d longer than %0d", what,
             count, total / count, longest, waited, L2_SETS);
    $display("acquire latency: average %0.1f cycles, worst %0d cycles, %0d acquires",
             real'(total) / real'(count), longest, count);
  end
  return waited;
endfunction

// --------------------------------------------------------------------------
// Use case 4
// --------------------------------------------------------------------------

// The host rewrites its bytes of a buffer between two kernels. The GPU owns
// the other bytes, and its device-scope stores to them stay dirty in the L2.
task automatic test_uc4_host_rewrite(int unsigned requests);
  kd_tb_random        random;
  kd_tb_buffer_stream streams         [CORES];
  kd_tb_keyed_stream  keyed;
  line_addr_t         lines           [    $];
  byte_mask_t         gpu_masks       [    $];
  byte_mask_t         host_masks      [    $];
  line_data_t         host_data       [    $];
  line_data_t         gpu_data        [    $];
  kd_tb_op_t          ops             [CORES] [$];
  longint             loads_before;
  int unsigned        acquires_before;

  random = random_for(30);
  for (int unsigned line = 0; line < BufferLines; line++) begin
    lines.push_back(BufferBase + line_addr_t'(line * 7));
    gpu_masks.push_back(random.next64() & random.next64());
    host_masks.push_back(~gpu_masks[line] & (random.next64() | random.next64()));
    host_data.push_back(random.line_data());
  end

  // Kernel 1, then system loads so the L2 holds clean system copies
  for (int unsigned core = 0; core < CORES; core++) begin
    streams[core]           = new(random_for(3200 + core), requests);
    streams[core].lines     = lines;
    streams[core].gpu_masks = gpu_masks;
    env.streams[core]       = streams[core];
  end
  wait_idle("kernel 1");
  for (int unsigned core = 0; core < CORES; core++) begin
    foreach (lines[position]) begin
      ops[core].push_back(load_op(lines[position], (position % CORES == core) ? SCOPE_SYS : SCOPE_WG
                          ));
    end
    set_queue(core, ops[core]);
  end
  wait_idle("system copies");

  // Host rewrite between the kernels
  foreach (lines[position]) begin
    host_write(lines[position], host_masks[position], host_data[position]);
  end

  // Kernel 2 opens with a system acquire on every core
  loads_before    = env.loads_checked;
  acquires_before = acquire_latencies.size();
  for (int unsigned core = 0; core < CORES; core++) begin
    streams[core]           = new(random_for(3300 + core), requests);
    streams[core].lines     = lines;
    streams[core].gpu_masks = gpu_masks;
    streams[core].queue.push_back(fence_op(FENCE_ACQ, SCOPE_SYS));
    env.streams[core] = streams[core];
  end
  wait_idle("kernel 2");

  // Every core sees the host's bytes after one more acquire
  for (int unsigned core = 0; core < CORES; core++) begin
    kd_tb_op_t final_ops[$];
    final_ops = '{fence_op(FENCE_ACQ, SCOPE_SYS)};
    foreach (lines[position]) begin
      final_ops.push_back(load_op(lines[position], SCOPE_SYS));
    end
    run_keyed(core, final_ops, keyed);
    foreach (lines[position]) begin
      expect_bytes($sformatf("core %0d final system load", core), lines[position], keyed.answer(
                   lines[position], SCOPE_SYS), host_masks[position], host_data[position]);
    end
  end
  void'(report_acquires("use case 4", acquires_before));

  // Known GPU bytes left dirty, a second rewrite, then exact values
  for (int unsigned core = 0; core < CORES; core++) begin
    ops[core].delete();
  end
  foreach (lines[position]) begin
    gpu_data.push_back(random.line_data());
    ops[position%CORES].push_back(
        store_op(lines[position], SCOPE_DEV, gpu_masks[position], gpu_data[position]));
  end
  for (int unsigned core = 0; core < CORES; core++) begin
    set_queue(core, ops[core]);
  end
  wait_idle("dirty GPU bytes");
  foreach (lines[position]) begin
    host_data[position] = random.line_data();
    host_write(lines[position], host_masks[position], host_data[position]);
  end
  for (int unsigned core = 0; core < CORES; core++) begin
    kd_tb_op_t final_ops[$];
    final_ops = '{fence_op(FENCE_ACQ, SCOPE_SYS)};
    foreach (lines[position]) begin
      final_ops.push_back(load_op(lines[position], SCOPE_SYS));
    end
    run_keyed(core, final_ops, keyed);
    foreach (lines[position]) begin
      expect_bytes($sformatf("core %0d system load after the second rewrite", core),
                   lines[position], keyed.answer(lines[position], SCOPE_SYS),
                   host_masks[position] | gpu_masks[position], merged(
                   host_data[position], gpu_masks[position], gpu_data[position]));
    end
  end

  require("loads checked in kernel 2", env.loads_checked - loads_before,
          longint'(CORES * requests / 2));
  require("system acquires in kernel 2", longint'(acquire_latencies.size() - acquires_before),
          longint'(3 * CORES));
  require("exact line checks", longint'(acquire_checks), longint'(2 * CORES * lines.size()));
endtask

// --------------------------------------------------------------------------
// Epoch wrap under load
// --------------------------------------------------------------------------

// Line r is loaded after acquire r. The host rewrites it just before the
// acquire that brings the slice epoch back to the same value, and it is
// read again right after that acquire. In the full build the rounds rotate
// over the first four cores, and the other cores keep the slice pipelines
// busy throughout.
task automatic test_epoch_wrap_lag(int unsigned rounds);
  kd_tb_random       random;
  kd_tb_pool_stream  pools           [CORES];
  line_addr_t        lines           [    $];
  byte_mask_t        host_masks      [    $];
  line_data_t        host_data       [    $];
  line_data_t        seen;
  line_data_t        expected;
  int unsigned       acquires_before;
  int unsigned       waited;
  int                started;
  longint            loads_before;
  kd_tb_keyed_stream records         [CORES];
  kd_tb_op_t         ops             [    $];
  int unsigned       core;
  int unsigned       checked;

  if (rounds <= EpochSpan) begin
    env.fail($sformatf("epoch_wrap_lag needs more than %0d rounds", EpochSpan));
  end
  random = random_for(31);
  for (int unsigned round = 0; round < rounds; round++) begin
    lines.push_back(acquire_line(100 + round));
    host_masks.push_back(random.store_mask() | byte_mask_t'(1));
    host_data.push_back(random.line_data());
  end

  if (CORES < 8) begin
    start_pressure(1, pools);
    acquires_before = acquire_latencies.size();
    loads_before    = env.loads_checked;
    started         = env.cycle;
    for (int unsigned round = 0; round < rounds; round++) begin
      // An acquire advances only a slice with a fill since its last advance
      stamp_slices(0, 7000 + round);
      system_acquire(0);
      system_load(0, lines[round], seen);
      if (round >= EpochSpan) begin
        system_load(0, lines[round-EpochSpan], seen);
        expected = merged(
            kd_ref_memory::pattern(
                lines[round-EpochSpan]
            ),
            host_masks[round-EpochSpan],
            host_data[round-EpochSpan]
        );
        expect_line($sformatf("system load after acquire %0d", round), lines[round-EpochSpan], seen,
                    expected);
      end
      if (round + 1 >= EpochSpan) begin
        host_write(lines[round+1-EpochSpan], host_masks[round+1-EpochSpan],
                   host_data[round+1-EpochSpan]);
      end
    end
  end else begin
    // Rounds rotate over the first cores and start WrapStagger cycles
    // apart, so that a slice advances faster than a pressed scrub pass ends.
    // Each round's loads follow its acquire and stamp every slice for the
    // acquires of the next rounds.
    start_pressure(WrapCores, pools);
    acquires_before = acquire_latencies.size();
    loads_before    = env.loads_checked;
    started         = env.cycle;
    stamp_slices(0, 6999);
    for (int unsigned round = 0; round < rounds + WrapCores; round++) begin
      core = round % WrapCores;
      settle_core(core);
      if (round >= WrapCores && round - WrapCores >= EpochSpan) begin
        checked = round - WrapCores;
        expected = merged(
            kd_ref_memory::pattern(
                lines[checked-EpochSpan]
            ),
            host_masks[checked-EpochSpan],
            host_data[checked-EpochSpan]
        );
        expect_line($sformatf("system load after acquire %0d", checked), lines[checked-EpochSpan],
                    records[core].answer(lines[checked-EpochSpan], SCOPE_SYS), expected);
      end
      if (round >= rounds) begin
        continue;
      end
      if (round >= EpochSpan) begin
        host_write(lines[round-EpochSpan], host_masks[round-EpochSpan], host_data[round-EpochSpan]);
      end
      ops.delete();
      ops.push_back(fence_op(FENCE_ACQ, SCOPE_SYS));
      ops.push_back(load_op(lines[round], SCOPE_SYS));
      if (round >= EpochSpan) begin
        ops.push_back(load_op(lines[round-EpochSpan], SCOPE_SYS));
      end
      for (int unsigned slice = 0; slice < SLICES; slice++) begin
        ops.push_back(load_op(acquire_line((7000 + round) * SLICES + slice), SCOPE_SYS));
      end
      records[core]       = new();
      records[core].queue = ops;
      env.streams[core]   = records[core];
      repeat (WrapStagger) @(negedge clk_i);
    end
  end
  $display("[%0d] %0d rounds in %0d cycles, %0d pool loads checked", env.cycle, rounds,
           env.cycle - started, env.loads_checked - loads_before);
  waited = report_acquires("epoch wrap under load", acquires_before);
  stop_pressure((CORES < 8) ? 1 : WrapCores, pools);

  require("system acquires answered", longint'(acquire_latencies.size() - acquires_before),
          longint'(rounds));

  // A pass of the full build is long enough that a lagging scrubber must
  // hold back at least one acquire
  if (CORES == 8) begin
    require("acquires that waited on the floor", longint'(waited), 1);
  end
  require("directed checks", longint'(directed_checks), longint'(rounds - EpochSpan));
  require("pool loads during the rounds", env.loads_checked - loads_before,
          (CORES > 1) ? longint'(env.cycle - started) / 4 : 0);
endtask

// --------------------------------------------------------------------------
// Fills in flight across an acquire
// --------------------------------------------------------------------------

// Core 0 has reads in flight at both scopes when the host rewrites their
// lines and core 1 acquires. A second round lets core 0 acquire itself with
// its reads still in flight.
task automatic test_fill_after_acquire(int unsigned count);
  kd_tb_random        random;
  kd_tb_record_stream record;
  kd_tb_keyed_stream  keyed;
  kd_tb_timed_stream  timed;
  line_addr_t         lines     [$];
  byte_mask_t         host_masks[$];
  line_data_t         host_data [$];
  line_data_t         expected  [$];
  kd_tb_op_t          ops       [$];
  int unsigned        other;
  int                 last_beat;
  int                 start;

  random = random_for(32);
  other  = (CORES > 1) ? 1 : 0;
  for (int unsigned round = 0; round < 2; round++) begin
    lines.delete();
    host_masks.delete();
    host_data.delete();
    expected.delete();
    ops.delete();
    for (int unsigned line = 0; line < count; line++) begin
      lines.push_back(acquire_line(200 + round * 32 + line));
      host_masks.push_back(random.store_mask() | byte_mask_t'(1));
      host_data.push_back(random.line_data());
      expected.push_back(merged(
                         kd_ref_memory::pattern(lines[line]), host_masks[line], host_data[line]));
      ops.push_back(load_op(lines[line], (line % 2 == 0) ? SCOPE_SYS : SCOPE_WG));
    end

    // Reads go out slowly, then the host writes behind them
    memory_latency(HeldLatency);
    if (round == 0) begin
      record         = new();
      record.queue   = ops;
      env.streams[0] = record;
    end else begin
      timed = new();
      start = env.cycle + 2;
      foreach (ops[position]) begin
        timed.add(ops[position], start);
      end
      timed.add(fence_op(FENCE_ACQ, SCOPE_SYS), start + 60);
      env.streams[0] = timed;
    end
    foreach (lines[line]) begin
      wait_read(lines[line], 0);
    end
    memory_latency(NormalLatency);
    foreach (lines[line]) begin
      host_write(lines[line], host_masks[line], host_data[line]);
    end
    if (round == 1 && env.cycle >= start + 60) begin
      env.fail("the reads went out after the acquire was due");
    end

    if (round == 0) begin
      // Another core acquires and reads while the fills are in flight
      system_acquire(other);
      ops.delete();
      foreach (lines[line]) begin
        ops.push_back(load_op(lines[line], SCOPE_SYS));
      end
      run_keyed(other, ops, keyed);
      if (directed_first_beat.exists(
              lines[0]
          ) && directed_first_beat[lines[0]] < acquire_last_answer) begin
        env.fail("the first fill returned before the acquire was answered");
      end
      foreach (lines[line]) begin
        expect_line("system load behind an acquire with the fill in flight", lines[line],
                    keyed.answer(lines[line], SCOPE_SYS), expected[line]);
      end
    end
    settle();

    // The acquire of the core that issued the reads waits for all of them
    if (round == 1) begin
      last_beat = 0;
      foreach (lines[line]) begin
        if (directed_first_beat[lines[line]] > last_beat) begin
          last_beat = directed_first_beat[lines[line]];
        end
      end
      if (acquire_last_answer <= last_beat) begin
        env.fail($sformatf(
                 "core 0 acquire answered at %0d, before its last fill at %0d",
                 acquire_last_answer,
                 last_beat
                 ));
      end
    end

    // Later system loads after an acquire see the host, from either core
    for (int unsigned core = 0; core <= other; core++) begin
      ops = '{fence_op(FENCE_ACQ, SCOPE_SYS)};
      foreach (lines[line]) begin
        ops.push_back(load_op(lines[line], SCOPE_SYS));
      end
      run_keyed(core, ops, keyed);
      foreach (lines[line]) begin
        expect_line($sformatf("core %0d system load after the fills", core), lines[line],
                    keyed.answer(lines[line], SCOPE_SYS), expected[line]);
      end
    end
  end
  require("directed checks", longint'(directed_checks), longint'(count + 2 * (other + 1) * count));
endtask

// --------------------------------------------------------------------------
// Review rows and model counterexamples
// --------------------------------------------------------------------------

// A device load leaves the line full and not S in the L2. After the host
// writes it, a system load must not be served from the L2 or the L1 copy
// that a workgroup load made. A second core polls a host-written flag.
task automatic test_scope_load_bypass(int unsigned rounds);
  kd_tb_random             random;
  kd_tb_record_stream      record;
  kd_tb_keyed_stream       keyed;
  kd_tb_system_poll_stream poller;
  line_addr_t              line;
  line_addr_t              flag;
  line_data_t              seen;
  byte_mask_t              word;
  line_data_t              host_data;
  line_data_t              flag_data;
  int unsigned             polls_at_write;

  random = random_for(42);
  for (int unsigned round = 0; round < rounds; round++) begin
    line      = acquire_line(1800 + round);
    word      = byte_mask_t'(8'hff) << (8 * (1 + round % 7));
    host_data = random.line_data();
    load_line(0, line, SCOPE_DEV, seen);
    host_write(line, word, host_data);
    run_keyed(0,
              '{fence_op(FENCE_ACQ, SCOPE_SYS), load_op(line, SCOPE_WG), load_op(line, SCOPE_SYS)},
              keyed);
    expect_count("answers", keyed.answers.size(), 2);
    expect_line("system load behind a workgroup copy", line, keyed.answer(line, SCOPE_SYS), merged(
                kd_ref_memory::pattern(line), word, host_data));
  end

  flag = acquire_line(1850);
  run_record(CORES - 1, '{load_op(flag, SCOPE_DEV), load_op(flag, SCOPE_WG)}, record);
  poller               = new(flag, PollLimit);
  env.streams[CORES-1] = poller;
  while (poller.polls < PollsFirst) begin
    @(negedge clk_i);
  end
  polls_at_write = poller.polls;
  flag_data      = '0;
  flag_data[7:0] = ~poller.idle_value;
  host_write(flag, byte_mask_t'(1), flag_data);
  settle();
  $display("flag seen after %0d polls, %0d after the host write", poller.polls,
           poller.polls - polls_at_write);
  require("directed checks", longint'(directed_checks), longint'(2 * rounds));
endtask

// A dirty system line sits in the write-back buffer with its B response
// held. After an acquire its entry is stale and must not be forwarded.
task automatic test_sys_acquire_wb_forward(int unsigned rounds);
  kd_tb_random        random;
  kd_tb_record_stream record;
  line_addr_t         line;
  line_data_t         seen;
  line_data_t         expected;
  line_data_t         data;
  byte_mask_t         host_mask;
  line_data_t         host_data;
  int unsigned        before_b;
  int                 accepted;

  random   = random_for(33);
  before_b = 0;
  for (int unsigned round = 0; round < rounds; round++) begin
    line = acquire_line(300 + round);
    data = random.line_data();
    system_load(0, line, seen);
    store_line(0, line, SCOPE_SYS, byte_mask_t'(1), data);
    expected = merged(kd_ref_memory::pattern(line), byte_mask_t'(1), data);

    memory_latency(HeldLatency);
    evict_line(0, line, round);
    memory_latency(NormalLatency);

    host_mask = byte_mask_t'(1) << 8;
    host_data = random.line_data();
    host_write(line, host_mask, host_data);
    expected = merged(expected, host_mask, host_data);
    run_record(0, '{fence_op(FENCE_ACQ, SCOPE_SYS), load_op(line, SCOPE_SYS)}, record);
    accepted = directed_load_taken[line];
    before_b += !acquire_b_cycle.exists(line) || acquire_b_cycle[line] > accepted;
    expect_line("system load after the acquire", line, record.answers[0], expected);

    if (CORES > 1) begin
      run_record(1, '{fence_op(FENCE_ACQ, SCOPE_SYS), load_op(line, SCOPE_SYS)}, record);
      expect_line("other core's system load", line, record.answers[0], expected);
    end
  end
  require("loads accepted before the held B response", longint'(before_b), longint'(rounds));
  require("directed checks", longint'(directed_checks), longint'(rounds * ((CORES > 1) ? 2 : 1)));
endtask

// A system load misses with its read data held over a full epoch wrap of
// another core's acquires. The host writes the line before the last one.
task automatic test_epoch_wrap_slow_fill(int unsigned rounds);
  kd_tb_random        random;
  kd_tb_record_stream record;
  line_addr_t         line;
  line_data_t         seen;
  line_data_t         expected;
  byte_mask_t         host_mask;
  line_data_t         host_data;
  int unsigned        other;
  int unsigned        joined;

  random = random_for(34);
  other  = (CORES > 1) ? 1 : 0;
  joined = 0;
  if (other == 0) begin
    env.fail("epoch_wrap_slow_fill needs two cores");
  end
  for (int unsigned round = 0; round < rounds; round++) begin
    line      = acquire_line(400 + round);
    host_mask = random.store_mask() | byte_mask_t'(1);
    host_data = random.line_data();
    expected  = merged(kd_ref_memory::pattern(line), host_mask, host_data);

    memory_latency(SlowFillLatency);
    record         = new();
    record.queue   = '{load_op(line, SCOPE_SYS)};
    env.streams[0] = record;
    wait_read(line, 0);
    memory_latency(NormalLatency);

    for (int unsigned count = 0; count + 1 < EpochSpan; count++) begin
      system_acquire(other);
    end
    host_write(line, host_mask, host_data);
    system_acquire(other);
    if (directed_first_beat.exists(
            line
        ) && directed_first_beat[line] > 0 && directed_first_beat[line] < acquire_last_answer) begin
      env.fail($sformatf("the held fill of line 0x%09h returned before the last acquire", line));
    end

    // One load joins the slow read, one follows its fill
    system_load(other, line, seen);
    joined += !directed_first_beat.exists(line) || directed_first_beat[line] > env.cycle;
    expect_line("system load behind a wrap with the fill in flight", line, seen, expected);
    settle();
    system_load(other, line, seen);
    expect_line("system load after the slow fill", line, seen, expected);
    run_record(0, '{fence_op(FENCE_ACQ, SCOPE_SYS), load_op(line, SCOPE_SYS)}, record);
    expect_line("system load of the first core", line, record.answers[0], expected);
  end
  $display("%0d of %0d joining loads answered before the slow fill returned", joined, rounds);
  require("directed checks", longint'(directed_checks), longint'(3 * rounds));
endtask

// A store joins a held system-scope read and an acquire clears the entry's
// current bit. The line must be read again under the store's byte.
task automatic test_store_join_refetch(int unsigned rounds);
  kd_tb_random        random;
  kd_tb_record_stream record;
  line_addr_t         line;
  line_data_t         data;
  line_data_t         expected;
  byte_mask_t         store_mask;
  byte_mask_t         host_mask;
  line_data_t         host_data;
  kd_scope_e          scope;
  int unsigned        other;

  random = random_for(35);
  other  = (CORES > 1) ? 1 : 0;
  for (int unsigned round = 0; round < rounds; round++) begin
    line       = acquire_line(500 + round);
    data       = random.line_data();
    store_mask = byte_mask_t'(1);
    if (round % 2 == 1) begin
      store_mask = (random.store_mask() | byte_mask_t'(1)) & ~(byte_mask_t'(1) << 8);
    end
    host_mask = ~store_mask & (random.next64() | (byte_mask_t'(1) << 8));
    host_data = random.line_data();
    expected = merged(merged(kd_ref_memory::pattern(line), store_mask, data), host_mask, host_data);

    memory_latency(HeldLatency);
    record         = new();
    scope          = (round % 3 == 2) ? SCOPE_DEV : SCOPE_SYS;
    record.queue   = '{load_op(line, SCOPE_SYS), store_op(line, scope, store_mask, data)};
    env.streams[0] = record;
    wait_read(line, 0);
    memory_latency(NormalLatency);
    host_write(line, host_mask, host_data);
    if (other != 0) begin
      system_acquire(other);
    end
    if (directed_first_beat.exists(line) && directed_first_beat[line] < acquire_last_answer) begin
      env.fail("the held fill returned before the acquire was answered");
    end
    settle();
    expect_line("load ahead of the joined store", line, record.answers[0], kd_ref_memory::pattern(
                line));

    run_record(other, '{fence_op(FENCE_ACQ, SCOPE_SYS), load_op(line, SCOPE_SYS)}, record);
    expect_line("system load after the refetch", line, record.answers[0], expected);
    run_record(0, '{fence_op(FENCE_ACQ, SCOPE_SYS), load_op(line, SCOPE_SYS)}, record);
    expect_line("storing core's system load", line, record.answers[0], expected);
  end
  require("directed checks", longint'(directed_checks), longint'(3 * rounds));
endtask

// Loads and stores wait behind a held read when an acquire clears the
// entry's current bit. Re-issued targets must keep their order.
task automatic test_acquire_fill_targets(int unsigned rounds);
  kd_tb_random        random;
  kd_tb_record_stream record;
  line_addr_t         line;
  line_data_t         first;
  line_data_t         second;
  byte_mask_t         word;
  line_data_t         old;
  int unsigned        other;

  random = random_for(36);
  other  = (CORES > 1) ? 1 : 0;
  for (int unsigned round = 0; round < rounds; round++) begin
    line   = acquire_line(600 + round);
    old    = kd_ref_memory::pattern(line);
    first  = random.line_data();
    second = random.line_data();
    word   = byte_mask_t'(8'hff) << (8 * (round % 8));

    memory_latency(HeldLatency);
    record = new();
    record.queue = '{
        load_op(line, SCOPE_DEV),
        store_op(line, SCOPE_DEV, word, first),
        load_op(line, SCOPE_DEV),
        store_op(line, SCOPE_DEV, word, second)
    };
    env.streams[0] = record;
    wait_read(line, 0);
    memory_latency(NormalLatency);
    if (other != 0) begin
      system_acquire(other);
    end
    if (directed_first_beat.exists(line) && directed_first_beat[line] < acquire_last_answer) begin
      env.fail("the held fill returned before the acquire was answered");
    end
    settle();

    // The two answers may come in either order
    expect_count("load answers", record.answers.size(), 2);
    if (record.answers[0] != old) begin
      record.answers.reverse();
    end
    expect_line("load ahead of both stores", line, record.answers[0], old);
    expect_line("load between the stores", line, record.answers[1], merged(old, word, first));
    read_back(0, line, merged(old, word, second), "final word after the re-issued targets");
  end
  require("directed checks", longint'(directed_checks), longint'(6 * rounds));
endtask

// A non-S line filled at workgroup scope survives a full epoch wrap, then
// a system store makes it S. Its old clean bytes must not become fresh.
task automatic test_sys_store_epoch_wrap(int unsigned rounds);
  kd_tb_random        random;
  kd_tb_pool_stream   pools          [CORES];
  kd_tb_record_stream record;
  line_addr_t         line;
  line_data_t         seen;
  line_data_t         data;
  line_data_t         expected;
  byte_mask_t         host_mask;
  line_data_t         host_data;
  int unsigned        first_pressure;

  random         = random_for(37);
  first_pressure = (CORES > 2) ? 2 : CORES;
  start_pressure(first_pressure, pools);
  for (int unsigned round = 0; round < rounds; round++) begin
    line      = acquire_line(700 + round);
    data      = random.line_data();
    host_mask = byte_mask_t'(1) << 8;
    host_data = random.line_data();
    run_on(0, '{load_op(line, (round % 2 == 0) ? SCOPE_WG : SCOPE_DEV)}, record);
    for (int unsigned count = 0; count + 1 < EpochSpan; count++) begin
      system_acquire(0);
    end
    host_write(line, host_mask, host_data);
    system_acquire(0);

    run_on(0, '{store_op(line, SCOPE_SYS, byte_mask_t'(1), data), load_op(line, SCOPE_SYS)},
           record);
    expected =
        merged(merged(kd_ref_memory::pattern(line), byte_mask_t'(1), data), host_mask, host_data);
    expect_line("system load after the system store", line, record.answers[0], expected);
    system_load(0, line, seen);
    expect_line("second system load", line, seen, expected);
  end
  stop_pressure(first_pressure, pools);
  require("directed checks", longint'(directed_checks), longint'(2 * rounds));
endtask

// A device load takes a forward from a non-S write-back entry, and a system
// load of another core follows it by one cycle
task automatic test_sys_join_forward(int unsigned rounds);
  kd_tb_random        random;
  kd_tb_record_stream record;
  kd_tb_timed_stream  device_loader;
  kd_tb_timed_stream  system_loader;
  line_addr_t         line;
  line_data_t         seen;
  line_data_t         data;
  line_data_t         expected;
  byte_mask_t         host_mask;
  line_data_t         host_data;
  int                 start;
  int unsigned        adjacent;

  if (CORES < 2) begin
    env.fail("sys_join_forward needs two cores");
  end
  random   = random_for(38);
  adjacent = 0;
  for (int unsigned round = 0; round < rounds; round++) begin
    line      = acquire_line(800 + round);
    data      = random.line_data();
    host_mask = byte_mask_t'(1) << 8;
    host_data = random.line_data();
    load_line(0, line, SCOPE_DEV, seen);
    store_line(0, line, SCOPE_DEV, byte_mask_t'(1), data);

    memory_latency(HeldLatency);
    evict_line(0, line, 100 + round);
    memory_latency(NormalLatency);
    host_write(line, host_mask, host_data);
    system_acquire(1);
    expected =
        merged(merged(kd_ref_memory::pattern(line), byte_mask_t'(1), data), host_mask, host_data);

    start = env.cycle + 2;
    device_loader = new();
    system_loader = new();
    device_loader.add(load_op(line, SCOPE_DEV), start);
    system_loader.add(load_op(line, SCOPE_SYS), start + 1 + round % 3);
    env.streams[0] = device_loader;
    env.streams[1] = system_loader;
    settle();
    adjacent += acquire_b_cycle.exists(line) && acquire_b_cycle[line] > start + 4;
    expect_line("system load one cycle behind the device load", line, system_loader.answers[0],
                expected);

    system_load(1, line, seen);
    expect_line("later system load", line, seen, expected);
    run_record(0, '{fence_op(FENCE_ACQ, SCOPE_SYS), load_op(line, SCOPE_SYS)}, record);
    expect_line("first core's system load after its acquire", line, record.answers[0], expected);
  end
  require("loads issued with the B response held", longint'(adjacent), longint'(rounds));
  require("directed checks", longint'(directed_checks), longint'(3 * rounds));
endtask

// An acquire of another core swept over the cycles in which a system fill
// passes the lookup stages. The fill must not install under the new epoch.
task automatic test_epoch_fill_p4(int unsigned span);
  kd_tb_random       random;
  kd_tb_timed_stream loader;
  kd_tb_timed_stream acquirer;
  line_addr_t        line;
  line_data_t        seen;
  line_data_t        expected;
  byte_mask_t        host_mask;
  line_data_t        host_data;
  int                fill_delay;
  int                start;
  int unsigned       number;
  int                offset;
  bit                offsets    [int];
  int unsigned       covered;

  if (CORES < 2) begin
    env.fail("epoch_fill_p4 needs two cores");
  end
  random = random_for(39);
  number = 900;

  // Load acceptance to first read beat on an idle block
  line   = acquire_line(number++);
  loader = new();
  loader.add(load_op(line, SCOPE_SYS), env.cycle + 2);
  env.streams[0] = loader;
  settle();
  fill_delay = directed_first_beat[line] - directed_load_taken[line];
  $display("[%0d] first read beat %0d cycles after the load", env.cycle, fill_delay);

  for (int step = -int'(span); step <= int'(span) / 4; step++) begin
    line      = acquire_line(number++);
    host_mask = random.store_mask() | byte_mask_t'(1);
    host_data = random.line_data();
    expected  = merged(kd_ref_memory::pattern(line), host_mask, host_data);
    start     = env.cycle + 2;

    loader    = new();
    acquirer  = new();
    loader.add(load_op(line, SCOPE_SYS), start);
    acquirer.add(fence_op(FENCE_ACQ, SCOPE_SYS), start + fill_delay + step);
    env.streams[0] = loader;
    wait_read(line, 0);
    host_write(line, host_mask, host_data);
    if (env.cycle >= start + fill_delay + step) begin
      env.fail($sformatf("step %0d: the acquire would be accepted before the host write", step));
    end
    env.streams[1] = acquirer;
    settle();
    offset          = acquire_last_answer - directed_first_beat[line];
    offsets[offset] = 1'b1;

    system_load(1, line, seen);
    expect_line($sformatf("system load after the acquire at step %0d", step), line, seen, expected);
  end
  covered = offsets.num();
  $display("acquire answers fell on %0d distinct offsets from the first read beat", covered);
  require("distinct offsets", longint'(covered), longint'(span / 2));
  require("directed checks", longint'(directed_checks), longint'(span + span / 4 + 1));
endtask

// --------------------------------------------------------------------------
// Reset
// --------------------------------------------------------------------------

// Acquires, host writes and system loads that walk the epoch over more
// than one wrap, used after a reset
task automatic epoch_rounds(int unsigned rounds, int unsigned number);
  kd_tb_random random;
  line_addr_t  lines     [$];
  byte_mask_t  host_masks[$];
  line_data_t  host_data [$];
  line_data_t  seen;

  random = random_for(3400 + number);
  for (int unsigned round = 0; round < rounds; round++) begin
    lines.push_back(acquire_line(number + round));
    host_masks.push_back(random.store_mask() | byte_mask_t'(1));
    host_data.push_back(random.line_data());
  end
  for (int unsigned round = 0; round < rounds; round++) begin
    system_load(0, lines[round], seen);
    host_write(lines[round], host_masks[round], host_data[round]);
    system_acquire(round % CORES);
    system_acquire(0);
    system_load(0, lines[round], seen);
    expect_line($sformatf("system load in round %0d after reset", round), lines[round], seen,
                merged(kd_ref_memory::pattern(lines[round]), host_masks[round], host_data[round]));
  end
endtask

// Requests that wait through reset, to be taken in the first ready cycle
function automatic void present_through_reset(line_addr_t lines[$]);
  for (int unsigned core = 0; core < CORES; core++) begin
    kd_tb_stream stream;
    stream = new();
    stream.queue.push_back(load_op(lines[core%lines.size()], (core % 2 == 0) ? SCOPE_SYS : SCOPE_DEV
                           ));
    stream.queue.push_back(fence_op(FENCE_ACQ, SCOPE_SYS));
    stream.queue.push_back(load_op(lines[(core+1)%lines.size()], SCOPE_SYS));
    env.streams[core] = stream;
  end
endfunction

// Reset while the scrubber walks the sets after an acquire
task automatic test_reset_mid_scrub(int unsigned rounds);
  kd_tb_random        random;
  kd_tb_record_stream record;
  line_addr_t         lines  [$];
  kd_tb_op_t          ops    [$];
  int unsigned        delay;

  random = random_for(40);
  for (int unsigned round = 0; round < rounds; round++) begin
    lines.delete();
    ops.delete();
    for (int unsigned line = 0; line < 4 * L2_WAYS; line++) begin
      lines.push_back(acquire_line(1000 + round * 100 + line));
      ops.push_back(load_op(lines[line], SCOPE_SYS));
    end
    run_record(0, ops, record);
    system_acquire(CORES - 1);
    delay = 4 + random.below(L2_SETS / 2);
    repeat (delay) @(negedge clk_i);
    $display("[%0d] reset %0d cycles after the acquire", env.cycle, delay);
    env.hold_in_reset = 1'b1;
    present_through_reset(lines);
    apply_reset();
    env.hold_in_reset = 1'b0;
    settle();
    epoch_rounds(EpochSpan + 2, 1000 + round * 100 + 50);
  end
  require("directed checks", longint'(directed_checks), longint'(rounds * (EpochSpan + 2)));
endtask

// Reset while system acquires wait at the slices behind loaded pipelines
task automatic test_reset_mid_acquire(int unsigned rounds);
  kd_tb_random      random;
  kd_tb_pool_stream pools  [CORES];
  line_addr_t       lines  [    $];
  int               waited;

  random = random_for(41);
  for (int unsigned round = 0; round < rounds; round++) begin
    lines.delete();
    for (int unsigned line = 0; line < 4; line++) begin
      lines.push_back(acquire_line(1500 + round * 100 + line));
    end
    start_pressure((CORES > 1) ? 1 : 0, pools);
    env.streams[0] = new();
    for (int unsigned count = 0; count < 4 * EpochSpan; count++) begin
      env.streams[0].queue.push_back(fence_op(FENCE_ACQ, SCOPE_SYS));
      env.streams[0].queue.push_back(load_op(lines[count%4], SCOPE_SYS));
    end
    repeat (random.below(200)) @(negedge clk_i);
    waited = 0;
    while (acquires_open() == 0) begin
      @(negedge clk_i);
      if (++waited > 20000) begin
        env.fail("no system acquire outstanding to reset under");
      end
    end
    repeat (random.below(4)) @(negedge clk_i);
    $display("[%0d] reset with %0d system acquires open", env.cycle, acquires_open());
    env.hold_in_reset = 1'b1;
    present_through_reset(lines);
    apply_reset();
    env.hold_in_reset = 1'b0;
    settle();
    epoch_rounds(EpochSpan + 2, 1500 + round * 100 + 50);
  end
  require("directed checks", longint'(directed_checks), longint'(rounds * (EpochSpan + 2)));
endtask

// --------------------------------------------------------------------------
// Advances, parked acquires and the wrap guard
// --------------------------------------------------------------------------

localparam logic [APB_ADDR_W-1:0] AdvancesOffset = 12'h018;
localparam int unsigned ParkedLatency = (L2_SETS >= 64) ? L2_SETS / 2 : 64;
localparam int unsigned ParkRoundLimit = 12 * EpochSpan;
localparam longint unsigned EvictorTagBase = 64'h5_0000;

// Random loads over a list of lines until stopped. A kernel boundary, when
// set, puts one system acquire into the stream at that cycle.
class kd_tb_list_stream extends kd_tb_stream;

  kd_tb_random random;
  line_addr_t  lines    [$];
  kd_scope_e   scope;
  int          boundary;
  bit          fenced;
  bit          stop;

  function new(kd_tb_random random, line_addr_t lines[$], kd_scope_e scope, int boundary = -1);
    this.random   = random;
    this.lines    = lines;
    this.scope    = scope;
    this.boundary = boundary;
    this.fenced   = boundary < 0;
    this.stop     = 1'b0;
  endfunction

  virtual function bit next(output kd_tb_op_t op);
    if (queue.size() != 0) begin
      return super.next(op);
    end
    if (!fenced && env.cycle >= boundary) begin
      fenced = 1'b1;
      op     = fence_op(FENCE_ACQ, SCOPE_SYS);
      return 1'b1;
    end
    if (stop) begin
      return 1'b0;
    end
    op = load_op(lines[random.below(lines.size())], scope);
    return 1'b1;
  endfunction

  virtual function bit done();
    return stop && fenced && queue.size() == 0;
  endfunction

endclass

// Full-line device stores to new tags in the given sets, from a start cycle
// on and one every gap cycles, until stopped. Once a set is full every
// store evicts a dirty line.
class kd_tb_evictor_stream extends kd_tb_stream;

  kd_tb_random     random;
  int unsigned     slices  [$];
  int unsigned     sets    [$];
  longint unsigned tag;
  int unsigned     count;
  int              start;
  int unsigned     gap;
  int              next_at;
  bit              stop;

  function new(kd_tb_random random, longint unsigned tag, int start, int unsigned gap);
    this.random  = random;
    this.tag     = tag;
    this.count   = 0;
    this.start   = start;
    this.gap     = gap;
    this.next_at = start;
    this.stop    = 1'b0;
  endfunction

  function void add_set(int unsigned slice, int unsigned set);
    slices.push_back(slice);
    sets.push_back(set);
  endfunction

  virtual function bit next(output kd_tb_op_t op);
    int unsigned position;
    if (stop || env.cycle < next_at) begin
      return 1'b0;
    end
    position = count % sets.size();
    op = store_op(
        line_in_set(
            slices[position], sets[position], tag + count
        ),
        SCOPE_DEV,
        '1,
        random.line_data()
    );
    count++;
    next_at = env.cycle + int'(gap);
    return 1'b1;
  endfunction

  virtual function bit done();
    return stop;
  endfunction

endclass

// One system acquire from acceptance to response, with the responses that
// every other core received in that time, the longest gap between them and
// the most fills that one slice took meanwhile
typedef struct {
  int unsigned core;
  int          accepted;
  int          latency;
  longint      others;
  int          gap;
  longint      fills;
} kd_tb_acquire_t;

kd_tb_acquire_t acquire_log           [     $];
longint         acquire_core_responses[ CORES];
longint         acquire_fills         [SLICES];
longint         acquire_others_at     [ CORES] [req_id_t];
int             acquire_accepted_at   [ CORES] [req_id_t];
longint         acquire_fills_at      [ CORES] [req_id_t] [SLICES];
int             acquire_quiet_since   [ CORES];
int             acquire_quiet_longest [ CORES];

function automatic longint responses_except(int unsigned core);
  longint total;
  total = 0;
  foreach (acquire_core_responses[other]) begin
    if (other != core) begin
      total += acquire_core_responses[other];
    end
  end
  return total;
endfunction

always @(posedge clk_i or negedge rst_ni) begin
  kd_tb_acquire_t entry;
  bit             answered[CORES];
  if (!rst_ni) begin
    foreach (acquire_others_at[core]) begin
      acquire_others_at[core].delete();
      acquire_accepted_at[core].delete();
      acquire_fills_at[core].delete();
    end
  end else begin
    for (int core = 0; core < CORES; core++) begin
      answered[core] = core_rsp_valid[core];
      if (core_rsp_valid[core]) begin
        acquire_core_responses[core]++;
      end
    end
    for (int slice = 0; slice < SLICES; slice++) begin
      if (r_valid[slice] && r_ready[slice] && r[slice].last) begin
        acquire_fills[slice]++;
      end
    end
    for (int core = 0; core < CORES; core++) begin
      if (acquire_accepted_at[core].num() != 0) begin
        for (int other = 0; other < CORES; other++) begin
          if (other != core && answered[other]) begin
            if (env.cycle - acquire_quiet_since[core] > acquire_quiet_longest[core]) begin
              acquire_quiet_longest[core] = env.cycle - acquire_quiet_since[core];
            end
            acquire_quiet_since[core] = env.cycle;
          end
        end
      end
      if (core_rsp_valid[core] && core_rsp[core].kind == RSP_FENCE
          && acquire_others_at[core].exists(
              core_rsp[core].id
          )) begin
        entry.core     = core;
        entry.accepted = acquire_accepted_at[core][core_rsp[core].id];
        entry.latency  = env.cycle - entry.accepted;
        entry.others   = responses_except(core) - acquire_others_at[core][core_rsp[core].id];
        entry.gap      = acquire_quiet_longest[core];
        if (env.cycle - acquire_quiet_since[core] > entry.gap) begin
          entry.gap = env.cycle - acquire_quiet_since[core];
        end
        entry.fills = 0;
        for (int slice = 0; slice < SLICES; slice++) begin
          if (acquire_fills[slice] - acquire_fills_at[core][core_rsp[core].id][slice] > entry.fills)
              begin
            entry.fills = acquire_fills[slice] - acquire_fills_at[core][core_rsp[core].id][slice];
          end
        end
        acquire_log.push_back(entry);
        acquire_others_at[core].delete(core_rsp[core].id);
        acquire_accepted_at[core].delete(core_rsp[core].id);
        acquire_fills_at[core].delete(core_rsp[core].id);
      end
      if (core_req_valid[core] && core_req_ready[core] && core_req[core].op == OP_FENCE
          && core_req[core].scope == SCOPE_SYS
          && core_req[core].fence inside {FENCE_ACQ, FENCE_ACQREL}) begin
        acquire_others_at[core][core_req[core].id]   = responses_except(core);
        acquire_accepted_at[core][core_req[core].id] = env.cycle;
        for (int slice = 0; slice < SLICES; slice++) begin
          acquire_fills_at[core][core_req[core].id][slice] = acquire_fills[slice];
        end
        acquire_quiet_since[core]   = env.cycle;
        acquire_quiet_longest[core] = 0;
      end
    end
  end
end

// Longest acceptance-to-answer time of a system acquire at the top level.
// The slice makes the serving advance within 2 x L2_SETS + 11 cycles of the
// acquire passing P3 when core requests wait, plus one per fill and per
// cycle a fill holds the data stage, and answers within 2 x CORES + 1
// cycles. The margin covers the acquiring core, the crossbar both ways and
// the requests ahead of the acquire in the ingress, which no rule bounds.
localparam int unsigned AcquirePathMargin = 256;

function automatic int acquire_bound(kd_tb_acquire_t entry);
  return 2 * int'(L2_SETS) + 11 + 2 * int'(CORES) + 1 + int'(AcquirePathMargin) + int'(entry.fills);
endfunction

// Requests of other cores keep at least every other slot of each slice
// while an acquire waits there. Their responses may pause only for the
// pipeline and crossbar latency and for fills ahead of them.
localparam int unsigned QuietMargin = 64;
localparam real ParkedShare = 0.4;

function automatic int quiet_bound(kd_tb_acquire_t entry);
  return int'(QuietMargin) + int'(entry.fills);
endfunction

// Age of the oldest system acquire still open, zero when none is
function automatic int oldest_open_acquire();
  int oldest;
  oldest = 0;
  foreach (acquire_accepted_at[core]) begin
    foreach (acquire_accepted_at[core][id]) begin
      if (env.cycle - acquire_accepted_at[core][id] > oldest) begin
        oldest = env.cycle - acquire_accepted_at[core][id];
      end
    end
  end
  return oldest;
endfunction

function automatic kd_tb_acquire_t last_acquire_of(int unsigned core);
  for (int position = acquire_log.size() - 1; position >= 0; position--) begin
    if (acquire_log[position].core == core) begin
      return acquire_log[position];
    end
  end
  env.fail($sformatf("no system acquire of core %0d was answered", core));
  return acquire_log[0];
endfunction

task automatic read_advances(output longint unsigned counts[SLICES]);
  for (int unsigned slice = 0; slice < SLICES; slice++) begin
    counter_read(CSR_SLICE_BASE + APB_ADDR_W'(slice) * CSR_SLICE_STRIDE + AdvancesOffset,
                 counts[slice]);
  end
endtask

// A system load of a new line in every slice. Each miss brings a fill
// through P3, which sets the stamp flag, so the next acquire must advance.
task automatic stamp_slices(int unsigned core, int unsigned number);
  kd_tb_record_stream record;
  kd_tb_op_t          ops    [$];
  for (int unsigned slice = 0; slice < SLICES; slice++) begin
    ops.push_back(load_op(acquire_line(number * SLICES + slice), SCOPE_SYS));
  end
  run_on(core, ops, record);
endtask

// One line in each of the first sets of every slice, so that no two share
// a set and none is evicted while they are loaded in turn
function automatic void resident_lines(int unsigned per_slice, longint unsigned tag,
                                       ref line_addr_t lines[$]);
  for (int unsigned slice = 0; slice < SLICES; slice++) begin
    for (int unsigned set = 0; set < per_slice; set++) begin
      lines.push_back(line_in_set(slice, set, tag));
    end
  end
endfunction

// Eight cores load resident lines at device scope and all acquire at one
// kernel boundary. Nothing is stamped between the first acquire and the
// last, so each slice must advance exactly once.
task automatic test_acq_burst(int unsigned rounds);
  kd_tb_random       random;
  kd_tb_list_stream  kernels   [ CORES];
  kd_tb_keyed_stream keyed;
  line_addr_t        pool      [     $];
  line_addr_t        stamped   [     $];
  byte_mask_t        host_masks[     $];
  line_data_t        host_data [     $];
  kd_tb_op_t         ops       [ CORES] [$];
  longint unsigned   opening   [SLICES];
  longint unsigned   closing   [SLICES];
  int unsigned       answered;
  int                boundary;
  int                waited;
  int unsigned       first;
  int                longest;

  random = random_for(50);
  resident_lines((L2_SETS < 64) ? L2_SETS / 2 : 64, 64'h6_1000, pool);
  first = acquire_log.size();
  for (int unsigned round = 0; round < rounds; round++) begin
    stamped.delete();
    host_masks.delete();
    host_data.delete();

    // A system line in every slice, rewritten by the host
    for (int unsigned slice = 0; slice < SLICES; slice++) begin
      stamped.push_back(acquire_line(5000 + round * SLICES + slice));
      host_masks.push_back(random.store_mask() | byte_mask_t'(1));
      host_data.push_back(random.line_data());
      ops[0].push_back(load_op(stamped[slice], SCOPE_SYS));
    end
    set_queue(0, ops[0]);
    ops[0].delete();
    wait_idle("system lines");
    foreach (stamped[position]) begin
      host_write(stamped[position], host_masks[position], host_data[position]);
    end

    // The pool is loaded last, so every line of it hits during the burst
    foreach (pool[position]) begin
      ops[position%CORES].push_back(load_op(pool[position], SCOPE_DEV));
    end
    for (int unsigned core = 0; core < CORES; core++) begin
      set_queue(core, ops[core]);
      ops[core].delete();
    end
    wait_idle("resident pool");
    read_advances(opening);

    boundary = env.cycle + 300;
    answered = acquire_log.size();
    for (int unsigned core = 0; core < CORES; core++) begin
      kernels[core]     = new(random_for(5100 + round * CORES + core), pool, SCOPE_DEV, boundary);
      env.streams[core] = kernels[core];
    end
    waited = 0;
    while (acquire_log.size() < answered + CORES) begin
      @(negedge clk_i);
      if (++waited > 20000) begin
        env.fail($sformatf(
                 "%0d of %0d acquires of the burst answered", acquire_log.size() - answered, CORES
                 ));
      end
    end
    repeat (100) @(negedge clk_i);
    foreach (kernels[core]) begin
      kernels[core].stop = 1'b1;
    end
    wait_idle($sformatf("burst %0d", round));
    read_advances(closing);
    for (int unsigned slice = 0; slice < SLICES; slice++) begin
      $display("[%0d] burst %0d: slice %0d advanced %0d times", env.cycle, round, slice,
               closing[slice] - opening[slice]);
      expect_count($sformatf("advances of slice %0d in burst %0d", slice, round),
                   int'(closing[slice] - opening[slice]), 1);
    end

    // Every core acquired after the host write
    for (int unsigned core = 0; core < CORES; core++) begin
      ops[core].delete();
      foreach (stamped[position]) begin
        ops[core].push_back(load_op(stamped[position], SCOPE_SYS));
      end
      run_keyed(core, ops[core], keyed);
      ops[core].delete();
      foreach (stamped[position]) begin
        expect_line(
            $sformatf("core %0d system load after burst %0d", core, round), stamped[position],
            keyed.answer(stamped[position], SCOPE_SYS), merged(
            kd_ref_memory::pattern(stamped[position]), host_masks[position], host_data[position]));
      end
    end
  end

  longest = 0;
  for (int unsigned position = first; position < acquire_log.size(); position++) begin
    longest = (acquire_log[position].latency > longest) ? acquire_log[position].latency : longest;
  end
  $display("burst acquires: %0d answered, longest %0d cycles", acquire_log.size() - first, longest);
  require("directed checks", longint'(directed_checks),
          longint'(rounds * (SLICES + CORES * SLICES)));
endtask

// The first cores stamp every slice and acquire, round after round, while
// the other cores load resident lines. Acquires that the wrap guard holds
// back must not stop the other cores.
task automatic test_acq_parked_stream(int unsigned wanted);
  kd_tb_random      random;
  kd_tb_pool_stream pools          [CORES];
  kd_tb_acquire_t   entry;
  int unsigned      parked;
  int unsigned      rounds;
  real              rate;
  real              lowest;
  int               longest;
  int               widest;
  longint           baseline_start;
  real              baseline;
  real              floor;
  kd_tb_stream      streams        [CORES];
  int unsigned      acquirers;
  int unsigned      logged;

  if (CORES < 2) begin
    env.fail("acq_parked_stream needs two cores");
  end
  random    = random_for(51);
  parked    = 0;
  rounds    = 0;
  lowest    = 1.0e9;
  longest   = 0;
  widest    = 0;
  // The first cores stamp every slice and acquire in turn, each with its
  // stamping loads issued back to back, so that advances come faster than
  // a pressed scrub pass ends. The remaining cores give the pressure.
  acquirers = (CORES >= 8) ? WrapCores : 1;
  start_pressure(acquirers, pools);
  memory_latency(plusarg_or("stamp_latency", NormalLatency));
  baseline_start = responses_except(0);
  repeat (1000) @(negedge clk_i);
  baseline = real'(responses_except(0) - baseline_start) / 1000.0;
  $display("[%0d] other cores complete %0.2f requests per cycle with no acquire open", env.cycle,
           baseline);
  for (int unsigned core = 0; core < acquirers; core++) begin
    streams[core] = new();
    for (int unsigned round = 0; round < ParkRoundLimit; round++) begin
      for (int unsigned slice = 0; slice < SLICES; slice++) begin
        streams[core].queue.push_back(
            load_op(acquire_line((5200 + round * acquirers + core) * SLICES + slice), SCOPE_SYS));
      end
      streams[core].queue.push_back(fence_op(FENCE_ACQ, SCOPE_SYS));
    end
  end
  logged = acquire_log.size();
  for (int unsigned core = 0; core < acquirers; core++) begin
    env.streams[core] = streams[core];
    repeat (WrapStagger) @(negedge clk_i);
  end
  while (parked < wanted) begin
    while (logged == acquire_log.size()) begin
      @(negedge clk_i);
    end
    entry = acquire_log[logged];
    logged++;
    if (entry.core != 0) begin
      continue;
    end
    rounds++;
    if (entry.latency > int'(ParkedLatency)) begin
      parked++;
      rate = real'(entry.others) / real'(entry.latency);
      $display(
          "[%0d] acquire held %0d cycles in round %0d: other cores completed %0d (%0.2f per cycle), longest gap %0d cycles, %0d fills",
          env.cycle, entry.latency, rounds, entry.others, rate, entry.gap, entry.fills);
      lowest  = (rate < lowest) ? rate : lowest;
      longest = (entry.latency > longest) ? entry.latency : longest;
      widest  = (entry.gap > widest) ? entry.gap : widest;
      // Every other slot gives the pool loads at least about half their rate
      floor   = ParkedShare * baseline * real'(entry.latency);
      if (real'(entry.others) < floor) begin
        env.fail($sformatf(
                 "other cores completed %0d requests in %0d cycles of a held acquire, below %0.0f",
                 entry.others,
                 entry.latency,
                 floor
                 ));
      end
      if (entry.gap > quiet_bound(entry)) begin
        env.fail($sformatf(
                 "other cores saw no response for %0d cycles while an acquire was held, above %0d",
                 entry.gap,
                 quiet_bound(
                     entry
                 )
                 ));
      end
      if (entry.latency > acquire_bound(entry)) begin
        env.fail(
            $sformatf(
            "held acquire answered after %0d cycles, above %0d", entry.latency, acquire_bound(entry)
            ));
      end
    end
    if (rounds >= ParkRoundLimit && parked < wanted) begin
      env.fail($sformatf(
               "only %0d of %0d acquires held by the guard in %0d rounds", parked, wanted, rounds));
    end
  end
  for (int unsigned core = 0; core < acquirers; core++) begin
    streams[core].queue.delete();
  end
  for (int unsigned core = 0; core < acquirers; core++) begin
    settle_core(core);
  end
  stop_pressure(acquirers, pools);
  $display(
      "held acquires: %0d in %0d rounds, longest %0d cycles, lowest rate of the other cores %0.2f per cycle, longest gap %0d cycles",
      parked, rounds, longest, lowest, widest);
endtask

// Core 0 stamps and acquires until an acquire stays open past the parked
// latency, and fails when the guard never closes.
task automatic park_an_acquire(int unsigned number);
  kd_tb_stream stream;
  int          waited;
  stream = new();
  for (int unsigned round = 0; round < ParkRoundLimit; round++) begin
    for (int unsigned slice = 0; slice < SLICES; slice++) begin
      stream.queue.push_back(load_op(acquire_line((number + round) * SLICES + slice), SCOPE_SYS));
    end
    stream.queue.push_back(fence_op(FENCE_ACQ, SCOPE_SYS));
  end
  env.streams[0] = stream;
  waited         = 0;
  while (oldest_open_acquire() <= int'(ParkedLatency)) begin
    @(negedge clk_i);
    if (core_quiet(0)) begin
      env.fail($sformatf("no acquire held by the guard in %0d rounds", ParkRoundLimit));
    end
  end
  stream.queue.delete();
endtask

// --------------------------------------------------------------------------
// Advances faster than a pressed scrub pass
// --------------------------------------------------------------------------

// Memory latency while stamped acquires are made back to back
localparam int unsigned Guard2Latency = 32;

// Two cores in turn stamp every slice with system loads and acquire. The
// loads of a round are issued once the acquire of the round before waits
// on nothing but the slices. Their fills then pass P3 behind its advance,
// because the memory read takes longer than the acquire's way to P3, and
// the read hides the acquire's own latency. With a limit the rounds stop
// as soon as an acquire has been open longer than that, and held reports
// it.
task automatic guard2_stamped_acquires(int unsigned first_core, int unsigned number,
                                       int unsigned rounds, int limit, output bit held);
  kd_tb_stream stream;
  int unsigned core;
  int unsigned made;
  int          started;

  held    = 1'b0;
  made    = 0;
  started = env.cycle;
  for (int unsigned round = 0; round < rounds && !held; round++) begin
    core = first_core + round % 2;
    while (!core_quiet(
        core
    ) && !held) begin
      @(negedge clk_i);
      held = limit > 0 && oldest_open_acquire() > limit;
    end
    if (held) begin
      break;
    end

    stream = new();
    for (int unsigned slice = 0; slice < SLICES; slice++) begin
      stream.queue.push_back(load_op(acquire_line((number + round) * SLICES + slice), SCOPE_SYS));
    end
    stream.queue.push_back(fence_op(FENCE_ACQ, SCOPE_SYS));
    env.streams[core] = stream;
    made++;

    while (!(acquire_started[core].num() != 0 && env.outstanding[core] == 1) && !core_quiet(
        core
    ) && !held) begin
      @(negedge clk_i);
      held = limit > 0 && oldest_open_acquire() > limit;
    end
  end

  // Every round made, or the held acquire reached
  while (!held && !(core_quiet(
      first_core
  ) && core_quiet(
      first_core + 1
  ))) begin
    @(negedge clk_i);
    held = limit > 0 && oldest_open_acquire() > limit;
  end
  $display("[%0d] %0d stamped rounds in %0d cycles at a memory latency of %0d", env.cycle, made,
           env.cycle - started, env.latency);
endtask

// Reset while acquires of several cores are held by the wrap guard. Every
// core has a load, an acquire and a load waiting, taken in the first cycle
// of ready after reset.
task automatic test_acq_reset_parked(int unsigned rounds);
  kd_tb_random      random;
  kd_tb_pool_stream pools         [ CORES];
  line_addr_t       lines         [     $];
  longint unsigned  counts        [SLICES];
  int unsigned      open_at_reset;
  int unsigned      pressure_core;
  bit               held;

  random        = random_for(52);
  pressure_core = (CORES > 4) ? 4 : 2;
  for (int unsigned round = 0; round < rounds; round++) begin
    lines.delete();
    for (int unsigned line = 0; line < 4; line++) begin
      lines.push_back(acquire_line(5400 + round * 100 + line));
    end
    if (pressure_core < CORES) begin
      start_pressure(pressure_core, pools);
    end
    // Cores 0 and 1 stamp and acquire in turn until the guard holds one,
    // and more cores acquire behind it. A pass that ends first answers them
    // all, and the attempt is made again.
    open_at_reset = 0;
    for (int unsigned attempt = 0; attempt < 4 && open_at_reset == 0; attempt++) begin
      memory_latency(Guard2Latency);
      guard2_stamped_acquires(0, 5500 + round * 1000 + attempt * 250, ParkRoundLimit, ParkedLatency,
                              held);
      memory_latency(NormalLatency);
      if (!held) begin
        env.fail($sformatf("no acquire held by the guard in %0d rounds", ParkRoundLimit));
      end
      for (int unsigned core = 2; core < pressure_core; core++) begin
        set_queue(core, '{fence_op(FENCE_ACQ, SCOPE_SYS)});
      end
      repeat (8 + random.below(ParkedLatency / 4)) @(negedge clk_i);
      open_at_reset = acquires_open();
      if (open_at_reset == 0) begin
        do begin @(negedge clk_i);
            end while (!(core_quiet(0) && core_quiet(1)));
      end
    end
    $display("[%0d] reset with %0d system acquires open, the oldest for %0d cycles", env.cycle,
             open_at_reset, oldest_open_acquire());
    if (open_at_reset == 0) begin
      env.fail("every held acquire was answered before the reset, four times");
    end
    env.hold_in_reset = 1'b1;
    present_through_reset(lines);
    apply_reset();
    env.hold_in_reset = 1'b0;
    settle();

    // Counters restart at reset. Each core has made one acquire since.
    read_advances(counts);
    for (int unsigned slice = 0; slice < SLICES; slice++) begin
      $display("[%0d] slice %0d advanced %0d times since the reset", env.cycle, slice,
               counts[slice]);
      if (counts[slice] > CORES) begin
        env.fail($sformatf(
                 "slice %0d counts %0d advances after %0d acquires since reset",
                 slice,
                 counts[slice],
                 CORES
                 ));
      end
    end
    epoch_rounds(EpochSpan + 2, 5400 + round * 100 + 50);
  end
  require("directed checks", longint'(directed_checks), longint'(rounds * (EpochSpan + 2)));
endtask

// Core 0 stamps every slice and four cores acquire together, round after
// round, under load from the other cores. Every round must cost exactly one
// advance per slice, and when the guard holds the acquires one delayed
// advance must answer them all together.
task automatic test_acq_parked_share(int unsigned wanted);
  kd_tb_random       random;
  kd_tb_pool_stream  pools         [ CORES];
  kd_tb_keyed_stream keyed;
  kd_tb_acquire_t    entry;
  line_addr_t        line;
  line_data_t        seen;
  byte_mask_t        host_mask;
  line_data_t        host_data;
  longint unsigned   opening       [SLICES];
  longint unsigned   closing       [SLICES];
  int unsigned       answered;
  int                waited;
  int                first_answer;
  int                last_answer;
  int                held_latency;
  int unsigned       held;
  int unsigned       rounds;
  int unsigned       saved_latency;

  if (CORES < 8) begin
    env.fail("acq_parked_share needs eight cores");
  end
  random = random_for(56);
  held   = 0;
  rounds = 0;
  start_pressure(4, pools);
  read_advances(opening);

  // Every round waits for its stamping reads, so fast reads let the rounds
  // advance faster than a pressed scrub pass ends
  saved_latency = env.latency;
  memory_latency(ShareLatency);
  while (held < wanted) begin
    if (rounds >= ParkRoundLimit) begin
      env.fail($sformatf("the guard held the acquires in %0d of %0d rounds", held, rounds));
    end

    // The first stamped line is rewritten by the host before the acquires
    stamp_slices(0, 6700 + rounds);
    line      = acquire_line((6700 + rounds) * SLICES);
    host_mask = random.store_mask() | byte_mask_t'(1);
    host_data = random.line_data();
    host_write(line, host_mask, host_data);

    answered = acquire_log.size();
    for (int unsigned core = 0; core < 4; core++) begin
      set_queue(core, '{fence_op(FENCE_ACQ, SCOPE_SYS)});
    end
    waited = 0;
    while (acquire_log.size() < answered + 4) begin
      @(negedge clk_i);
      if (++waited > 4 * int'(L2_SETS + AcquirePathMargin)) begin
        env.fail(
            $sformatf(
            "%0d of 4 acquires answered after %0d cycles", acquire_log.size() - answered, waited));
      end
    end
    rounds++;

    first_answer = 1 << 30;
    last_answer  = 0;
    held_latency = 1 << 30;
    for (int unsigned position = answered; position < acquire_log.size(); position++) begin
      entry = acquire_log[position];
      first_answer = (entry.accepted + entry.latency < first_answer) ?
          entry.accepted + entry.latency : first_answer;
      last_answer  = (entry.accepted + entry.latency > last_answer) ?
          entry.accepted + entry.latency : last_answer;
      held_latency = (entry.latency < held_latency) ? entry.latency : held_latency;
    end
    if (held_latency > int'(ParkedLatency)) begin
      held++;
      $display(
          "[%0d] round %0d: four acquires held at least %0d cycles, answered within %0d cycles of each other",
          env.cycle, rounds, held_latency, last_answer - first_answer);
      if (last_answer - first_answer > int'(CORES) + 16) begin
        env.fail(
            $sformatf(
            "held acquires answered over %0d cycles, not by one advance", last_answer - first_answer
            ));
      end
      for (int unsigned core = 0; core < 4; core++) begin
        run_keyed(core, '{load_op(line, SCOPE_SYS)}, keyed);
        expect_line($sformatf("core %0d system load after round %0d", core, rounds), line,
                    keyed.answer(line, SCOPE_SYS), merged(
                    kd_ref_memory::pattern(line), host_mask, host_data));
      end
    end
  end

  // Each round stamps every slice once, so it costs exactly one advance
  settle_core(0);
  memory_latency(saved_latency);
  read_advances(closing);
  for (int unsigned slice = 0; slice < SLICES; slice++) begin
    expect_count($sformatf("advances of slice %0d in %0d rounds of four acquires", slice, rounds),
                 int'(closing[slice] - opening[slice]), int'(rounds));
  end
  stop_pressure(4, pools);
  $display("four acquires held together in %0d of %0d rounds", held, rounds);
  require("directed checks", longint'(directed_checks), longint'(SLICES + 4 * wanted));
endtask

// Evicting stores from the given cores over the sets of the given lines
function automatic void start_evictors(int unsigned first_core, int unsigned last_core,
                                       line_addr_t lines[$], int start, int unsigned gap,
                                       ref kd_tb_evictor_stream evictors[CORES]);
  bit listed[int unsigned];
  for (int unsigned core = first_core; core <= last_core; core++) begin
    evictors[core] =
        new(random_for(5600 + core), EvictorTagBase + 64'(core) * 64'h1_0000, start, gap);
    listed.delete();
    foreach (lines[position]) begin
      if (!listed.exists(
              slice_of_line(lines[position]) * L2_SETS + set_of_line(lines[position])
          )) begin
        listed[slice_of_line(lines[position])*L2_SETS+set_of_line(lines[position])] = 1'b1;
        evictors[core].add_set(slice_of_line(lines[position]), set_of_line(lines[position]));
      end
    end
    env.streams[core] = evictors[core];
  end
endfunction

task automatic stop_evictors(int unsigned first_core, int unsigned last_core,
                             ref kd_tb_evictor_stream evictors[CORES]);
  for (int unsigned core = first_core; core <= last_core; core++) begin
    evictors[core].stop = 1'b1;
  end
endtask

// Scrub passes ended since reset and the last set scrubbed, per slice,
// from the scrub ports of kd_epoch
int unsigned scrub_passes_ended[SLICES];
int unsigned scrub_last_set    [SLICES];

for (genvar slice = 0; slice < SLICES; slice++) begin : gen_scrub_watch
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      scrub_passes_ended[slice] = 0;
      scrub_last_set[slice]     = 0;
    end else if (u_dut.g_slice[slice].u_slice.u_epoch.scrub_done_i) begin
      scrub_last_set[slice] = 32'(u_dut.g_slice[slice].u_slice.u_epoch.scrub_done_set_i);
      if (scrub_last_set[slice] == L2_SETS - 1) scrub_passes_ended[slice]++;
    end
  end
end

function automatic int unsigned scrub_passes_fewest();
  int unsigned fewest;
  fewest = scrub_passes_ended[0];
  foreach (scrub_passes_ended[slice]) begin
    if (scrub_passes_ended[slice] < fewest) fewest = scrub_passes_ended[slice];
  end
  return fewest;
endfunction

function automatic int unsigned scrub_passes_most();
  int unsigned most;
  most = scrub_passes_ended[0];
  foreach (scrub_passes_ended[slice]) begin
    if (scrub_passes_ended[slice] > most) most = scrub_passes_ended[slice];
  end
  return most;
endfunction

function automatic string scrub_progress();
  string text;
  text = "";
  for (int unsigned slice = 0; slice < SLICES; slice++) begin
    text = {
      text,
      $sformatf(
          " slice %0d %0d passes, set %0d;", slice, scrub_passes_ended[slice], scrub_last_set[slice]
      )
    };
  end
  return text;
endfunction

// Review row 19. The host rewrites bytes of fresh, full, dirty S lines
// while the guard holds an acquire back, and the other cores evict those
// lines as the guard opens. A victim whose write-back entry stayed current
// across the advance would be forwarded to the system loads that follow.
task automatic test_acq_guard_victims(int unsigned wanted);
  kd_tb_random         random;
  kd_tb_pool_stream    pools     [ CORES];
  kd_tb_evictor_stream evictors  [ CORES];
  kd_tb_keyed_stream   keyed;
  kd_tb_record_stream  preparers [ CORES];
  kd_tb_acquire_t      entry;
  line_addr_t          lines     [     $];
  line_data_t          gpu_data  [     $];
  line_data_t          host_data [     $];
  kd_tb_op_t           ops       [     $];
  longint unsigned     counts    [SLICES];
  byte_mask_t          host_mask;
  bit                  held;
  int unsigned         parked;
  int unsigned         rounds;
  int unsigned         near;
  int unsigned         gaps      [     4] = '{0, 2, 6, 12};
  int unsigned         preparing;
  int unsigned         releaser;
  int unsigned         waited;

  if (CORES < 8) begin
    env.fail("acq_guard_victims needs eight cores");
  end
  random    = random_for(53);
  host_mask = byte_mask_t'(1) << 8;
  preparing = plusarg_or("preparers", 4);
  releaser  = preparing;
  if (preparing < 4 || preparing > CORES - 2) begin
    env.fail($sformatf("acq_guard_victims takes 4 to %0d preparers", CORES - 2));
  end
  parked = 0;
  rounds = 0;
  while (parked < wanted) begin
    if (rounds >= 2 * wanted) begin
      env.fail($sformatf("the guard held the acquire in %0d of %0d rounds", parked, rounds));
    end

    // From reset the epoch and the floor are both 0, and pressure on cores
    // 2 to 7 keeps the first scrub pass running through the advances
    apply_reset();
    start_pressure(2, pools);
    memory_latency(plusarg_or("guard_latency", Guard2Latency));
    guard2_stamped_acquires(0, 5700 + rounds * 32, EpochSpan - 1, 0, held);

    // The pressed first pass began at epoch 1 and ends soon after the
    // stamped rounds. Once it has ended in every slice the floor is 1, and
    // one more advance brings the epoch to 0, so that the guard stays closed
    // until the second pass ends.
    waited = 0;
    while (scrub_passes_fewest() < 1 && waited < 4 * L2_SETS) begin
      @(negedge clk_i);
      waited++;
    end
    if (scrub_passes_fewest() != 1 || scrub_passes_most() != 1) begin
      env.fail($sformatf("round %0d: first scrub passes not timed,%s", rounds + 1, scrub_progress()
               ));
    end
    guard2_stamped_acquires(0, 5700 + rounds * 32 + 16, 1, 0, held);
    $display("[%0d] round %0d: %0d stamped advances, the last %0d cycles after the rounds,%s",
             env.cycle, rounds + 1, EpochSpan, waited, scrub_progress());
    read_advances(counts);
    for (int unsigned slice = 0; slice < SLICES; slice++) begin
      expect_count($sformatf("advances of slice %0d before the held acquire", slice),
                   int'(counts[slice]), int'(EpochSpan));
    end

    // Full, dirty S lines in two sets of every slice, stamped in the last
    // epoch before the guard
    lines.delete();
    gpu_data.delete();
    host_data.delete();
    ops.delete();
    for (int unsigned slice = 0; slice < SLICES; slice++) begin
      for (int unsigned way = 0; way < 2 * L2_WAYS; way++) begin
        lines.push_back(line_in_set(
                        slice, 40 + rounds * 2 + way % 2, 64'h6_2000 + 64'(rounds * 64 + way)));
      end
    end
    // The preparing cores share the lines, each loading its own before
    // storing
    for (int unsigned core = 2; core < preparing; core++) begin
      pools[core].stop = 1'b1;
    end
    foreach (lines[position]) begin
      gpu_data.push_back(random.line_data());
      host_data.push_back(random.line_data());
    end
    for (int unsigned core = 0; core < preparing; core++) begin
      settle_core(core);
      ops.delete();
      for (int unsigned position = core; position < lines.size(); position += preparing) begin
        ops.push_back(load_op(lines[position], SCOPE_SYS));
      end
      for (int unsigned position = core; position < lines.size(); position += preparing) begin
        ops.push_back(store_op(lines[position], SCOPE_SYS, byte_mask_t'(1), gpu_data[position]));
      end
      preparers[core]       = new();
      preparers[core].queue = ops;
      env.streams[core]     = preparers[core];
    end
    for (int unsigned core = 0; core < preparing; core++) begin
      settle_core(core);
    end
    $display("[%0d] round %0d: %0d lines loaded and stored,%s", env.cycle, rounds + 1,
             lines.size(), scrub_progress());
    foreach (lines[position]) begin
      host_write(lines[position], host_mask, host_data[position]);
    end

    // Writes answer late, so evicted entries stay in the write-back buffer
    memory_latency(400);
    // Every other round a release drains the same lines as the guard opens
    if (rounds % 2 == 1) begin
      pools[releaser].stop = 1'b1;
    end
    repeat (40) @(negedge clk_i);
    start_evictors(1, 3, lines, env.cycle + 4 + 12 * (rounds % 3), gaps[rounds%4], evictors);
    if (rounds % 2 == 1) begin
      set_queue(releaser, '{fence_op(FENCE_REL, SCOPE_SYS)});
    end
    $display("[%0d] round %0d: acquire sent,%s", env.cycle, rounds + 1, scrub_progress());
    system_acquire(0);
    entry = last_acquire_of(0);
    stop_evictors(1, 3, evictors);
    memory_latency(NormalLatency);
    rounds++;
    near = 0;
    foreach (lines[position]) begin
      near += acquire_aw_cycle.exists(lines[position]) &&
          acquire_aw_cycle[lines[position]] > entry.accepted + entry.latency - 80 &&
          acquire_aw_cycle[lines[position]] <= entry.accepted + entry.latency;
    end
    $display(
        "[%0d] round %0d: acquire answered after %0d cycles, evictor gap %0d, %0s, %0d stores, %0d prepared lines written in the last 80 cycles",
        env.cycle, rounds, entry.latency, gaps[(rounds-1)%4],
        ((rounds - 1) % 2 == 1) ? "release drain" : "no release",
        evictors[1].count + evictors[2].count + evictors[3].count, near);
    parked += entry.latency > int'(ParkedLatency);
    if (entry.latency > acquire_bound(entry)) begin
      env.fail(
          $sformatf(
          "held acquire answered after %0d cycles, above %0d", entry.latency, acquire_bound(entry)
          ));
    end

    // The acquiring core reads every line back at system scope
    ops.delete();
    foreach (lines[position]) begin
      ops.push_back(load_op(lines[position], SCOPE_SYS));
    end
    run_keyed(0, ops, keyed);
    foreach (lines[position]) begin
      expect_line($sformatf("system load after the held acquire, round %0d", rounds),
                  lines[position], keyed.answer(lines[position], SCOPE_SYS), merged(
                  merged(
                      kd_ref_memory::pattern(lines[position]), byte_mask_t'(1), gpu_data[position]
                  ),
                  host_mask,
                  host_data[position]
                  ));
    end
    stop_pressure(releaser, pools);
    settle();
  end
  require("rounds with the acquire held", longint'(parked), longint'(wanted));
endtask

// From reset, 15 advances under load close the guard. Cores 1 to 3 then
// stream evicting stores and core 0 acquires once more, so the acquire
// waits on the guard and then on the write-back hold under the stores.
task automatic evict_guard_rounds(int unsigned rounds, output int unsigned held);
  kd_tb_pool_stream    pools   [CORES];
  kd_tb_evictor_stream evictors[CORES];
  kd_tb_acquire_t      entry;
  line_addr_t          targets [    $];
  bit                  stamped;

  held = 0;
  for (int unsigned slice = 0; slice < SLICES; slice++) begin
    for (int unsigned set = 0; set < 4; set++) begin
      targets.push_back(line_in_set(slice, 100 + set, 64'h6_3000));
    end
  end
  for (int unsigned round = 0; round < rounds; round++) begin
    apply_reset();
    start_pressure(2, pools);
    // The test list gives a short latency here, because rounds at 32 cycles
    // of latency are too slow to reach the guard before the pressed pass ends
    memory_latency(plusarg_or("guard_latency", Guard2Latency));
    guard2_stamped_acquires(0, 6300 + round * 32, EpochSpan - 1, 0, stamped);
    for (int unsigned core = 2; core < 4; core++) begin
      pools[core].stop = 1'b1;
    end
    start_evictors(1, 3, targets, env.cycle + 2, 0, evictors);
    repeat (100) @(negedge clk_i);
    stamp_slices(0, 6300 + round * 32 + 31);
    acquire_within(0, 4 * (L2_SETS + AcquirePathMargin));
    memory_latency(NormalLatency);
    entry = last_acquire_of(0);
    held += entry.latency > int'(ParkedLatency);
    $display(
        "[%0d] round %0d: acquire under evicting stores answered after %0d cycles (bound %0d), %0d stores",
        env.cycle, round, entry.latency, acquire_bound(entry),
        evictors[1].count + evictors[2].count + evictors[3].count);
    if (entry.latency > acquire_bound(entry)) begin
      env.fail($sformatf(
               "acquire answered after %0d cycles with the guard closed under evicting stores, above %0d",
               entry.latency,
               acquire_bound(
                   entry
               )
               ));
    end
    stop_evictors(1, 3, evictors);
    stop_pressure(4, pools);
  end
endtask

// Review row 20. Three cores stream evicting stores while a fourth makes
// system acquires. Every acquire must be answered within the stated wait.
// With pressure, loads from the remaining cores starve the scrubber so that
// the guard closes and some acquires wait on it under the stores.
task automatic test_acq_evict_stream(int unsigned count, bit pressure);
  kd_tb_random         random;
  kd_tb_evictor_stream evictors[CORES];
  kd_tb_pool_stream    pools   [CORES];
  kd_tb_acquire_t      entry;
  line_addr_t          targets [    $];
  int                  longest;
  longint              total;
  int unsigned         evicted;
  int unsigned         held;

  if (CORES < 4 || (pressure && CORES < 8)) begin
    env.fail("acq_evict_stream needs four cores, and eight with pressure");
  end
  random = random_for(54);
  held   = 0;
  if (pressure) begin
    evict_guard_rounds(count, held);
    require("acquires held on the guard", longint'(held), longint'(count / 2));
    return;
  end
  for (int unsigned slice = 0; slice < SLICES; slice++) begin
    for (int unsigned set = 0; set < 4; set++) begin
      targets.push_back(line_in_set(slice, 100 + set, 64'h6_3000));
    end
  end
  start_evictors(1, 3, targets, env.cycle + 2, 0, evictors);
  repeat (600) @(negedge clk_i);

  longest = 0;
  total   = 0;
  for (int unsigned round = 0; round < count; round++) begin
    stamp_slices(0, 6000 + round);
    acquire_within(0, 4 * (L2_SETS + AcquirePathMargin));
    entry = last_acquire_of(0);
    total += entry.latency;
    longest = (entry.latency > longest) ? entry.latency : longest;
    held += entry.latency > int'(ParkedLatency);
    if (entry.latency > acquire_bound(entry)) begin
      env.fail($sformatf(
               "acquire %0d answered after %0d cycles under evicting stores, above %0d",
               round,
               entry.latency,
               acquire_bound(
                   entry
               )
               ));
    end
  end
  evicted = evictors[1].count + evictors[2].count + evictors[3].count;
  stop_evictors(1, 3, evictors);
  settle();
  $display(
      "acquires under evicting stores: %0d, average %0.1f cycles, longest %0d (bound %0d without fills), %0d held on the guard, %0d stores",
      count, real'(total) / real'(count), longest,
      2 * int'(L2_SETS) + 11 + int'(CORES) + int'(AcquirePathMargin), held, evicted);
  require("evicting stores", longint'(evicted), longint'(count * 20));
endtask

// A system acquire that must be answered within the limit, while other
// cores may keep the block busy
task automatic acquire_within(int unsigned core, int unsigned limit);
  kd_tb_record_stream record;
  int                 waited;
  record            = new();
  record.queue      = '{fence_op(FENCE_ACQ, SCOPE_SYS)};
  env.streams[core] = record;
  waited            = 0;
  do begin
    @(negedge clk_i);
    if (++waited > int'(limit)) begin
      env.fail($sformatf("core %0d system acquire not answered within %0d cycles", core, limit));
    end
  end while (!core_quiet(
      core
  ));
endtask

// Review row 21. Core 0 misses on a line at system scope and the host
// rewrites it once the read is out. Core 1 acquires with the stamp flag of
// the line's slice clear, at every cycle from well before the fill to well
// after it. Before the fill passes P3 the acquire clears the current bits
// without an advance, and after it the acquire advances. Either way a
// system load behind the acquire must see the host's bytes.
task automatic test_acq_noadvance_sweep(int unsigned span);
  kd_tb_random       random;
  kd_tb_timed_stream loader;
  kd_tb_timed_stream acquirer;
  line_addr_t        line;
  line_data_t        seen;
  line_data_t        expected;
  byte_mask_t        host_mask;
  line_data_t        host_data;
  longint unsigned   opening      [SLICES];
  longint unsigned   closing      [SLICES];
  int                fill_delay;
  int                start;
  int                offset;
  int unsigned       number;
  int unsigned       slice;
  int unsigned       without;
  int unsigned       with_advance;
  int                last_without;
  int                first_with;
  int unsigned       steps;

  if (CORES < 2) begin
    env.fail("acq_noadvance_sweep needs two cores");
  end
  random       = random_for(55);
  number       = 6200;
  without      = 0;
  with_advance = 0;
  last_without = -1000;
  first_with   = 1000;
  steps        = 0;

  // Load acceptance to first read beat on an idle block
  line         = acquire_line(number++);
  loader       = new();
  loader.add(load_op(line, SCOPE_SYS), env.cycle + 2);
  env.streams[0] = loader;
  settle();
  fill_delay = directed_first_beat[line] - directed_load_taken[line];
  $display("[%0d] first read beat %0d cycles after the load", env.cycle, fill_delay);

  for (int step = -int'(span); step <= int'(span); step++) begin
    line      = acquire_line(number++);
    slice     = slice_of_line(line);
    host_mask = random.store_mask() | byte_mask_t'(1);
    host_data = random.line_data();
    expected  = merged(kd_ref_memory::pattern(line), host_mask, host_data);

    // The advance of this acquire clears every stamp flag
    system_acquire(1);
    read_advances(opening);

    start    = env.cycle + 2;
    loader   = new();
    acquirer = new();
    loader.add(load_op(line, SCOPE_SYS), start);
    acquirer.add(fence_op(FENCE_ACQ, SCOPE_SYS), start + fill_delay + step);
    env.streams[0] = loader;
    wait_read(line, 0);
    host_write(line, host_mask, host_data);
    if (env.cycle >= start + fill_delay + step) begin
      env.fail($sformatf("step %0d: the acquire would be accepted before the host write", step));
    end
    env.streams[1] = acquirer;
    settle();
    read_advances(closing);
    offset = acquire_last_answer - directed_first_beat[line];
    steps++;
    if (closing[slice] == opening[slice]) begin
      without++;
      last_without = (step > last_without) ? step : last_without;
    end else begin
      with_advance++;
      first_with = (step < first_with) ? step : first_with;
    end
    $display("[%0d] step %0d: acquire answered %0d cycles after the first read beat, %0d advances",
             env.cycle, step, offset, closing[slice] - opening[slice]);

    system_load(1, line, seen);
    expect_line($sformatf("system load after the acquire at step %0d", step), line, seen, expected);
  end
  $display(
      "no-advance acquires at %0d steps up to step %0d, advancing acquires at %0d steps from step %0d",
      without, last_without, with_advance, first_with);
  require("steps with a no-advance acquire", longint'(without), longint'(span / 2));
  require("steps with an advancing acquire", longint'(with_advance), longint'(span / 4));
  require("directed checks", longint'(directed_checks), longint'(steps));
endtask

// --------------------------------------------------------------------------
// Dispatch
// --------------------------------------------------------------------------

task automatic run_acquire_test(string name, output bit found);
  int unsigned requests;
  if (!$value$plusargs("requests=%d", requests)) begin
    requests = 1000;
  end
  found = 1'b1;
  case (name)
    "uc4_host_rewrite":       test_uc4_host_rewrite(requests);
    "epoch_wrap_lag":         test_epoch_wrap_lag(2 * EpochSpan + 8);
    "fill_after_acquire":     test_fill_after_acquire(8);
    "sys_acquire_wb_forward": test_sys_acquire_wb_forward(4);
    "epoch_wrap_slow_fill":   test_epoch_wrap_slow_fill(2);
    "store_join_refetch":     test_store_join_refetch(6);
    "acquire_fill_targets":   test_acquire_fill_targets(6);
    "sys_store_epoch_wrap":   test_sys_store_epoch_wrap(2);
    "sys_join_forward":       test_sys_join_forward(4);
    "epoch_fill_p4":          test_epoch_fill_p4(24);
    "reset_mid_scrub":        test_reset_mid_scrub(2);
    "reset_mid_acquire":      test_reset_mid_acquire(2);
    "acq_burst":              test_acq_burst(3);
    "acq_parked_stream":      test_acq_parked_stream(3);
    "acq_reset_parked":       test_acq_reset_parked(2);
    "acq_guard_victims":      test_acq_guard_victims(4);
    "acq_evict_stream":       test_acq_evict_stream(24, 1'b0);
    "acq_evict_stream_guard": test_acq_evict_stream(4, 1'b1);
    "acq_parked_share":       test_acq_parked_share(3);
    "acq_noadvance_sweep":    test_acq_noadvance_sweep(24);
    "scope_load_bypass":      test_scope_load_bypass(4);
    default:                  found = 1'b0;
  endcase
endtask

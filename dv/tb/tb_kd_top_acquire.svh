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
// read again right after that acquire. Every other core keeps the slice
// pipelines busy throughout.
task automatic test_epoch_wrap_lag(int unsigned rounds);
  kd_tb_random      random;
  kd_tb_pool_stream pools           [CORES];
  line_addr_t       lines           [    $];
  byte_mask_t       host_masks      [    $];
  line_data_t       host_data       [    $];
  line_data_t       seen;
  line_data_t       expected;
  int unsigned      acquires_before;
  int unsigned      waited;
  int               started;
  longint           loads_before;

  if (rounds <= EpochSpan) begin
    env.fail($sformatf("epoch_wrap_lag needs more than %0d rounds", EpochSpan));
  end
  random = random_for(31);
  for (int unsigned round = 0; round < rounds; round++) begin
    lines.push_back(acquire_line(100 + round));
    host_masks.push_back(random.store_mask() | byte_mask_t'(1));
    host_data.push_back(random.line_data());
  end

  start_pressure(1, pools);
  acquires_before = acquire_latencies.size();
  loads_before    = env.loads_checked;
  started         = env.cycle;
  for (int unsigned round = 0; round < rounds; round++) begin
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
  $display("[%0d] %0d rounds in %0d cycles, %0d pool loads checked", env.cycle, rounds,
           env.cycle - started, env.loads_checked - loads_before);
  waited = report_acquires("epoch wrap under load", acquires_before);
  stop_pressure(1, pools);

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
    "scope_load_bypass":      test_scope_load_bypass(4);
    default:                  found = 1'b0;
  endcase
endtask

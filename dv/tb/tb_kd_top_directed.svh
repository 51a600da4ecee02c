// ============================================================================
// tb_kd_top_directed.svh
// Directed top-level tests for review findings
// ============================================================================

// --------------------------------------------------------------------------
// Directed streams
// --------------------------------------------------------------------------

// Keeps every good load answer, in answer order
class kd_tb_record_stream extends kd_tb_stream;

  line_data_t answers[$];

  virtual function void observe(kd_tb_op_t op, line_data_t data);
    if (op.op == OP_LOAD) begin
      answers.push_back(data);
    end
  endfunction

endclass

// Each operation is held back until its start cycle
class kd_tb_timed_stream extends kd_tb_record_stream;

  int starts[$];

  function void add(kd_tb_op_t op, int start);
    queue.push_back(op);
    starts.push_back(start);
  endfunction

  virtual function bit next(output kd_tb_op_t op);
    if (queue.size() == 0 || env.cycle < starts[0]) begin
      return 1'b0;
    end
    void'(starts.pop_front());
    return super.next(op);
  endfunction

endclass

// Polls a flag byte at device scope until it changes, then acquires and
// reads the data line at both scopes
class kd_tb_poll_stream extends kd_tb_record_stream;

  line_addr_t        flag;
  line_addr_t        data_line;
  logic        [7:0] idle_value;
  int unsigned       polls;
  int unsigned       limit;
  bit                polling;
  bit                seen;

  function new(line_addr_t flag, line_addr_t data_line, int unsigned limit);
    this.flag       = flag;
    this.data_line  = data_line;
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
    op      = load_op(flag, SCOPE_DEV);
    return 1'b1;
  endfunction

  virtual function void observe(kd_tb_op_t op, line_data_t data);
    if (!(op.op == OP_LOAD && op.addr == flag && op.scope == SCOPE_DEV && polling)) begin
      super.observe(op, data);
      return;
    end
    polling = 1'b0;
    polls++;
    if (byte_at(data, 0) != idle_value) begin
      seen = 1'b1;
      queue.push_back(fence_op(FENCE_ACQ, SCOPE_DEV));
      queue.push_back(load_op(data_line, SCOPE_WG));
      queue.push_back(load_op(data_line, SCOPE_DEV));
    end else if (polls > limit) begin
      env.fail($sformatf("flag 0x%09h still 0x%02h after %0d device polls", flag, idle_value, polls
               ));
    end
  endfunction

  virtual function bit done();
    return seen && !polling && queue.size() == 0;
  endfunction

endclass

// Writes the data line, releases and raises the flag once the poller has
// been running for a while
class kd_tb_flag_stream extends kd_tb_stream;

  kd_tb_poll_stream poller;
  int unsigned      polls_first;
  byte_mask_t       mask;
  line_data_t       data;
  bit               issued;
  int unsigned      polls_at_store;

  function new(kd_tb_poll_stream poller, int unsigned polls_first, byte_mask_t mask,
               line_data_t data);
    this.poller      = poller;
    this.polls_first = polls_first;
    this.mask        = mask;
    this.data        = data;
    this.issued      = 1'b0;
  endfunction

  virtual function bit next(output kd_tb_op_t op);
    line_data_t flag_data;
    if (!issued && poller.polls >= polls_first) begin
      issued         = 1'b1;
      polls_at_store = poller.polls;
      flag_data      = '0;
      flag_data[7:0] = ~poller.idle_value;
      queue.push_back(store_op(poller.data_line, SCOPE_DEV, mask, data));
      queue.push_back(fence_op(FENCE_REL, SCOPE_DEV));
      queue.push_back(store_op(poller.flag, SCOPE_DEV, byte_mask_t'(1), flag_data));
    end
    return super.next(op);
  endfunction

  virtual function bit done();
    return issued && queue.size() == 0;
  endfunction

endclass

// --------------------------------------------------------------------------
// Port monitors
// --------------------------------------------------------------------------

localparam int unsigned ReadIds = 1 << AXI_RID_W;
localparam int unsigned PollsFirst = 16;
localparam int unsigned PollLimit = 2000;
localparam kd_scope_e LoadScopes[3] = '{SCOPE_WG, SCOPE_DEV, SCOPE_SYS};

int unsigned directed_reads      [line_addr_t];
int          directed_first_beat [line_addr_t];
int          directed_load_taken [line_addr_t];
int          directed_store_taken[line_addr_t];
line_addr_t  directed_read_line  [     SLICES] [ReadIds];
bit          directed_beat_seen  [     SLICES] [ReadIds];
int unsigned directed_checks;

always @(posedge clk_i) begin
  line_addr_t line;
  if (rst_ni) begin
    for (int slice = 0; slice < SLICES; slice++) begin
      if (r_valid[slice] && r_ready[slice] && !directed_beat_seen[slice][r[slice].id]) begin
        directed_beat_seen[slice][r[slice].id]                      = 1'b1;
        directed_first_beat[directed_read_line[slice][r[slice].id]] = env.cycle;
      end
      if (ar_valid[slice] && ar_ready[slice]) begin
        line = line_addr_t'(ar[slice].addr >> OFFSET_W);
        directed_reads[line] = directed_reads.exists(line) ? directed_reads[line] + 1 : 1;
        directed_read_line[slice][ar[slice].id] = line;
        directed_beat_seen[slice][ar[slice].id] = 1'b0;
      end
    end
    for (int core = 0; core < CORES; core++) begin
      if (core_req_valid[core] && core_req_ready[core]) begin
        case (core_req[core].op)
          OP_LOAD:  directed_load_taken[core_req[core].addr] = env.cycle;
          OP_STORE: directed_store_taken[core_req[core].addr] = env.cycle;
          default:  ;
        endcase
      end
    end
  end
end

// --------------------------------------------------------------------------
// Helpers
// --------------------------------------------------------------------------

// Lines that no earlier step of the test has touched, so memory still holds
// the address pattern
function automatic line_addr_t fresh_line(int unsigned number);
  return line_in_set(number % SLICES, (number * 3) % L2_SETS, 64'h7_0000 + 64'(number));
endfunction

function automatic line_data_t merged(line_data_t old, byte_mask_t mask, line_data_t data);
  line_data_t result;
  result = old;
  for (int unsigned index = 0; index < LINE_BYTES; index++) begin
    if (mask[index]) begin
      result[index*8+:8] = data[index*8+:8];
    end
  end
  return result;
endfunction

function automatic void expect_line(string what, line_addr_t line, line_data_t seen,
                                    line_data_t expected);
  directed_checks++;
  for (int unsigned index = 0; index < LINE_BYTES; index++) begin
    if (byte_at(seen, index) != byte_at(expected, index)) begin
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

function automatic void expect_count(string what, int seen, int expected);
  directed_checks++;
  if (seen != expected) begin
    env.fail($sformatf("%s: %0d, expected %0d", what, seen, expected));
  end
endfunction

task automatic settle();
  do begin
    @(negedge clk_i);
  end while (!env.idle());
endtask

task automatic run_record(int unsigned core, kd_tb_op_t ops[$], output kd_tb_record_stream record);
  record            = new();
  record.queue      = ops;
  env.streams[core] = record;
  settle();
endtask

task automatic load_line(int unsigned core, line_addr_t line, kd_scope_e scope,
                         output line_data_t data);
  kd_tb_record_stream record;
  run_record(core, '{load_op(line, scope)}, record);
  if (record.answers.size() != 1) begin
    env.fail($sformatf("core %0d %s load of line 0x%09h gave no data", core, scope.name(), line));
  end
  data = record.answers[0];
endtask

task automatic store_line(int unsigned core, line_addr_t line, kd_scope_e scope, byte_mask_t mask,
                          line_data_t data);
  kd_tb_record_stream record;
  run_record(core, '{store_op(line, scope, mask, data)}, record);
endtask

// Release, then read back at device and workgroup scope from one core
task automatic read_back(int unsigned core, line_addr_t line, line_data_t expected, string what);
  kd_tb_record_stream record;
  run_record(core,
             '{fence_op(FENCE_REL, SCOPE_DEV), load_op(line, SCOPE_DEV), load_op(line, SCOPE_WG)},
             record);
  expect_count({what, ", answers after the release"}, record.answers.size(), 2);
  expect_line({what, ", device load after the release"}, line, record.answers[0], expected);
  expect_line({what, ", workgroup load after the release"}, line, record.answers[1], expected);
endtask

// --------------------------------------------------------------------------
// Tests
// --------------------------------------------------------------------------

// Core 0 holds a stale L1 copy while core 1 stores. Device and system loads
// must bypass the copy, and must remove it for the workgroup load behind.
task automatic test_stale_copy(int unsigned rounds);
  kd_tb_random        random;
  kd_tb_record_stream record;
  line_addr_t         line;
  line_data_t         seen;
  line_data_t         current;
  byte_mask_t         mask;
  line_data_t         data;
  int unsigned        stale_hits;
  kd_tb_poll_stream   poller;
  kd_tb_flag_stream   producer;
  line_addr_t         flag;
  line_addr_t         data_line;
  int unsigned        minimum_loads;

  if (CORES < 2) begin
    env.fail("stale_copy needs two cores");
  end
  random     = random_for(20);
  stale_hits = 0;

  for (int unsigned round = 0; round < rounds; round++) begin
    line    = fresh_line(100 + round);
    current = kd_ref_memory::pattern(line);
    load_line(0, line, SCOPE_WG, seen);
    expect_line("first workgroup load", line, seen, current);

    // Device part
    mask = random.store_mask() | byte_mask_t'(1);
    data = random.line_data();
    store_line(1, line, SCOPE_DEV, mask, data);
    load_line(0, line, SCOPE_WG, seen);
    stale_hits += (seen == current);
    current = merged(current, mask, data);
    load_line(0, line, SCOPE_DEV, seen);
    expect_line("device load after the other core's store", line, seen, current);
    load_line(0, line, SCOPE_WG, seen);
    expect_line("workgroup load after the device load", line, seen, current);

    // System part, again from a copy made stale by core 1
    mask = random.store_mask() | byte_mask_t'(1);
    data = random.line_data();
    store_line(1, line, SCOPE_DEV, mask, data);
    load_line(0, line, SCOPE_WG, seen);
    stale_hits += (seen == current);
    current = merged(current, mask, data);
    load_line(0, line, SCOPE_SYS, seen);
    expect_line("system load after the other core's store", line, seen, current);
    load_line(0, line, SCOPE_WG, seen);
    expect_line("workgroup load after the system load", line, seen, current);
  end
  $display("[%0d] %0d of %0d workgroup loads hit a stale copy", env.cycle, stale_hits, 2 * rounds);

  // Polling a flag whose stale copy sits in the L1
  flag      = fresh_line(200);
  data_line = fresh_line(201);
  run_record(0, '{load_op(flag, SCOPE_WG), load_op(data_line, SCOPE_WG)}, record);
  poller         = new(flag, data_line, PollLimit);
  mask           = random.store_mask() | byte_mask_t'(1);
  data           = random.line_data();
  producer       = new(poller, PollsFirst, mask, data);
  env.streams[0] = poller;
  env.streams[1] = producer;
  wait_idle("flag polling");
  $display("flag seen after %0d polls, %0d after the store was issued", poller.polls,
           poller.polls - producer.polls_at_store);
  expect_count("answers after the flag", poller.answers.size(), 2);
  current = merged(kd_ref_memory::pattern(data_line), mask, data);
  expect_line("workgroup load after the flag", data_line, poller.answers[0], current);
  expect_line("device load after the flag", data_line, poller.answers[1], current);

  minimum_loads = 7 * rounds + PollsFirst + 2;
  require("stale copies hit", longint'(stale_hits), 1);
  require("directed checks", longint'(directed_checks), longint'(5 * rounds + 3));
  require("loads checked", env.loads_checked, longint'(minimum_loads));
endtask

// A line whose read fails must be read again by the next load, at either
// scope, and then return good data
task automatic test_error_reload(int unsigned rounds);
  kd_tb_record_stream record;
  line_addr_t         line;
  line_data_t         seen;
  kd_scope_e          scope;
  longint             errors_before;

  for (int unsigned round = 0; round < rounds; round++) begin
    line                   = fresh_line(300 + round);
    scope                  = (round % 3 == 2) ? SCOPE_DEV : SCOPE_WG;

    // Only this read is in flight, so every beat of it fails
    env.errors_expected    = 1'b1;
    env.read_error_percent = 100;
    errors_before          = env.load_errors;
    record                 = new();
    record.queue           = '{load_op(line, scope)};
    env.streams[0]         = record;
    do begin
      @(negedge clk_i);
    end while (!directed_reads.exists(
        line
    ));
    env.read_error_percent = 0;
    settle();
    env.errors_expected = 1'b0;
    expect_count($sformatf("error answers to the %s load of 0x%09h", scope.name(), line),
                 int'(env.load_errors - errors_before), 1);

    load_line(0, line, scope, seen);
    expect_count($sformatf("reads of line 0x%09h after the second load", line),
                 directed_reads[line], 2);
    expect_line("load after the read error", line, seen, kd_ref_memory::pattern(line));
    load_line(0, line, SCOPE_WG, seen);
    expect_line("workgroup load after the reload", line, seen, kd_ref_memory::pattern(line));
    load_line(CORES - 1, line, SCOPE_WG, seen);
    expect_line("other core's load after the reload", line, seen, kd_ref_memory::pattern(line));
  end

  require("directed checks", longint'(directed_checks), longint'(5 * rounds));
  require("load errors", env.load_errors, longint'(rounds));
endtask

// A store that joins a load's miss shares its failed read, so it is answered
// with err and has no effect. A later load of the store's core reads memory
// again and returns the bytes from before the store. Two stores of core 1
// to another line of the slice come first, so that the order checker of the
// slice takes the failed store, and not the load ahead of it, as the first of
// its pair.
task automatic test_store_read_error(int unsigned rounds);
  kd_tb_random       random;
  kd_tb_timed_stream holder;
  kd_tb_timed_stream storer;
  line_addr_t        line;
  line_addr_t        other;
  line_data_t        seen;
  line_data_t        old;
  byte_mask_t        mask;
  line_data_t        data;
  longint            load_errors;
  longint            store_errors;
  int                start;

  random = random_for(23);
  for (int unsigned round = 0; round < rounds; round++) begin
    line                   = fresh_line(600 + round * 2 * SLICES);
    other                  = fresh_line(600 + round * 2 * SLICES + SLICES);
    old                    = kd_ref_memory::pattern(line);
    mask                   = random.store_mask() | byte_mask_t'(1);
    data                   = random.line_data();
    data[7:0]              = ~old[7:0];

    // Every read fails until the load's read is on the port
    env.errors_expected    = 1'b1;
    env.read_error_percent = 100;
    load_errors            = env.load_errors;
    store_errors           = env.store_errors;
    start                  = env.cycle + 2;
    holder                 = new();
    holder.add(store_op(other, SCOPE_DEV, random.store_mask(), random.line_data()), start);
    holder.add(store_op(other, SCOPE_DEV, random.store_mask(), random.line_data()), start);
    holder.add(load_op(line, SCOPE_DEV), start);
    storer = new();
    storer.add(store_op(line, SCOPE_DEV, mask, data), start + 30);
    env.streams[CORES-1] = holder;
    env.streams[0]       = storer;
    do begin
      @(negedge clk_i);
    end while (!directed_reads.exists(
        line
    ));
    env.read_error_percent = 0;
    settle();
    env.errors_expected = 1'b0;
    expect_count($sformatf("error answers to the load of 0x%09h", line),
                 int'(env.load_errors - load_errors), 1);
    expect_count("error answers to the joined store", int'(env.store_errors - store_errors), 1);

    load_line(0, line, SCOPE_DEV, seen);
    expect_line("load after the failed store", line, seen, old);
  end

  require("directed checks", longint'(directed_checks), longint'(3 * rounds));
endtask

// A store whose acceptance is swept through the cycles around its line's
// fill, each followed by a release that must complete and a read-back
task automatic test_fill_store_sweep(int unsigned span);
  kd_tb_random       random;
  kd_tb_timed_stream loader;
  kd_tb_timed_stream storer;
  line_addr_t        line;
  line_data_t        old;
  byte_mask_t        mask;
  line_data_t        data;
  int                fill_delay;
  int                start;
  int                offset;
  int unsigned       number;
  int unsigned       covered;
  bit                offsets     [int];
  kd_scope_e         load_scope;
  kd_scope_e         store_scope;
  bit                same_core;
  int unsigned       loader_core;

  random = random_for(21);
  number = 400;

  // Load to first read beat on an idle block
  line   = fresh_line(number++);
  loader = new();
  loader.add(load_op(line, SCOPE_DEV), env.cycle + 2);
  env.streams[CORES-1] = loader;
  settle();
  fill_delay = directed_first_beat[line] - directed_load_taken[line];
  $display("[%0d] first read beat %0d cycles after the load", env.cycle, fill_delay);

  for (int pass = 0; pass < 2; pass++) begin
    same_core   = (pass == 1) || (CORES < 2);
    loader_core = same_core ? 0 : 1;
    for (int step = -int'(span); step <= int'(span); step++) begin
      line        = fresh_line(number++);
      old         = kd_ref_memory::pattern(line);
      mask        = random.store_mask() | byte_mask_t'(1);
      data        = random.line_data();
      load_scope  = (step % 2 == 0) ? SCOPE_DEV : SCOPE_WG;
      store_scope = ((step + int'(span)) / 2 % 2 == 0) ? SCOPE_DEV : SCOPE_WG;
      start       = env.cycle + 2;

      loader      = new();
      loader.add(load_op(line, load_scope), start);
      if (same_core) begin
        storer = loader;
      end else begin
        storer = new();
      end
      storer.add(store_op(line, store_scope, mask, data), start + fill_delay + step);
      env.streams[loader_core] = loader;
      env.streams[0]           = storer;
      settle();

      if (same_core) begin
        expect_count("answers to the load ahead of the store", loader.answers.size(), 1);
        expect_line("load ahead of its own core's store", line, loader.answers[0], old);
      end
      read_back(0, line, merged(old, mask, data), $sformatf("store at step %0d", step));

      if (directed_first_beat.exists(line)) begin
        offset          = directed_store_taken[line] - directed_first_beat[line];
        offsets[offset] = 1'b1;
      end
    end
  end

  covered = 0;
  for (int step = -int'(span) + 4; step <= int'(span) - 4; step++) begin
    covered += offsets.exists(step);
  end
  $display("store acceptance covered %0d of %0d offsets around the first read beat", covered,
           2 * span - 7);
  require("offsets covered", longint'(covered), longint'(2 * span - 7));
  require("directed checks", longint'(directed_checks), longint'(3 * 2 * (2 * span + 1)));
endtask

// A load and a store of one core to an absent line in consecutive cycles
task automatic test_load_store_adjacent(int unsigned rounds);
  kd_tb_random        random;
  kd_tb_record_stream record;
  line_addr_t         line;
  line_data_t         old;
  byte_mask_t         mask;
  line_data_t         data;
  kd_scope_e          load_scope;
  kd_scope_e          store_scope;
  int unsigned        adjacent;
  int unsigned        half;

  random   = random_for(22);
  adjacent = 0;
  for (int unsigned round = 0; round < rounds; round++) begin
    line        = fresh_line(500 + round);
    old         = kd_ref_memory::pattern(line);
    mask        = random.store_mask() | byte_mask_t'(1);
    data        = random.line_data();
    load_scope  = LoadScopes[round%3];
    store_scope = (round / 3 % 2 == 0) ? SCOPE_WG : SCOPE_DEV;
    run_record(0, '{load_op(line, load_scope), store_op(line, store_scope, mask, data)}, record);
    adjacent += (directed_store_taken[line] - directed_load_taken[line] == 1);
    expect_count("answers to the load ahead of the store", record.answers.size(), 1);
    expect_line("load ahead of the store", line, record.answers[0], old);
    read_back(0, line, merged(old, mask, data), $sformatf("adjacent store %0d", round));
  end

  half = rounds / 2;
  require("adjacent acceptances", longint'(adjacent), longint'(half));
  require("directed checks", longint'(directed_checks), longint'(5 * rounds));
endtask

// ============================================================================
// tb_kd_top_release.svh
// Top-level tests of system releases and walks
// ============================================================================

// --------------------------------------------------------------------------
// Expected memory per line
// --------------------------------------------------------------------------

// What the test stored in one line, in acceptance order. Lines written by
// one core have one final value, and lines of several cores are shared.
class kd_tb_shadow_line;

  line_data_t  expected;
  byte_mask_t  pending;
  int unsigned stores    [LINE_BYTES];
  int          owner;
  bit          sys;
  bit          maybe_sys;
  bit          stored;

  function new(line_data_t contents);
    expected = contents;
    pending  = '0;
    foreach (stores[index]) begin
      stores[index] = 0;
    end
    owner     = NO_SOURCE;
    sys       = 1'b0;
    maybe_sys = 1'b0;
    stored    = 1'b0;
  endfunction

  function void store(int core, byte_mask_t mask, line_data_t data);
    if (!stored) begin
      owner  = core;
      stored = 1'b1;
    end else if (owner != core) begin
      owner = HOST;
    end
    for (int unsigned index = 0; index < LINE_BYTES; index++) begin
      if (mask[index]) begin
        expected[index*8+:8] = data[index*8+:8];
        stores[index]++;
      end
    end
    pending |= mask;
  endfunction

  function bit single_owner();
    return owner != HOST;
  endfunction

endclass

// Loads, stores and system releases over own and shared lines, at every
// scope
class kd_tb_release_stream extends kd_tb_stream;

  kd_tb_random random;
  line_addr_t own_lines[$];
  line_addr_t shared_lines[$];
  int unsigned remaining;
  int unsigned store_percent;
  int unsigned system_percent;
  int unsigned device_percent;
  int unsigned release_percent;
  int unsigned shared_store_percent;
  bit stop;

  function new(kd_tb_random random, int unsigned count);
    this.random               = random;
    this.remaining            = count;
    this.store_percent        = 45;
    this.system_percent       = 40;
    this.device_percent       = 30;
    this.release_percent      = 2;
    this.shared_store_percent = 0;
    this.stop                 = 1'b0;
  endfunction

  function kd_scope_e pick_scope();
    int unsigned roll;
    roll = random.below(100);
    if (roll < system_percent) begin
      return SCOPE_SYS;
    end
    return (roll < system_percent + device_percent) ? SCOPE_DEV : SCOPE_WG;
  endfunction

  virtual function bit next(output kd_tb_op_t op);
    line_addr_t addr;
    bit         shared;
    if (queue.size() != 0) begin
      return super.next(op);
    end
    if (remaining == 0 || stop) begin
      return 1'b0;
    end
    remaining--;

    if (random.chance(release_percent)) begin
      op = fence_op(FENCE_REL, SCOPE_SYS);
      return 1'b1;
    end

    shared = shared_lines.size() != 0 && (own_lines.size() == 0 || random.chance(25));
    addr = shared ? shared_lines[random.below(shared_lines.size())] :
        own_lines[random.below(own_lines.size())];
    if (random.chance(store_percent) && (!shared || random.chance(shared_store_percent))) begin
      op = store_op(addr, pick_scope(), random.store_mask(), random.line_data());
    end else begin
      op = load_op(addr, pick_scope());
    end
    return 1'b1;
  endfunction

  virtual function bit done();
    return (remaining == 0 || stop) && queue.size() == 0;
  endfunction

endclass

// --------------------------------------------------------------------------
// Release monitor
// --------------------------------------------------------------------------

localparam int NoRelease = -1;
localparam int ErrorMargin = 16;
localparam int unsigned StatusBusyLimit = 200000;
localparam int unsigned Uc3Target = 400;
localparam int unsigned CounterDelay = 8;
localparam logic [APB_DATA_W-1:0] ErrBrespBit = 32'h2;

kd_tb_shadow_line release_shadow      [line_addr_t];
int               release_open        [      CORES] [IDS];
int               release_last_answer [      CORES];
int               release_check_start;

always @(posedge clk_i or negedge rst_ni) begin
  if (!rst_ni) begin
    release_shadow.delete();
    env.byte_log.delete();
    release_check_start = env.cycle;
    for (int core = 0; core < CORES; core++) begin
      release_last_answer[core] = env.cycle;
      for (int id = 0; id < int'(IDS); id++) begin
        release_open[core][id] = NoRelease;
      end
    end
  end else begin
    for (int core = 0; core < CORES; core++) begin
      if (core_rsp_valid[core] && core_rsp[core].kind == RSP_FENCE
          && release_open[core][core_rsp[core].id] != NoRelease) begin
        release_answered(core, release_open[core][core_rsp[core].id], core_rsp[core].err);
        release_open[core][core_rsp[core].id] = NoRelease;
      end
      if (core_req_valid[core] && core_req_ready[core]) begin
        request_taken(core, core_req[core]);
      end
    end
  end
end

function automatic kd_tb_shadow_line shadow_of(line_addr_t line);
  if (!release_shadow.exists(line)) begin
    release_shadow[line] = new(env.memory.read(line));
  end
  return release_shadow[line];
endfunction

function automatic void request_taken(int core, kd_core_req_t request);
  kd_tb_shadow_line shadow;
  case (request.op)
    OP_STORE: begin
      if (request.be != '0) begin
        shadow = shadow_of(request.addr);
        shadow.store(core, request.be, request.data);
        if (request.scope == SCOPE_SYS) begin
          shadow.sys       = 1'b1;
          shadow.maybe_sys = 1'b0;
        end
      end
    end
    OP_LOAD: begin
      if (request.scope == SCOPE_SYS) begin
        shadow           = shadow_of(request.addr);
        shadow.sys       = 1'b1;
        shadow.maybe_sys = 1'b0;
      end
    end
    OP_FENCE: begin
      if (request.scope == SCOPE_SYS && request.fence inside {FENCE_REL, FENCE_ACQREL}) begin
        release_open[core][request.id] = env.cycle;
      end
    end
    default: ;
  endcase
endfunction

// Memory is checked at the response. A slice marks every core when one of
// its writes fails, and the next release acknowledgement to a marked core
// carries err. A failure between the core's previous release response and
// this release's acceptance must therefore give err. A failure while the
// previous release ran may come after that slice's acknowledgement, so err
// needs a failure since the previous release was accepted.
function automatic void release_answered(int core, int accepted, bit err);
  kd_tb_release_t answer;
  string          verdict;
  bit             may_fail;
  bit             must_fail;
  int             previous;
  int             opened;

  answer.core     = core;
  answer.accepted = accepted;
  answer.answered = env.cycle;
  answer.err      = err;
  env.releases.push_back(answer);

  verdict = env.model.release_check(core, accepted);
  if (verdict != "") begin
    env.fail(
        $sformatf(
        "core %0d system release accepted %0d answered %0d: %s", core, accepted, env.cycle, verdict
        ));
  end

  previous = release_last_answer[core];
  opened   = previous;
  for (int position = env.releases.size() - 2; position >= 0; position--) begin
    if (env.releases[position].core == core) begin
      if (env.releases[position].answered == previous) begin
        opened = env.releases[position].accepted;
      end
      break;
    end
  end
  may_fail  = 1'b0;
  must_fail = 1'b0;
  foreach (env.write_errors[position]) begin
    may_fail |= env.write_errors[position].cycle > opened - ErrorMargin;
    must_fail |= env.write_errors[position].cycle > previous
        && env.write_errors[position].cycle < accepted;
  end
  if (err && !may_fail) begin
    env.fail(
        $sformatf(
        "core %0d system release accepted %0d answered with err, no write failed", core, accepted));
  end
  if (!err && must_fail) begin
    env.fail($sformatf(
             "core %0d system release accepted %0d answered without err after a failed write",
             core,
             accepted
             ));
  end
  release_last_answer[core] = env.cycle;
endfunction

// --------------------------------------------------------------------------
// Helpers
// --------------------------------------------------------------------------

// Spread over every slice and over the sets, at most one line per set and
// slice for each run of L2_SETS numbers
function automatic void spread_lines(int unsigned per_slice, longint unsigned tag_base,
                                     ref line_addr_t lines[$], input int unsigned first = 0);
  for (int unsigned number = first; number < first + per_slice; number++) begin
    for (int unsigned slice = 0; slice < SLICES; slice++) begin
      lines.push_back(line_in_set(
                      slice, (number * 7 + slice) % L2_SETS, tag_base + 64'(number / L2_SETS)));
    end
  end
endfunction

function automatic byte_mask_t sparse_mask(kd_tb_random random);
  byte_mask_t mask;
  mask                           = random.next64() & random.next64() & random.next64();
  mask[random.below(LINE_BYTES)] = 1'b1;
  if (mask == '1) begin
    mask[0] = 1'b0;
  end
  return mask;
endfunction

function automatic int unsigned plusarg_or(string name, int unsigned fallback);
  int unsigned value;
  if ($value$plusargs({name, "=%d"}, value)) begin
    return value;
  end
  return fallback;
endfunction

task automatic csr_write(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data);
  logic slverr;
  apb_write(addr, data, slverr);
  if (slverr) begin
    env.fail($sformatf("APB write of 0x%03h answered with PSLVERR", addr));
  end
endtask

task automatic csr_read(logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data);
  logic slverr;
  apb_read(addr, data, slverr);
  if (slverr) begin
    env.fail($sformatf("APB read of 0x%03h answered with PSLVERR", addr));
  end
endtask

task automatic csr_expect(string what, logic [APB_ADDR_W-1:0] addr,
                          logic [APB_DATA_W-1:0] expected);
  logic [APB_DATA_W-1:0] data;
  csr_read(addr, data);
  $display("[%0d] %s reads 0x%08h", env.cycle, what, data);
  if (data != expected) begin
    env.fail($sformatf("%s reads 0x%08h, expected 0x%08h", what, data, expected));
  end
endtask

// The low word must be read first, because it copies the high word
task automatic counter_read(logic [APB_ADDR_W-1:0] addr, output longint unsigned value);
  logic [APB_DATA_W-1:0] low;
  logic [APB_DATA_W-1:0] high;
  csr_read(addr, low);
  csr_read(addr + 12'h4, high);
  value = {high[15:0], low};
endtask

task automatic set_journal_limit(int unsigned limit);
  csr_write(CSR_JOURNAL_LIM, APB_DATA_W'(limit));
  csr_expect("JOURNAL_LIMIT", CSR_JOURNAL_LIM, APB_DATA_W'(limit));
endtask

// Starts a command and returns once STATUS reads zero again. Started is
// set two cycles before the CTRL write, so stores answered with it are not
// counted as earlier.
task automatic run_command(string what, logic [APB_DATA_W-1:0] command, output int started);
  logic [APB_DATA_W-1:0] status;
  int                    reads;
  csr_write(CSR_CTRL, command);
  started = env.cycle - 2;
  reads   = 0;
  do begin
    csr_read(CSR_STATUS, status);
    reads++;
    // A walk of the full build cannot finish before the first read
    if (reads == 1 && status != command && L2_SETS >= 64) begin
      env.fail($sformatf("%s: STATUS reads 0x%08h right after the command", what, status));
    end
    if (env.cycle - started > int'(StatusBusyLimit)) begin
      env.fail($sformatf("%s: STATUS still 0x%08h after %0d cycles", what, status, StatusBusyLimit
               ));
    end
  end while (status != '0);
  $display("[%0d] %s finished %0d cycles after the CTRL write", env.cycle, what,
           env.cycle - started);
endtask

task automatic release_from(int unsigned core, kd_fence_e fence = FENCE_REL);
  set_queue(core, '{fence_op(fence, SCOPE_SYS)});
  settle();
endtask

function automatic int last_release_cycles();
  kd_tb_release_t answer;
  if (env.releases.size() == 0) begin
    env.fail("no system release was answered");
  end
  answer = env.releases[$];
  return answer.answered - answer.accepted;
endfunction

// Bytes of failed writes since a cycle
function automatic byte_mask_t lost_since(line_addr_t line, int since);
  byte_mask_t lost;
  lost = '0;
  foreach (env.write_errors[position]) begin
    if (env.write_errors[position].line == line && env.write_errors[position].cycle >= since) begin
      lost |= env.write_errors[position].strb;
    end
  end
  return lost;
endfunction

// After a quiet release: every byte stored since the last check in a
// system-shareable line was written once with its last value, and nothing
// else was written. With walked set, every line counts as
// system-shareable (flush-all).
function automatic void check_writes(string what, bit walked = 1'b0);
  int unsigned written;
  int unsigned lines_checked;
  written       = 0;
  lines_checked = 0;
  foreach (env.byte_log[line]) begin
    if (!release_shadow.exists(line)) begin
      env.fail($sformatf("%s: line 0x%09h written, no store reached it", what, line));
    end
  end
  foreach (release_shadow[line]) begin
    kd_tb_shadow_line shadow;
    byte_mask_t       due;
    byte_mask_t       lost;
    line_data_t       contents;
    line_data_t       logged;
    bit               any_written;

    shadow      = release_shadow[line];
    lost        = lost_since(line, release_check_start);
    contents    = env.memory.read(line);
    logged      = env.byte_log.exists(line) ? env.byte_log[line].data : '0;
    any_written = 1'b0;
    for (int unsigned index = 0; index < LINE_BYTES; index++) begin
      any_written |= env.bytes_logged(line, index) != 0;
    end

    // A line that may have lost S is either written whole or not at all
    due = '0;
    if (shadow.sys || walked || (shadow.maybe_sys && any_written)) begin
      due = shadow.pending;
    end
    lines_checked += (due != '0);

    for (int unsigned index = 0; index < LINE_BYTES; index++) begin
      int unsigned       count;
      logic        [7:0] stored;
      count  = env.bytes_logged(line, index);
      stored = byte_at(shadow.expected, index);
      written += count;
      if (count != int'(due[index])) begin
        env.fail($sformatf(
                 "%s: line 0x%09h byte %0d written %0d times, expected %0d (%s)",
                 what,
                 line,
                 index,
                 count,
                 due[index],
                 shadow.pending[index] ? "dirty" : "clean"
                 ));
      end
      if (!due[index] || !shadow.single_owner()) continue;
      if (byte_at(logged, index) != stored) begin
        env.fail($sformatf(
                 "%s: line 0x%09h byte %0d written as 0x%02h, last stored 0x%02h",
                 what,
                 line,
                 index,
                 byte_at(
                     logged, index
                 ),
                 stored
                 ));
      end
      if (!lost[index] && byte_at(contents, index) != stored) begin
        env.fail($sformatf(
                 "%s: line 0x%09h byte %0d is 0x%02h in memory, expected 0x%02h",
                 what,
                 line,
                 index,
                 byte_at(
                     contents, index
                 ),
                 stored
                 ));
      end
    end

    // A partial line is invalidated after its write-back, so S is no longer
    // known once the line was written
    shadow.pending &= ~due;
    if (due != '0) begin
      shadow.maybe_sys = shadow.maybe_sys | shadow.sys;
      shadow.sys       = 1'b0;
    end
  end
  $display("[%0d] %s: %0d bytes written in %0d lines, each dirty byte once", env.cycle, what,
           written, lines_checked);
  env.byte_log.delete();
  release_check_start = env.cycle;
endfunction

function automatic void check_no_writes(string what);
  if (env.byte_log.num() != 0) begin
    env.fail($sformatf("%s: %0d lines written already", what, env.byte_log.num()));
  end
endfunction

// Over a whole run with traffic: a byte is never written more often than
// it was stored, and never when it was not stored. After a flush, every
// stored byte was written at least once and memory holds the last value of
// each line with one writer.
function automatic void check_run_writes(string what, bit flushed);
  int unsigned bytes_checked;
  bytes_checked = 0;
  foreach (env.byte_log[line]) begin
    if (!release_shadow.exists(line)) begin
      env.fail($sformatf("%s: line 0x%09h written, no store reached it", what, line));
    end
  end
  foreach (release_shadow[line]) begin
    kd_tb_shadow_line shadow;
    line_data_t       contents;
    byte_mask_t       lost;
    shadow   = release_shadow[line];
    contents = env.memory.read(line);
    lost     = lost_since(line, 0);
    for (int unsigned index = 0; index < LINE_BYTES; index++) begin
      int unsigned       count;
      logic        [7:0] stored;
      count  = env.bytes_logged(line, index);
      stored = byte_at(shadow.expected, index);
      if (count > shadow.stores[index]) begin
        env.fail($sformatf(
                 "%s: line 0x%09h byte %0d written %0d times for %0d stores",
                 what,
                 line,
                 index,
                 count,
                 shadow.stores[index]
                 ));
      end
      if (!flushed || shadow.stores[index] == 0) continue;
      bytes_checked++;
      if (count == 0) begin
        env.fail($sformatf(
                 "%s: line 0x%09h byte %0d stored %0d times and never written",
                 what,
                 line,
                 index,
                 shadow.stores[index]
                 ));
      end
      if (shadow.single_owner() && !lost[index] && byte_at(contents, index) != stored) begin
        env.fail($sformatf(
                 "%s: line 0x%09h byte %0d is 0x%02h in memory, last stored 0x%02h",
                 what,
                 line,
                 index,
                 byte_at(
                     contents, index
                 ),
                 stored
                 ));
      end
    end
  end
  $display("[%0d] %s: %0d stored bytes checked in %0d lines", env.cycle, what, bytes_checked,
           release_shadow.num());
endfunction

// Stores spread over the cores
task automatic store_lines(kd_tb_random random, line_addr_t lines[$], kd_scope_e scope,
                           string what);
  kd_tb_op_t ops[CORES][$];
  foreach (lines[position]) begin
    ops[position%CORES].push_back(store_op(
                                  lines[position], scope, sparse_mask(random), random.line_data()));
  end
  for (int unsigned core = 0; core < CORES; core++) begin
    set_queue(core, ops[core]);
  end
  wait_idle(what);
endtask

// Loads from every core
task automatic load_everywhere(line_addr_t lines[$], string what);
  kd_tb_op_t ops[$];
  for (int unsigned core = 0; core < CORES; core++) begin
    ops.delete();
    foreach (lines[position]) begin
      ops.push_back(load_op(
                    lines[(position+core)%lines.size()], (position % 2 == 0) ? SCOPE_SYS : SCOPE_DEV
                    ));
    end
    set_queue(core, ops);
  end
  wait_idle(what);
endtask

function automatic void start_release_traffic(line_addr_t shared[$], int unsigned own_count,
                                              int unsigned requests, int unsigned stream_base,
                                              ref kd_tb_release_stream streams[CORES]);
  for (int unsigned core = 0; core < CORES; core++) begin
    streams[core]              = new(random_for(stream_base + core), requests);
    streams[core].shared_lines = shared;
    spread_lines((own_count + SLICES - 1) / SLICES, 64'h1_0000 + 64'(core) * 64'h100,
                 streams[core].own_lines);
    env.streams[core] = streams[core];
  end
endfunction

// --------------------------------------------------------------------------
// Tests
// --------------------------------------------------------------------------

// Use case 3: sparse partial stores at system scope, then one release
task automatic test_uc3_sparse_release();
  kd_tb_random random;
  line_addr_t  lines     [$];
  int unsigned per_slice;
  int          cycles;

  random    = random_for(30);
  per_slice = plusarg_or("lines", 64);
  spread_lines(per_slice, 64'h5_0000, lines);
  store_lines(random, lines, SCOPE_SYS, "sparse system stores");
  check_no_writes("before the release");

  release_from(0);
  cycles = last_release_cycles();
  $display("use case 3: release of %0d lines answered %0d cycles after acceptance (target %0d)",
           lines.size(), cycles, Uc3Target);
  check_writes("use case 3");
  if (CORES == 8 && cycles > int'(Uc3Target)) begin
    env.fail($sformatf("use case 3: release took %0d cycles, above %0d", cycles, Uc3Target));
  end
  load_everywhere(lines, "read back");
  require("bytes confirmed by releases", env.model.release_bytes, lines.size());
endtask

// Use case 6: the journal overflows in mid-kernel, so the release walks the
// tags. A second kernel dirties fewer lines and is drained from the journal.
task automatic test_uc6_overflow();
  kd_tb_random random;
  line_addr_t  first      [    $];
  line_addr_t  device_only[    $];
  line_addr_t  promoted   [    $];
  line_addr_t  second     [    $];
  kd_tb_op_t   ops        [CORES] [$];
  int unsigned limit;
  int unsigned per_slice;
  kd_scope_e   scope;
  line_data_t  data;

  random = random_for(31);
  limit  = plusarg_or("limit", JOURNAL_DEPTH);
  if (limit != JOURNAL_DEPTH) begin
    set_journal_limit(limit);
  end
  per_slice = limit + limit / 4 + 2;
  spread_lines(per_slice, 64'h6_0000, first);
  spread_lines(per_slice / 8 + 1, 64'h6_8000, device_only, per_slice);
  spread_lines(per_slice / 8 + 1, 64'h6_9000, promoted, per_slice + per_slice / 8 + 1);

  // System stores, device stores that are never made system-shareable, and
  // device stores whose line a later system load makes system-shareable
  foreach (first[position]) begin
    ops[position%CORES].push_back(
        store_op(first[position], SCOPE_SYS, sparse_mask(random), random.line_data()));
    if (position % 3 == 0) begin
      ops[position%CORES].push_back(
          store_op(first[position], SCOPE_DEV, sparse_mask(random), random.line_data()));
    end
  end
  foreach (device_only[position]) begin
    ops[position%CORES].push_back(
        store_op(device_only[position], SCOPE_DEV, sparse_mask(random), random.line_data()));
  end
  foreach (promoted[position]) begin
    ops[position%CORES].push_back(
        store_op(promoted[position], SCOPE_DEV, sparse_mask(random), random.line_data()));
    ops[(position+1)%CORES].push_back(load_op(promoted[position], SCOPE_SYS));
  end
  for (int unsigned core = 0; core < CORES; core++) begin
    set_queue(core, ops[core]);
  end
  wait_idle("kernel over the journal limit");
  check_no_writes("before the walk");
  release_from(CORES - 1);
  check_writes("release after the overflow");

  // A walk issues at least one op per set, which a drain of these lines
  // would not need
  require("walk release cycles", last_release_cycles(), L2_SETS);

  // Fewer lines than the limit, half of them already written back once
  for (int unsigned core = 0; core < CORES; core++) begin
    ops[core].delete();
  end
  for (int unsigned position = 0; position < SLICES * (limit / 2); position++) begin
    second.push_back(first[(position*3)%first.size()]);
  end
  foreach (second[position]) begin
    scope = (position % 4 == 0) ? SCOPE_DEV : SCOPE_SYS;
    data  = random.line_data();
    ops[(position*3)%CORES].push_back(store_op(second[position], scope, sparse_mask(random), data));
  end
  for (int unsigned core = 0; core < CORES; core++) begin
    set_queue(core, ops[core]);
  end
  wait_idle("kernel under the journal limit");
  release_from(0);
  $display("[%0d] drain release answered in %0d cycles", env.cycle, last_release_cycles());
  check_writes("release after the second kernel");

  load_everywhere(promoted, "read back");
  require("bytes confirmed by releases", env.model.release_bytes, first.size());
endtask

// A dirty line made system-shareable by a load must be written by the next
// release, with or without a later system store
task automatic test_sys_load_journal_release();
  kd_tb_random random;
  line_addr_t  line;
  line_data_t  seen;
  line_data_t  data;
  int unsigned other;

  random = random_for(32);
  other  = (CORES > 1) ? 1 : 0;
  for (int unsigned round = 0; round < 4; round++) begin
    line = fresh_line(600 + round);
    data = random.line_data();
    store_line(other, line, SCOPE_DEV, byte_mask_t'(1), data);
    load_line(0, line, SCOPE_SYS, seen);
    expect_line("system load after the device store", line, seen, merged(
                kd_ref_memory::pattern(line), byte_mask_t'(1), data));
    if (round % 2 == 0) begin
      store_line(0, line, SCOPE_SYS, byte_mask_t'(1) << 8, random.line_data());
    end
    release_from(0);
    check_writes($sformatf("release of round %0d", round));
  end
  require("directed checks", longint'(directed_checks), 4);
endtask

// A partial system store accepted at offsets around its line's first read
// beat, then a system release from another core. Then the same with the read
// data held and the release from the storing core.
task automatic test_release_fill_store(int unsigned span);
  kd_tb_random       random;
  kd_tb_timed_stream loader;
  kd_tb_timed_stream storer;
  line_addr_t        line;
  byte_mask_t        mask;
  line_data_t        data;
  line_data_t        seen;
  int                fill_delay;
  int                start;
  int unsigned       number;
  int unsigned       covered;
  bit                offsets    [int];
  bit                same_core;
  int unsigned       releases;

  random = random_for(33);
  number = 700;

  line   = fresh_line(number++);
  loader = new();
  loader.add(load_op(line, SCOPE_SYS), env.cycle + 2);
  env.streams[CORES-1] = loader;
  settle();
  fill_delay = directed_first_beat[line] - directed_load_taken[line];
  check_no_writes("calibration");

  for (int pass = 0; pass < 2; pass++) begin
    same_core = (pass == 1) || (CORES < 2);
    for (int step = -int'(span); step <= int'(span); step++) begin
      line   = fresh_line(number++);
      mask   = sparse_mask(random);
      data   = random.line_data();
      start  = env.cycle + 2;
      loader = new();
      loader.add(load_op(line, (step % 2 == 0) ? SCOPE_SYS : SCOPE_DEV), start);
      if (same_core) begin
        storer = loader;
      end else begin
        storer = new();
      end
      storer.add(store_op(line, SCOPE_SYS, mask, data), start + fill_delay + step);
      env.streams[same_core?0 : 1] = loader;
      env.streams[0]               = storer;
      settle();
      if (directed_first_beat.exists(line)) begin
        offsets[directed_store_taken[line]-directed_first_beat[line]] = 1'b1;
      end

      release_from(CORES - 1);
      check_writes($sformatf("release after the store at step %0d", step));
      load_line(CORES - 1, line, SCOPE_SYS, seen);
      expect_line("system load after the release", line, seen, merged(
                  kd_ref_memory::pattern(line), mask, data));
    end
  end

  covered = 0;
  for (int step = -int'(span) + 4; step <= int'(span) - 4; step++) begin
    covered += offsets.exists(step);
  end
  $display("store acceptance covered %0d of %0d offsets around the first read beat", covered,
           2 * span - 7);
  require("offsets covered", longint'(covered), longint'(2 * span - 7));

  // With the read data held, the store and a release of its own core wait
  // for the fill
  for (int round = 0; round < 4; round++) begin
    line                 = fresh_line(number++);
    mask                 = sparse_mask(random);
    data                 = random.line_data();
    env.hold_reads[line] = 1'b1;
    loader               = new();
    loader.add(load_op(line, (round % 2 == 0) ? SCOPE_SYS : SCOPE_DEV), env.cycle + 2);
    env.streams[CORES-1] = loader;
    do begin
      @(negedge clk_i);
    end while (!directed_reads.exists(
        line
    ));
    storer = new();
    storer.add(store_op(line, SCOPE_SYS, mask, data), env.cycle + 1 + round * 20);
    storer.add(fence_op(FENCE_REL, SCOPE_SYS), env.cycle + 1 + round * 20);
    releases       = env.releases.size();
    env.streams[0] = storer;
    repeat (300) @(negedge clk_i);
    if (env.releases.size() != releases) begin
      env.fail($sformatf("release answered while the fill of line 0x%09h was held", line));
    end
    env.hold_reads.delete(line);
    settle();
    check_writes($sformatf("release behind a held fill, round %0d", round));
    load_line(CORES - 1, line, SCOPE_SYS, seen);
    expect_line("system load after the held fill", line, seen, merged(
                kd_ref_memory::pattern(line), mask, data));
  end
endtask

// A dirty partial line is evicted while a system release runs, with the
// eviction's B response held. The release must wait for it.
task automatic test_release_evict_race(int unsigned span);
  kd_tb_random       random;
  kd_tb_timed_stream evictor;
  kd_tb_timed_stream releaser;
  line_addr_t        line;
  line_addr_t        others       [$];
  int unsigned       set;
  int                start;
  int                freed;
  int                answered;
  int unsigned       releases;
  int unsigned       evictor_core;
  int unsigned       slice;
  int unsigned       number;

  random       = random_for(34);
  evictor_core = CORES - 1;
  for (int step = -int'(span); step <= int'(span); step++) begin
    number = step + int'(span);
    slice  = number % SLICES;
    set    = (number * 5) % L2_SETS;
    line   = line_in_set(slice, set, 64'h8_0000 + 64'(number));
    others.delete();
    for (int unsigned way = 0; way < L2_WAYS; way++) begin
      others.push_back(line_in_set(slice, set, 64'h8_1000 + 64'(number * 32 + way)));
    end
    store_line(0, line, SCOPE_SYS, sparse_mask(random), random.line_data());

    // The loads evict the line, and the release starts step cycles after
    // the first of them
    env.hold_writes[line] = 1'b1;
    start                 = env.cycle + 4;
    evictor               = new();
    foreach (others[position]) begin
      evictor.add(load_op(others[position], SCOPE_DEV), start);
    end
    releaser = new();
    releaser.add(fence_op(FENCE_REL, SCOPE_SYS), start + step);
    releases                  = env.releases.size();
    env.streams[evictor_core] = evictor;
    env.streams[0]            = releaser;
    do begin
      @(negedge clk_i);
    end while (!env.byte_log.exists(
        line
    ) || env.cycle < start + step + 200);
    if (env.releases.size() != releases) begin
      env.fail($sformatf("release answered while the write of line 0x%09h had no B response", line
               ));
    end
    freed = env.cycle;
    env.hold_writes.delete(line);
    settle();
    answered = env.releases[$].answered;
    $display("[%0d] step %0d: release answered %0d cycles after the B response was freed",
             env.cycle, step, answered - freed);
    if (answered < freed) begin
      env.fail("release answered before the held B response");
    end
    check_writes($sformatf("eviction racing the release at step %0d", step));
  end
endtask

// A system load of a dirty partial line passes its write-back check, and its
// AR is held while a release writes the line back. The AR then goes out while
// the write has no B response, which is allowed because the fill merges the
// dirty bytes over the memory data.
task automatic test_read_behind_drain(int unsigned rounds);
  kd_tb_random        random;
  kd_tb_record_stream loader;
  kd_tb_record_stream releaser;
  line_addr_t         line;
  byte_mask_t         mask;
  line_data_t         data;
  line_data_t         seen;
  int unsigned        slice;
  int                 timeout;
  longint             races;

  random = random_for(45);
  for (int unsigned round = 0; round < rounds; round++) begin
    line  = fresh_line(900 + round);
    slice = slice_of_line(line);
    mask  = sparse_mask(random);
    data  = random.line_data();
    store_line(0, line, SCOPE_SYS, mask, data);

    // Load with the read address channel of its slice closed
    env.hold_ar[slice]    = 1'b1;
    env.hold_writes[line] = 1'b1;
    loader                = new();
    loader.queue          = '{load_op(line, SCOPE_SYS)};
    env.streams[CORES-1]  = loader;
    timeout               = env.cycle + 2000;
    do begin
      @(negedge clk_i);
    end while (!(ar_valid[slice] && line_addr_t'(ar[slice].addr >> OFFSET_W) == line) &&
               env.cycle < timeout);
    expect_count("AR of the load waiting", ar_valid[slice], 1);

    // Release, and let the AR go once the write-back is on AXI
    releaser       = new();
    releaser.queue = '{fence_op(FENCE_REL, SCOPE_SYS)};
    env.streams[0] = releaser;
    do begin
      @(negedge clk_i);
    end while (!env.byte_log.exists(
        line
    ) && env.cycle < timeout);
    expect_count("write-back of the line before the AR", env.byte_log.exists(line), 1);
    expect_count("reads of the line before the AR", directed_reads.exists(line), 0);
    races              = env.race_reads;
    env.hold_ar[slice] = 1'b0;
    do begin
      @(negedge clk_i);
    end while (!directed_reads.exists(
        line
    ) && env.cycle < timeout);
    expect_count("AR of the line with the write unanswered", directed_reads.exists(line), 1);
    expect_count("reads that met the write", int'(env.race_reads - races), 1);
    env.hold_writes.delete(line);
    settle();

    check_writes($sformatf("release behind a held read, round %0d", round));
    expect_count("answers of the held load", loader.answers.size(), 1);
    expect_line("system load behind the release", line, loader.answers[0], merged(
                kd_ref_memory::pattern(line), mask, data));
    load_line(CORES - 1, line, SCOPE_SYS, seen);
    expect_line("system load after the release", line, seen, merged(
                kd_ref_memory::pattern(line), mask, data));
  end
endtask

// Drains started by the watermark, with no release and no eviction, then
// releases and a flush-all
task automatic test_watermark_drain(int unsigned requests);
  kd_tb_release_stream streams   [CORES];
  line_addr_t          shared    [    $];
  int unsigned         watermark;
  int                  started;

  watermark = plusarg_or("watermark", (JOURNAL_DEPTH > 16) ? 8 : 2);
  csr_write(CSR_JOURNAL_WMK, APB_DATA_W'(watermark));
  csr_expect("JOURNAL_WATERMARK", CSR_JOURNAL_WMK, APB_DATA_W'(watermark));
  spread_lines(4, 64'h2_0000, shared);

  start_release_traffic(shared, 24, requests, 900, streams);
  foreach (streams[core]) begin
    streams[core].release_percent = 0;
  end
  wait_idle("traffic without releases");
  require("lines written by drains", env.byte_log.num(), 2 * SLICES);
  check_run_writes("drains", 1'b0);

  start_release_traffic(shared, 24, requests, 920, streams);
  wait_idle("traffic with releases");
  for (int unsigned core = 0; core < CORES; core++) begin
    release_from(core);
  end
  check_run_writes("after a release from every core", 1'b0);
  run_command("flush-all", 32'h1, started);
  check_run_writes("after the flush-all", 1'b1);
  require("releases answered", env.releases.size(), CORES);
endtask

// A flush-all and an invalidate-all, each under traffic from every core
task automatic test_command_traffic(int unsigned requests, bit invalidate);
  kd_tb_release_stream streams [CORES];
  kd_tb_random         random;
  line_addr_t          shared  [    $];
  line_addr_t          inputs  [    $];
  line_data_t          host    [    $];
  byte_mask_t          mask;
  line_data_t          seen;
  int                  started;
  string               verdict;
  string               what;

  random = random_for(35);
  what   = invalidate ? "invalidate-all" : "flush-all";
  spread_lines(4, 64'h2_0000, shared);
  spread_lines(2, 64'h3_0000, inputs);

  // Every input line is cached in the L1s and the L2 before the host writes it
  start_release_traffic(shared, 24, requests / 2, 1000, streams);
  wait_idle("first kernel");
  load_everywhere(inputs, "input lines cached");
  for (int unsigned core = 0; core < CORES; core++) begin
    kd_tb_op_t ops[$];
    foreach (inputs[position]) begin
      ops.push_back(load_op(inputs[position], SCOPE_WG));
    end
    set_queue(core, ops);
  end
  wait_idle("input lines in the L1s");
  foreach (inputs[position]) begin
    mask = random.store_mask() | byte_mask_t'(1);
    env.model.host_write(inputs[position], random.line_data(), mask, env.cycle);
    host.push_back(env.memory.read(inputs[position]));
  end

  // Traffic runs until the command has finished
  start_release_traffic(shared, 24, NEVER, 1020, streams);
  repeat (requests) @(negedge clk_i);
  run_command(what, invalidate ? 32'h2 : 32'h1, started);
  verdict = env.model.flush_check(started);
  if (verdict != "") begin
    env.fail($sformatf("%s started at %0d: %s", what, started, verdict));
  end
  foreach (streams[core]) begin
    streams[core].stop = 1'b1;
  end
  wait_idle("traffic stopped");

  if (invalidate) begin
    for (int unsigned core = 0; core < CORES; core++) begin
      foreach (inputs[position]) begin
        foreach (LoadScopes[scope]) begin
          load_line(core, inputs[position], LoadScopes[scope], seen);
          expect_line($sformatf(
                      "core %0d %s load after the invalidate-all", core, LoadScopes[scope].name()),
                      inputs[position], seen, host[position]);
        end
      end
    end
  end

  run_command("final flush-all", 32'h1, started);
  check_run_writes({"after the ", what}, 1'b1);
endtask

// A reset in the middle of a release drain or a walk, with a request
// waiting in every core when ready rises. The same lines are then stored
// and released again.
task automatic test_reset_release(bit walk);
  kd_tb_random random;
  line_addr_t  lines     [$];
  kd_tb_op_t   ops       [$];
  int          started;
  int unsigned per_slice;

  random    = random_for(walk ? 37 : 36);
  per_slice = plusarg_or("lines", 64);
  spread_lines(per_slice, 64'h9_0000, lines);
  if (walk) begin
    set_journal_limit(0);
  end
  store_lines(random, lines, SCOPE_SYS, "system stores");
  check_no_writes("before the release");

  set_queue(0, '{fence_op(FENCE_REL, SCOPE_SYS)});
  do begin
    @(negedge clk_i);
  end while (env.byte_log.num() < lines.size() / 4);
  if (env.releases.size() != 0) begin
    env.fail("release answered before the reset");
  end
  $display("[%0d] reset after %0d of %0d lines were written", env.cycle, env.byte_log.num(),
           lines.size());

  env.hold_in_reset = 1'b1;
  for (int unsigned core = 0; core < CORES; core++) begin
    ops = '{
        load_op(lines[core], SCOPE_SYS),
        store_op(lines[core+CORES], SCOPE_SYS, sparse_mask(random), random.line_data())
    };
    set_queue(core, ops);
  end
  apply_reset();
  env.hold_in_reset = 1'b0;
  wait_idle("requests after the reset");
  csr_expect("JOURNAL_LIMIT after the reset", CSR_JOURNAL_LIM, APB_DATA_W'(JOURNAL_DEPTH));

  // The second round walks through a flush-all instead, and is reset again
  if (walk) begin
    store_lines(random, lines, SCOPE_DEV, "device stores");
    csr_write(CSR_CTRL, 32'h1);
    do begin
      @(negedge clk_i);
    end while (env.byte_log.num() < lines.size() / 4);
    env.hold_in_reset = 1'b1;
    for (int unsigned core = 0; core < CORES; core++) begin
      set_queue(core, '{load_op(lines[core], SCOPE_DEV)});
    end
    apply_reset();
    env.hold_in_reset = 1'b0;
    wait_idle("requests after the second reset");
    csr_expect("STATUS after the reset", CSR_STATUS, '0);
  end

  load_everywhere(lines, "lines after the reset");
  store_lines(random, lines, SCOPE_SYS, "system stores after the reset");
  release_from(CORES - 1);
  check_writes("release after the reset");
endtask

// Write errors on some lines of a release. The release answers with err,
// the error log holds the first failed line, and loads see the stored
// bytes while the L2 holds them and memory's bytes after an invalidate-all.
// The next release of every other core answers with err as well.
task automatic test_release_bresp();
  kd_tb_random                         random;
  line_addr_t                          lines     [$];
  line_addr_t                          failing   [$];
  kd_tb_write_error_t                  first;
  logic               [APB_DATA_W-1:0] address;
  int unsigned                         per_slice;
  int                                  started;

  random    = random_for(38);
  per_slice = plusarg_or("lines", 16);
  spread_lines(per_slice, 64'ha_0000, lines);
  store_lines(random, lines, SCOPE_SYS, "system stores");
  foreach (lines[position]) begin
    if (position % 5 == 1) begin
      env.write_error_lines[lines[position]] = 1'b1;
      failing.push_back(lines[position]);
    end
  end

  env.release_errors_expected = 1'b1;
  release_from(0);
  env.release_errors_expected = 1'b0;
  env.write_error_lines.delete();
  if (!env.releases[$].err) begin
    env.fail("release over failed writes answered without err");
  end
  expect_count("failed writes", env.write_errors.size(), failing.size());
  check_writes("release with failed writes");

  // Error log, after the 8 cycles the event may take
  first = env.write_errors[0];
  foreach (env.write_errors[position]) begin
    if (env.write_errors[position].cycle < first.cycle
        || (env.write_errors[position].cycle == first.cycle
            && env.write_errors[position].slice < first.slice)) begin
      first = env.write_errors[position];
    end
  end
  repeat (8) @(negedge clk_i);
  address = APB_DATA_W'(64'(first.line) << OFFSET_W);
  csr_expect("ERR_STATUS", CSR_ERR_STATUS, ErrBrespBit);
  csr_expect("ERR_ADDR_LO", CSR_ERR_ADDR_LO, address);
  csr_expect("ERR_ADDR_HI", CSR_ERR_ADDR_HI, APB_DATA_W'({
             3'(ERR_BRESP), 8'(64'(first.line) >> (32 - OFFSET_W))}));
  load_everywhere(lines, "loads with the lines held");

  csr_write(CSR_ERR_STATUS, ErrBrespBit);
  csr_expect("ERR_STATUS after the clear", CSR_ERR_STATUS, '0);

  // Without the lines in the L2, memory's old bytes must be accepted
  run_command("invalidate-all", 32'h2, started);
  check_writes("invalidate-all");
  load_everywhere(lines, "loads from memory");

  // Every core is told of the failure once, then a clean release
  env.release_errors_expected = 1'b1;
  for (int unsigned core = 1; core < CORES; core++) begin
    release_from(core);
    if (!env.releases[$].err) begin
      env.fail($sformatf("core %0d: first release after the failed writes without err", core));
    end
  end
  release_from(0);
  env.release_errors_expected = 1'b0;
  store_lines(random, failing, SCOPE_SYS, "stores to the failed lines");
  release_from(CORES - 1);
  check_writes("second release");
  csr_expect("ERR_STATUS after the second release", CSR_ERR_STATUS, '0);
  require("bytes lost", env.model.lost_bytes, failing.size());
endtask

// Random traffic with failed writes, then a clean flush. Loads and memory
// are checked throughout by the reference model.
task automatic test_release_bresp_mix(int unsigned requests);
  kd_tb_release_stream streams [CORES];
  line_addr_t          shared  [    $];
  int                  started;
  string               verdict;

  spread_lines(4, 64'h2_0000, shared);
  env.write_error_percent     = plusarg_or("bresp", 10);
  env.release_errors_expected = 1'b1;
  start_release_traffic(shared, 24, requests, 1100, streams);
  foreach (streams[core]) begin
    streams[core].release_percent = 4;
  end
  wait_idle("traffic with failed writes");
  env.write_error_percent = 0;
  for (int unsigned core = 0; core < CORES; core++) begin
    release_from(core);
  end
  env.release_errors_expected = 1'b0;

  run_command("invalidate-all", 32'h2, started);
  verdict = env.model.flush_check(started);
  if (verdict != "") begin
    env.fail($sformatf("invalidate-all started at %0d: %s", started, verdict));
  end
  start_release_traffic(shared, 24, requests / 4, 1120, streams);
  foreach (streams[core]) begin
    streams[core].store_percent = 0;
  end
  wait_idle("loads after the invalidate-all");
  check_run_writes("traffic with failed writes", 1'b1);
  require("failed writes", env.write_errors.size(), 1);
  require("lost bytes", env.model.lost_bytes, 1);
endtask

// Releases from every core under store traffic with a journal limit far
// below the dirty lines, so that the journal overflows while a walk runs and
// release drains and watermark drains queue behind it. Writes answer late
// and loads keep the pipelines busy, so scans report slowly. The watermark
// is switched off and on between commands, and a flush-all or an
// invalidate-all follows each phase.
task automatic test_walk_drain_traffic(int unsigned cycles);
  kd_tb_release_stream streams    [CORES];
  kd_tb_random         random;
  line_addr_t          shared     [    $];
  int unsigned         limit;
  int unsigned         watermark;
  int unsigned         phases;
  int unsigned         own_lines;
  int                  started;
  string               verdict;
  string               what;
  bit                  invalidate;

  random    = random_for(39);
  limit     = plusarg_or("limit", (JOURNAL_DEPTH > 16) ? 16 : 1);
  watermark = plusarg_or("watermark", (JOURNAL_DEPTH > 16) ? 8 : 1);
  phases    = plusarg_or("phases", 16);
  own_lines = 6 * limit * SLICES;
  set_journal_limit(limit);
  spread_lines(4, 64'h2_0000, shared);

  start_release_traffic(shared, own_lines, NEVER, 1300, streams);
  foreach (streams[core]) begin
    streams[core].system_percent  = 70;
    streams[core].store_percent   = 55;
    streams[core].release_percent = 2;
  end

  for (int unsigned phase = 0; phase < phases; phase++) begin
    csr_write(CSR_JOURNAL_WMK, APB_DATA_W'((phase % 2 == 1) ? watermark : 0));
    repeat (cycles + random.below(cycles / 2)) @(negedge clk_i);

    invalidate = phase % 3 == 2;
    what       = invalidate ? "invalidate-all" : "flush-all";
    run_command($sformatf("%s after phase %0d", what, phase), invalidate ? 32'h2 : 32'h1, started);
    verdict = env.model.flush_check(started);
    if (verdict != "") begin
      env.fail($sformatf("%s started at %0d: %s", what, started, verdict));
    end
  end
  foreach (streams[core]) begin
    streams[core].stop = 1'b1;
  end
  wait_idle("traffic stopped");

  for (int unsigned core = 0; core < CORES; core++) begin
    release_from(core);
  end
  run_command("final flush-all", 32'h1, started);
  check_run_writes("walks and drains under traffic", 1'b1);
  require("releases answered", env.releases.size(), phases * CORES);
  require("bytes confirmed by releases", env.model.release_bytes, phases * CORES);
endtask

// Release counters against the ports
task automatic test_release_counters(int unsigned requests);
  kd_tb_release_stream streams      [CORES];
  line_addr_t          shared       [    $];
  longint unsigned     count;
  longint unsigned     total;
  longint unsigned     maximum;
  longint unsigned     seen_total;
  longint unsigned     seen_maximum;

  spread_lines(4, 64'h2_0000, shared);
  start_release_traffic(shared, 16, requests, 1200, streams);
  foreach (streams[core]) begin
    streams[core].release_percent = 5;
  end
  wait_idle("traffic with releases");
  for (int unsigned core = 0; core < CORES; core++) begin
    release_from(core);
  end
  repeat (CounterDelay) @(negedge clk_i);

  seen_total   = 0;
  seen_maximum = 0;
  foreach (env.releases[position]) begin
    longint unsigned cycles;
    cycles = longint'(env.releases[position].answered - env.releases[position].accepted);
    seen_total += cycles;
    if (cycles > seen_maximum) begin
      seen_maximum = cycles;
    end
  end
  counter_read(CSR_REL_COUNT, count);
  counter_read(CSR_REL_TOTAL, total);
  counter_read(CSR_REL_MAX, maximum);
  $display("REL_COUNT %0d, REL_TOTAL %0d, REL_MAX %0d against %0d, %0d, %0d seen", count, total,
           maximum, env.releases.size(), seen_total, seen_maximum);
  expect_count("REL_COUNT", int'(count), env.releases.size());
  expect_count("REL_TOTAL", int'(total), int'(seen_total));
  expect_count("REL_MAX", int'(maximum), int'(seen_maximum));

  // A write to the low word clears the whole counter
  csr_write(CSR_REL_COUNT, '0);
  csr_write(CSR_REL_TOTAL, '1);
  csr_write(CSR_REL_MAX, '0);
  counter_read(CSR_REL_COUNT, count);
  counter_read(CSR_REL_TOTAL, total);
  counter_read(CSR_REL_MAX, maximum);
  expect_count("REL_COUNT after the clear", int'(count), 0);
  expect_count("REL_TOTAL after the clear", int'(total), 0);
  expect_count("REL_MAX after the clear", int'(maximum), 0);

  release_from(0);
  repeat (CounterDelay) @(negedge clk_i);
  counter_read(CSR_REL_COUNT, count);
  counter_read(CSR_REL_MAX, maximum);
  expect_count("REL_COUNT after one release", int'(count), 1);
  expect_count("REL_MAX after one release", int'(maximum), last_release_cycles());
  require("releases answered", env.releases.size(), 2 * CORES);
endtask

// --------------------------------------------------------------------------
// Store refused after a failed read
// --------------------------------------------------------------------------

// The first store that a slice takes joins a load whose read is held and
// then fails, so the store is answered with err and has no effect. A system
// release of the storing core owes memory nothing for it.
localparam int unsigned RefusedHoldCycles = 60;

task automatic test_release_refused_store();
  kd_tb_random random;
  line_addr_t  line;
  line_data_t  original;
  longint      bursts;
  longint      refused;

  random                 = random_for(64);
  line                   = fresh_line(3300);
  original               = env.memory.read(line);
  bursts                 = env.read_bursts;
  refused                = env.store_errors;
  env.errors_expected    = 1'b1;
  env.read_error_percent = 100;
  env.hold_reads[line]   = 1'b1;
  set_queue(0, '{load_op(line, SCOPE_DEV)});
  while (env.read_bursts == bursts) begin
    @(negedge clk_i);
  end
  set_queue(CORES - 1, '{store_op(line, SCOPE_SYS, '1, random.line_data())});
  repeat (RefusedHoldCycles) @(negedge clk_i);
  env.hold_reads.delete(line);
  settle();
  env.errors_expected    = 1'b0;
  env.read_error_percent = 0;
  expect_count("stores answered with err", int'(env.store_errors - refused), 1);

  release_from(CORES - 1);
  expect_line("memory after the release", line, env.memory.read(line), original);
endtask

// --------------------------------------------------------------------------
// Dispatch
// --------------------------------------------------------------------------

task automatic run_release_test(string name, output bit found);
  int unsigned requests;
  requests = plusarg_or("requests", 1000);
  found    = 1'b1;
  case (name)
    "uc3_sparse_release":       test_uc3_sparse_release();
    "uc6_overflow":             test_uc6_overflow();
    "sys_load_journal_release": test_sys_load_journal_release();
    "release_fill_store":       test_release_fill_store(plusarg_or("span", 12));
    "release_evict_race":       test_release_evict_race(plusarg_or("span", 8));
    "read_behind_drain":        test_read_behind_drain(plusarg_or("rounds", 4));
    "watermark_drain":          test_watermark_drain(requests);
    "flush_traffic":            test_command_traffic(requests, 1'b0);
    "inval_traffic":            test_command_traffic(requests, 1'b1);
    "reset_drain":              test_reset_release(1'b0);
    "reset_walk":               test_reset_release(1'b1);
    "release_bresp":            test_release_bresp();
    "release_bresp_mix":        test_release_bresp_mix(requests);
    "release_counters":         test_release_counters(requests);
    "walk_drain_traffic":       test_walk_drain_traffic(plusarg_or("cycles", 800));
    "release_refused_store":    test_release_refused_store();
    default:                    found = 1'b0;
  endcase
endtask

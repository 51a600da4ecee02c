// ============================================================================
// tb_kd_top_flow.svh
// Top-level tests of slice flow control and response room
// ============================================================================

// --------------------------------------------------------------------------
// Constants
// --------------------------------------------------------------------------

localparam int unsigned FlowLatency = 80;
localparam int unsigned FlowPoolSets = L2_SETS;
localparam longint unsigned FlowPoolTag = 64'h6_8000;
localparam int unsigned FlowNearLines = 8;
localparam int unsigned FlowStreamSlice = 0;
localparam int unsigned JoinMargin = 4;

// The loads of the list enter the slice at one in CORES of its slots while
// the other cores stream, so they are all taken within CORES x L2_TARGETS
// cycles. The fill then needs the memory latency, and every answer and the
// fence another pipeline and crossbar pass, which the margin covers.
localparam int unsigned FillReserveMargin = 256;

function automatic int fill_reserve_bound();
  return int'(FlowLatency) + int'(CORES * L2_TARGETS) + int'(FillReserveMargin);
endfunction

// --------------------------------------------------------------------------
// Streams
// --------------------------------------------------------------------------

// Device loads over lines of one slice that stay resident, mixed with
// workgroup loads of a few lines that hit in the core's own L1. The L1 hits
// share the core port with the slice responses, so they slow the return of
// response credits to the crossbar.
class kd_tb_hit_stream extends kd_tb_stream;

  kd_tb_random random;
  line_addr_t  far_lines [$];
  line_addr_t  near_lines[$];
  int unsigned near_percent;
  bit          stop;

  function new(kd_tb_random random, line_addr_t far_lines[$], line_addr_t near_lines[$],
               int unsigned near_percent);
    this.random       = random;
    this.far_lines    = far_lines;
    this.near_lines   = near_lines;
    this.near_percent = near_percent;
    this.stop         = 1'b0;
  endfunction

  virtual function bit next(output kd_tb_op_t op);
    if (queue.size() != 0) begin
      return super.next(op);
    end
    if (stop) begin
      return 1'b0;
    end
    if (near_lines.size() != 0 && random.chance(near_percent)) begin
      op = load_op(near_lines[random.below(near_lines.size())], SCOPE_WG);
    end else begin
      op = load_op(far_lines[random.below(far_lines.size())], SCOPE_DEV);
    end
    return 1'b1;
  endfunction

  virtual function bit done();
    return stop && queue.size() == 0;
  endfunction

endclass

// --------------------------------------------------------------------------
// Helpers
// --------------------------------------------------------------------------

function automatic line_addr_t flow_line(int unsigned number);
  return fresh_line(6000 + number);
endfunction

// A fresh line of the streamed slice
function automatic line_addr_t flow_slice_line(int unsigned number);
  return line_in_set(FlowStreamSlice, (number * 5) % L2_SETS, 64'h7_8000 + 64'(number));
endfunction

// With spread set, the pool also holds that many lines of every other slice
function automatic void flow_pool(ref line_addr_t lines[$], input int unsigned spread = 0);
  for (int unsigned set = 0; set < FlowPoolSets; set++) begin
    lines.push_back(line_in_set(FlowStreamSlice, set, FlowPoolTag));
  end
  for (int unsigned slice = 0; slice < SLICES; slice++) begin
    for (int unsigned set = 0; set < spread && slice != FlowStreamSlice; set++) begin
      lines.push_back(line_in_set(slice, set % L2_SETS, FlowPoolTag));
    end
  end
endfunction

function automatic void flow_near(int unsigned core, ref line_addr_t lines[$]);
  for (int unsigned line = 0; line < FlowNearLines; line++) begin
    lines.push_back(HostBase + line_addr_t'(core * 64 + line));
  end
endfunction

// Loads every pool line once and every near line at workgroup scope, then
// streams from the given cores until stopped
task automatic start_hit_streams(int unsigned first_core, int unsigned near_percent,
                                 ref kd_tb_hit_stream streams[CORES], input int unsigned spread = 0);
  line_addr_t pool[$];
  line_addr_t near[$];
  kd_tb_op_t  ops [CORES][$];
  flow_pool(pool, spread);
  foreach (pool[position]) begin
    ops[first_core+position%(CORES-first_core)].push_back(load_op(pool[position], SCOPE_DEV));
  end
  for (int unsigned core = first_core; core < CORES; core++) begin
    near.delete();
    flow_near(core, near);
    foreach (near[position]) begin
      ops[core].push_back(load_op(near[position], SCOPE_WG));
    end
    set_queue(core, ops[core]);
  end
  wait_idle("hit stream warm-up");

  for (int unsigned core = first_core; core < CORES; core++) begin
    near.delete();
    flow_near(core, near);
    streams[core]     = new(random_for(6100 + core), pool, near, near_percent);
    env.streams[core] = streams[core];
  end
  repeat (200) @(negedge clk_i);
endtask

task automatic stop_hit_streams(int unsigned first_core, ref kd_tb_hit_stream streams[CORES]);
  for (int unsigned core = first_core; core < CORES; core++) begin
    streams[core].stop = 1'b1;
  end
  wait_idle("hit streams drained");
endtask

// --------------------------------------------------------------------------
// Late join of a fill's list
// --------------------------------------------------------------------------

// Loads of the last core that reach a slice as re-issued targets. A late
// load becomes one only when it joins a list after its fill was counted.
logic [SLICES-1:0] flow_late_target;
int unsigned       flow_late_targets;

for (genvar slice = 0; slice < SLICES; slice++) begin : gen_flow_target
  assign flow_late_target[slice] = u_dut.g_slice[slice].u_slice.u_tag.target_valid_i
      && u_dut.g_slice[slice].u_slice.u_tag.target_ready_o
      && u_dut.g_slice[slice].u_slice.u_tag.target_op_i.src == core_id_t'(CORES - 1);
end

always @(posedge clk_i) begin
  if (rst_ni) begin
    flow_late_targets += $countones(flow_late_target);
  end
end

// Core 0 fills a line's list with leading loads, and one more load of the
// line from the last core is issued at every cycle of a window around the
// fill's first R beat. Lists one short of full and full are both swept, so
// the load becomes the last leading load or waits for room. Every load
// must be answered once with the memory's value.
task automatic test_flow_late_join(int unsigned span);
  kd_tb_timed_stream leaders;
  kd_tb_timed_stream joiner;
  line_addr_t        line;
  int                start;
  int                arrival   [2];
  int                offset;
  int                earliest;
  int                latest;
  int unsigned       number;
  int unsigned       leading;
  int unsigned       rounds;

  if (CORES < 2) begin
    env.fail("flow_late_join needs two cores");
  end
  memory_latency(FlowLatency);
  number = 0;

  // Fill arrival after the first leading load, for each list length
  for (int unsigned full = 0; full < 2; full++) begin
    leading = L2_TARGETS - 1 + full;
    line    = flow_line(number++);
    leaders = new();
    start   = env.cycle + 4;
    for (int unsigned load = 0; load < leading; load++) begin
      leaders.add(load_op(line, SCOPE_DEV), start);
    end
    env.streams[0] = leaders;
    settle();
    if (!directed_first_beat.exists(line)) begin
      env.fail($sformatf("no R beat for line 0x%09h", line));
    end
    arrival[full] = directed_first_beat[line] - start;
    $display("[%0d] %0d leading loads: first R beat %0d cycles after their issue", env.cycle,
             leading, arrival[full]);
    expect_count("answers to the leading loads", leaders.answers.size(), leading);
  end

  earliest = 1 << 30;
  latest   = -(1 << 30);
  rounds   = 0;
  for (int delay = -int'(span); delay <= int'(span); delay++) begin
    for (int unsigned full = 0; full < 2; full++) begin
      leading = L2_TARGETS - 1 + full;
      line    = flow_line(number++);
      leaders = new();
      joiner  = new();
      start   = env.cycle + 4;
      for (int unsigned load = 0; load < leading; load++) begin
        leaders.add(load_op(line, SCOPE_DEV), start);
      end
      joiner.add(load_op(line, SCOPE_DEV), start + arrival[full] + delay);
      env.streams[0]       = leaders;
      env.streams[CORES-1] = joiner;
      settle();

      expect_count($sformatf("answers to %0d leading loads of 0x%09h", leading, line),
                   leaders.answers.size(), leading);
      expect_count($sformatf("answers to the load of 0x%09h at %0d", line, delay),
                   joiner.answers.size(), 1);
      foreach (leaders.answers[position]) begin
        expect_line("leading load", line, leaders.answers[position], kd_ref_memory::pattern(line));
      end
      if (joiner.answers.size() == 1) begin
        expect_line("late load", line, joiner.answers[0], kd_ref_memory::pattern(line));
      end
      expect_count($sformatf("reads of line 0x%09h", line), int'(reads_of(line)), 1);

      offset   = directed_load_taken[line] - directed_first_beat[line];
      earliest = (offset < earliest) ? offset : earliest;
      latest   = (offset > latest) ? offset : latest;
      rounds++;
    end
  end

  $display("late loads taken from %0d to %0d cycles around the first R beat, %0d rounds, %0d served behind the fill",
           earliest, latest, rounds, flow_late_targets);
  if (earliest > -int'(JoinMargin) || latest < int'(JoinMargin)) begin
    env.fail($sformatf("late loads taken %0d to %0d cycles around the fill, window missed it",
                       earliest, latest));
  end
  require("late loads served behind the fill", flow_late_targets, 1);
  require("loads checked", env.loads_checked, rounds * L2_TARGETS);
  require("directed checks", longint'(directed_checks), longint'(rounds * (L2_TARGETS + 3)));
endtask

// --------------------------------------------------------------------------
// Release and acquire answers beside a hit stream
// --------------------------------------------------------------------------

// Stamping reads are made fast, so that the stamped acquires of one core
// advance faster than a pressed scrub pass of the streamed slice ends
localparam int unsigned FlowStampLatency = 8;

// Streamed slice probes
logic     flow_park;
core_id_t flow_park_core;
logic     flow_wb_hold;
logic     flow_urgent;
logic     flow_epoch_valid;
logic     flow_epoch_ready;
kd_xrsp_t flow_epoch_answer;
logic     flow_journal_valid;
logic     flow_journal_ready;
kd_xrsp_t flow_journal_answer;
logic     flow_output_held;

assign flow_park           = u_dut.g_slice[FlowStreamSlice].u_slice.u_epoch.acquire_valid_i
                             && u_dut.g_slice[FlowStreamSlice].u_slice.u_epoch.acquire_park_o;
assign flow_park_core      = u_dut.g_slice[FlowStreamSlice].u_slice.u_epoch.acquire_src_i;
assign flow_wb_hold        = u_dut.g_slice[FlowStreamSlice].u_slice.u_epoch.wb_hold_o;
assign flow_urgent         = u_dut.g_slice[FlowStreamSlice].u_slice.u_epoch.scrub_urgent_o;
assign flow_epoch_valid    = u_dut.g_slice[FlowStreamSlice].u_slice.u_epoch.ack_valid_o;
assign flow_epoch_ready    = u_dut.g_slice[FlowStreamSlice].u_slice.u_epoch.ack_ready_i;
assign flow_epoch_answer   = u_dut.g_slice[FlowStreamSlice].u_slice.u_epoch.ack_o;
assign flow_journal_valid  = u_dut.g_slice[FlowStreamSlice].u_slice.u_journal.ack_valid_o;
assign flow_journal_ready  = u_dut.g_slice[FlowStreamSlice].u_slice.u_journal.ack_ready_i;
assign flow_journal_answer = u_dut.g_slice[FlowStreamSlice].u_slice.u_journal.ack_o;
assign flow_output_held    = u_dut.g_slice[FlowStreamSlice].u_slice.rsp_valid_o
                             && !u_dut.g_slice[FlowStreamSlice].u_slice.rsp_ready_i;

// Answers to core 0 at the streamed slice
typedef struct {
  int unsigned answers;
  int unsigned late;
  int          longest;
  int          waited;
  int          held;
} kd_tb_answer_port_t;

int unsigned        flow_parks       [CORES];
bit                 flow_parked;
int unsigned        flow_guard_cycles;
kd_tb_answer_port_t flow_epoch_port;
kd_tb_answer_port_t flow_journal_port;

// An answer offered to the output register is taken within one cycle of
// the queue side's turn, plus every cycle the crossbar holds the register
function automatic void flow_answer_cycle(ref kd_tb_answer_port_t port, input logic valid,
                                          input logic ready, input kd_xrsp_t answer);
  if (!valid || answer.dst != '0) begin
    return;
  end
  if (ready) begin
    port.answers++;
    if (port.waited > 1 + port.held) begin
      port.late++;
    end
    port.longest = (port.waited - port.held > port.longest) ? port.waited - port.held :
        port.longest;
    port.waited = 0;
    port.held   = 0;
  end else begin
    port.waited++;
    port.held += int'(flow_output_held);
  end
endfunction

always @(posedge clk_i or negedge rst_ni) begin
  if (!rst_ni) begin
    flow_parked               = 1'b0;
    flow_epoch_port.waited    = 0;
    flow_epoch_port.held      = 0;
    flow_journal_port.waited  = 0;
    flow_journal_port.held    = 0;
  end else begin
    if (flow_park) begin
      flow_parks[flow_park_core]++;
      flow_parked = flow_parked || flow_park_core == '0;
    end
    if (flow_parked && flow_urgent && !flow_wb_hold) begin
      flow_guard_cycles++;
    end
    if (flow_epoch_valid && flow_epoch_ready && flow_epoch_answer.dst == '0) begin
      flow_parked = 1'b0;
    end
    flow_answer_cycle(flow_epoch_port, flow_epoch_valid, flow_epoch_ready, flow_epoch_answer);
    flow_answer_cycle(flow_journal_port, flow_journal_valid, flow_journal_ready,
                      flow_journal_answer);
  end
end

// Every other core streams device hits to one slice, so its response queue
// is written in nearly every cycle. Core 0 releases after sparse system
// stores, then makes stamped acquires until one is parked at the streamed
// slice behind the wrap guard. The release, the parked acquire and the
// other cores' hits must all keep their bounds.
task automatic test_flow_answer_slot(int unsigned rounds);
  kd_tb_random        random;
  kd_tb_hit_stream    streams         [CORES];
  kd_tb_record_stream record;
  kd_tb_acquire_t     entry;
  line_addr_t         lines           [     $];
  kd_tb_op_t          ops             [     $];
  line_addr_t         line;
  longint             hits_at_start;
  real                baseline;
  real                floor;
  int                 cycles;
  int                 longest_release;
  int                 longest_acquire;
  int unsigned        stamped;
  int unsigned        attempts;
  int unsigned        parks;
  int unsigned        answered;
  int unsigned        guard_cycles;
  int unsigned        epoch_answers;

  if (CORES < 2) begin
    env.fail("flow_answer_slot needs two cores");
  end
  random = random_for(6200);
  memory_latency(FlowLatency);
  spread_lines(plusarg_or("lines", 64), 64'h5_8000, lines);
  store_lines(random, lines, SCOPE_SYS, "sparse system stores");
  start_hit_streams(1, 0, streams);

  // Stream rate with no fence open
  hits_at_start = responses_except(0);
  repeat (1000) @(negedge clk_i);
  baseline = real'(responses_except(0) - hits_at_start) / 1000.0;
  $display("[%0d] other cores complete %0.2f hits per cycle with no fence open", env.cycle,
           baseline);

  longest_release = 0;
  longest_acquire = 0;
  stamped         = 0;
  for (int unsigned round = 0; round < rounds; round++) begin

    // Release
    if (round != 0) begin
      lines.delete();
      spread_lines(4, 64'h5_9000 + 64'(round), lines);
      ops.delete();
      foreach (lines[position]) begin
        ops.push_back(store_op(lines[position], SCOPE_SYS, sparse_mask(random), random.line_data()
                      ));
      end
      run_on(0, ops, record);
    end
    hits_at_start = responses_except(0);
    run_on(0, '{fence_op(FENCE_REL, SCOPE_SYS)}, record);
    cycles = last_release_cycles();
    $display("[%0d] round %0d: release of %0d lines answered in %0d cycles, %0d hits meanwhile (%0.2f per cycle)",
             env.cycle, round, lines.size(), cycles, responses_except(0) - hits_at_start,
             real'(responses_except(0) - hits_at_start) / real'(cycles));
    longest_release = (cycles > longest_release) ? cycles : longest_release;
    if (round == 0) begin
      check_writes("release beside the hit stream");
    end
    if (cycles > int'(Uc3Target)) begin
      env.fail($sformatf("round %0d: release answered after %0d cycles, above %0d", round, cycles,
                         Uc3Target));
    end
    if (responses_except(0) - hits_at_start < longint'(cycles / 4)) begin
      env.fail($sformatf("round %0d: only %0d hits answered during the release", round,
                         responses_except(0) - hits_at_start));
    end

    // Stamped acquires until one parks
    memory_latency(FlowStampLatency);
    parks        = flow_parks[0];
    guard_cycles = flow_guard_cycles;
    attempts     = 0;
    while (flow_parks[0] == parks) begin
      if (attempts++ == ParkRoundLimit) begin
        env.fail($sformatf("round %0d: no acquire parked at slice %0d in %0d stamped acquires",
                           round, FlowStreamSlice, ParkRoundLimit));
      end
      line     = flow_slice_line(300 + stamped++);
      answered = acquire_log.size();
      epoch_answers = flow_epoch_port.answers;
      run_on(0, '{load_op(line, SCOPE_SYS), fence_op(FENCE_ACQ, SCOPE_SYS)}, record);
      expect_count("stamping load answers", record.answers.size(), 1);
      expect_line("stamping load", line, record.answers[0], kd_ref_memory::pattern(line));
      expect_count("acquire answers", acquire_log.size() - answered, 1);
      entry = last_acquire_of(0);
      if (entry.latency > acquire_bound(entry)) begin
        env.fail($sformatf("round %0d: acquire answered after %0d cycles, above %0d", round,
                           entry.latency, acquire_bound(entry)));
      end
    end
    memory_latency(FlowLatency);

    // The parked acquire
    $display("[%0d] round %0d: acquire parked after %0d stamped acquires, %0d cycles on the closed guard, answered in %0d cycles (bound %0d), %0d hits meanwhile (%0.2f per cycle), longest gap %0d",
             env.cycle, round, attempts, flow_guard_cycles - guard_cycles, entry.latency,
             acquire_bound(entry), entry.others, real'(entry.others) / real'(entry.latency),
             entry.gap);
    longest_acquire = (entry.latency > longest_acquire) ? entry.latency : longest_acquire;
    expect_count("parks of core 0", int'(flow_parks[0] - parks), 1);
    expect_count("parked acquire answers from the epoch", int'(flow_epoch_port.answers -
                 epoch_answers), 1);
    floor = ParkedShare * baseline * real'(entry.latency);
    if (real'(entry.others) < floor) begin
      env.fail($sformatf("round %0d: %0d hits answered in %0d cycles of a parked acquire, below %0.0f",
                         round, entry.others, entry.latency, floor));
    end
    if (entry.gap > quiet_bound(entry)) begin
      env.fail($sformatf("round %0d: no hit answered for %0d cycles of a parked acquire, above %0d",
                         round, entry.gap, quiet_bound(entry)));
    end
  end
  stop_hit_streams(1, streams);

  $display("answers beside hits: %0d rounds, longest release %0d, longest parked acquire %0d cycles, %0d stamped acquires",
           rounds, longest_release, longest_acquire, stamped);
  $display("answers at slice %0d: %0d release, %0d acquire, longest wait beyond held cycles %0d and %0d",
           FlowStreamSlice, flow_journal_port.answers, flow_epoch_port.answers,
           flow_journal_port.longest, flow_epoch_port.longest);
  require("releases answered", env.releases.size(), rounds);
  require("bytes confirmed by releases", env.model.release_bytes, lines.size());
  require("parked acquires", flow_parks[0], rounds);
  require("cycles on the closed guard", flow_guard_cycles, 1);
  require("release answers at the streamed slice", flow_journal_port.answers, rounds);
  expect_count("answers kept waiting behind the queue", int'(flow_journal_port.late +
               flow_epoch_port.late), 0);
endtask

// --------------------------------------------------------------------------
// Fill with a full list under a hit stream
// --------------------------------------------------------------------------

// Cycles in which the streamed slice's fill offer waits for response
// credits, and those in which a core request is held although a credit is
// left
int unsigned flow_fill_short;
int unsigned flow_core_behind_fill;
int unsigned flow_fill_offers;
int unsigned flow_fewest_credits = kd_l2_pkg::RSP_DEPTH;

always @(posedge clk_i) begin
  if (rst_ni && u_dut.g_slice[FlowStreamSlice].u_slice.u_tag.fill_valid_i) begin
    flow_fill_offers++;
    if (32'(u_dut.g_slice[FlowStreamSlice].u_slice.u_tag.rsp_credits_o) < flow_fewest_credits) begin
      flow_fewest_credits = 32'(u_dut.g_slice[FlowStreamSlice].u_slice.u_tag.rsp_credits_o);
    end
  end
  if (rst_ni && u_dut.g_slice[FlowStreamSlice].u_slice.u_tag.fill_valid_i
      && !u_dut.g_slice[FlowStreamSlice].u_slice.u_tag.fill_ready_o
      && 32'(u_dut.g_slice[FlowStreamSlice].u_slice.u_tag.rsp_credits_o)
         < 32'(u_dut.g_slice[FlowStreamSlice].u_slice.u_tag.fill_op_i.credits)) begin
    flow_fill_short++;
    if (u_dut.g_slice[FlowStreamSlice].u_slice.u_tag.core_valid_i
        && !u_dut.g_slice[FlowStreamSlice].u_slice.u_tag.core_ready_o
        && u_dut.g_slice[FlowStreamSlice].u_slice.u_tag.rsp_credits_o != '0) begin
      flow_core_behind_fill++;
    end
  end
end

// Every other core streams hits to one slice, half of them served by its
// own L1. Core 0 fills a miss's list with leading loads of that slice and
// fences. The loads and the fence must be answered within the bound.
//
// The L1 gives its own hits the core port ahead of buffered slice
// responses, so before each list the streaming cores may send only slice
// loads for feed cycles and then only L1 hits for hold cycles. With spread
// the streams also load lines of the other slices, whose responses compete
// with the streamed slice for each core's crossbar output.
task automatic test_flow_fill_reserve(int unsigned rounds);
  kd_tb_hit_stream    streams [CORES];
  kd_tb_record_stream record;
  kd_tb_op_t          ops     [$];
  line_addr_t         line;
  int                 started;
  int                 cycles;
  int                 longest;
  longint             hits_at_start;
  int unsigned        fences;
  int unsigned        first;
  int unsigned        near;
  int unsigned        feed;
  int unsigned        hold;
  int unsigned        hold_near;

  if (CORES < 2) begin
    env.fail("flow_fill_reserve needs two cores");
  end
  first = CORES - plusarg_or("streams", CORES - 1);
  if (first < 1 || first >= CORES) begin
    env.fail($sformatf("flow_fill_reserve streams from 1 to %0d cores", CORES - 1));
  end
  memory_latency(FlowLatency);
  near      = plusarg_or("near", 50);
  feed      = plusarg_or("feed", 0);
  hold      = plusarg_or("hold", 0);
  hold_near = plusarg_or("hold_near", 100);
  start_hit_streams(first, near, streams, plusarg_or("spread", 0));

  longest = 0;
  for (int unsigned round = 0; round < rounds; round++) begin
    line = flow_slice_line(round);
    ops.delete();
    for (int unsigned load = 0; load < L2_TARGETS; load++) begin
      ops.push_back(load_op(line, SCOPE_DEV));
    end
    ops.push_back(fence_op(FENCE_ACQREL, SCOPE_DEV));
    // Back up the streamed slice
    if (hold != 0) begin
      for (int unsigned core = first; core < CORES; core++) begin
        streams[core].near_percent = 0;
      end
      repeat (feed) @(negedge clk_i);
      for (int unsigned core = first; core < CORES; core++) begin
        streams[core].near_percent = hold_near;
      end
    end

    fences  = env.fences_answered;
    hits_at_start  = responses_except(0);
    started = env.cycle;
    record  = new();
    record.queue = ops;
    env.streams[0] = record;
    do begin
      @(negedge clk_i);
      if (hold != 0 && env.cycle - started == int'(hold)) begin
        for (int unsigned core = first; core < CORES; core++) begin
          streams[core].near_percent = near;
        end
      end
      if (env.cycle - started > fill_reserve_bound()) begin
        env.fail($sformatf("round %0d: %0d of %0d loads and %0d fences answered after %0d cycles",
                           round, record.answers.size(), L2_TARGETS,
                           env.fences_answered - fences, fill_reserve_bound()));
      end
    end while (!core_quiet(
        0
    ));
    if (hold != 0) begin
      for (int unsigned core = first; core < CORES; core++) begin
        streams[core].near_percent = near;
      end
    end
    cycles = env.cycle - started;
    $display("[%0d] round %0d: %0d loads of 0x%09h and the fence answered in %0d cycles, %0d hits meanwhile",
             env.cycle, round, L2_TARGETS, line, cycles, responses_except(0) - hits_at_start);
    longest = (cycles > longest) ? cycles : longest;

    expect_count($sformatf("answers to the loads of 0x%09h", line), record.answers.size(),
                 L2_TARGETS);
    expect_count("fences answered", int'(env.fences_answered - fences), 1);
    expect_count($sformatf("reads of line 0x%09h", line), int'(reads_of(line)), 1);
    foreach (record.answers[position]) begin
      expect_line("leading load", line, record.answers[position], kd_ref_memory::pattern(line));
    end
    if (responses_except(0) - hits_at_start < longint'(cycles / 2)) begin
      env.fail($sformatf("round %0d: only %0d hits answered in %0d cycles", round,
                         responses_except(0) - hits_at_start, cycles));
    end
  end
  stop_hit_streams(first, streams);

  $display("fills beside hits: %0d rounds, longest %0d cycles (bound %0d)", rounds, longest,
           fill_reserve_bound());
  $display("fill offered for %0d cycles with at least %0d credits left, short of credits for %0d cycles, %0d of them with a core request held",
           flow_fill_offers, flow_fewest_credits, flow_fill_short, flow_core_behind_fill);
  require("cycles of a fill short of credits", flow_fill_short, 1);
  require("core requests held behind a reserving fill", flow_core_behind_fill, 1);
  require("directed checks", longint'(directed_checks), longint'(rounds * (L2_TARGETS + 3)));
endtask

// --------------------------------------------------------------------------
// Release under evicting stores
// --------------------------------------------------------------------------

localparam int unsigned ReleaseStreamSet = 9;
localparam int unsigned EvictFirstSet = 16;
localparam longint unsigned EvictFillTag = 64'h6_c000;

// The watchdog counts from the issue of the release at core 0, which adds the
// L1 and crossbar passes to the slice's count, so it allows this over the bound.
localparam int unsigned ReleaseWatchdogMargin = 1000;

// Wait at the ingress and P0, a running drain, the release's own drain and
// the answer, for the full build. It holds while fewer stores than the journal
// limit (1,024 at reset) have reached the slice, because no append can then
// have been dropped and every pass is a drain.
localparam int unsigned DrainReleaseBound = 6041 + 2 * 44828 + 17;

// Partial stores to new lines of full dirty sets, so that each store
// evicts a dirty line and takes a write-back credit at P3
class kd_tb_partial_evictor_stream extends kd_tb_evictor_stream;

  function new(kd_tb_random random, longint unsigned tag, int start, int unsigned gap);
    super.new(random, tag, start, gap);
  endfunction

  virtual function bit next(output kd_tb_op_t op);
    if (!super.next(op)) begin
      return 1'b0;
    end
    op.be = sparse_mask(random);
    return 1'b1;
  endfunction

endclass

// Write-backs of the evict sets on AXI, by slice
int unsigned flow_evict_writes[SLICES];

always @(posedge clk_i or negedge rst_ni) begin
  if (!rst_ni) begin
    foreach (flow_evict_writes[slice]) begin
      flow_evict_writes[slice] = 0;
    end
  end else begin
    for (int slice = 0; slice < SLICES; slice++) begin
      if (aw_valid[slice] && aw_ready[slice]
          && set_of_line(line_addr_t'(aw[slice].addr >> OFFSET_W)) != ReleaseStreamSet) begin
        flow_evict_writes[slice]++;
      end
    end
  end
end

function automatic int unsigned evict_stores(kd_tb_partial_evictor_stream evictors[CORES]);
  int unsigned total;
  total = 0;
  for (int unsigned core = 1; core < CORES; core++) begin
    total += evictors[core].count;
  end
  return total;
endfunction

// Core 0 stores sparse bytes of lines in one set of the streamed slice and
// releases at system scope. Beforehand the other cores fill a group of sets
// of that slice with dirty lines, and during the release they stream partial
// stores to new lines of those sets. Every such store evicts a dirty line,
// so the streams take write-back credits as fast as the write responses
// return them.
task automatic test_release_under_stream(int unsigned rounds);
  kd_tb_random                 random;
  kd_tb_partial_evictor_stream evictors [CORES];
  kd_tb_record_stream          fills    [CORES];
  kd_tb_record_stream          record;
  kd_tb_op_t                   ops      [$];
  kd_tb_op_t                   fill_ops [CORES][$];
  int unsigned                 bound;
  int unsigned                 watchdog;
  int unsigned                 lines;
  int unsigned                 sets;
  int unsigned                 least_writes;
  int unsigned                 position;
  int                          started;
  int                          cycles;
  int                          longest;
  int unsigned                 answered;
  int unsigned                 stores_at_start;
  int unsigned                 stores_during;
  int unsigned                 writes_at_start;
  int unsigned                 writes_during;
  int unsigned                 fewest_writes;
  int unsigned                 drain_bound;
  int unsigned                 slice_stores;
  int unsigned                 drain_rounds;

  if (CORES < 3) begin
    env.fail("release_under_stream needs three cores");
  end
  random       = random_for(6300);
  bound        = plusarg_or("release_bound", Uc3Target);
  watchdog     = plusarg_or("release_watchdog", bound + ReleaseWatchdogMargin);
  lines        = plusarg_or("lines", 4);
  sets         = plusarg_or("evict_sets", 8);
  least_writes = plusarg_or("least_writes", WB_ENTRIES);
  drain_bound  = plusarg_or("drain_bound", DrainReleaseBound);
  memory_latency(FlowLatency);

  // Dirty every way of the evict sets
  position = 0;
  for (int unsigned set = EvictFirstSet; set < EvictFirstSet + sets; set++) begin
    for (int unsigned way = 0; way < L2_WAYS; way++) begin
      fill_ops[1+position%(CORES-1)].push_back(store_op(
                                               line_in_set(FlowStreamSlice, set,
                                                           EvictFillTag + 64'(way)),
                                               SCOPE_DEV, '1, random.line_data()));
      position++;
    end
  end
  for (int unsigned core = 1; core < CORES; core++) begin
    fills[core]        = new();
    fills[core].queue  = fill_ops[core];
    env.streams[core]  = fills[core];
  end
  wait_idle("evict sets dirtied");

  // Streams
  for (int unsigned core = 1; core < CORES; core++) begin
    evictors[core] = new(random_for(6310 + core), 64'h7_0000 + 64'(core) * 64'h1_0000, env.cycle,
                         plusarg_or("evict_gap", 1));
    for (int unsigned set = EvictFirstSet; set < EvictFirstSet + sets; set++) begin
      evictors[core].add_set(FlowStreamSlice, set);
    end
    env.streams[core] = evictors[core];
  end
  repeat (plusarg_or("warm_up", 1000)) @(negedge clk_i);

  longest       = 0;
  fewest_writes = '1;
  drain_rounds  = 0;
  answered      = env.releases.size();
  for (int unsigned round = 0; round < rounds; round++) begin
    ops.delete();
    for (int unsigned line = 0; line < lines; line++) begin
      ops.push_back(store_op(
                    line_in_set(FlowStreamSlice, ReleaseStreamSet, 64'h5_a000 + 64'(round * 16 + line)),
                    SCOPE_SYS, sparse_mask(random), random.line_data()));
    end
    run_on(0, ops, record);

    // Release
    stores_at_start = evict_stores(evictors);
    writes_at_start = flow_evict_writes[FlowStreamSlice];
    started         = env.cycle;
    record          = new();
    record.queue    = '{fence_op(FENCE_REL, SCOPE_SYS)};
    env.streams[0]  = record;
    do begin
      @(negedge clk_i);
      if (env.cycle - started > int'(watchdog)) begin
        env.fail($sformatf(
                 "round %0d: release not answered %0d cycles after issue, %0d evicting stores and %0d write-backs meanwhile",
                 round, watchdog, evict_stores(evictors) - stores_at_start,
                 flow_evict_writes[FlowStreamSlice] - writes_at_start));
      end
    end while (!core_quiet(
        0
    ));
    cycles        = last_release_cycles();
    stores_during = evict_stores(evictors) - stores_at_start;
    writes_during = flow_evict_writes[FlowStreamSlice] - writes_at_start;
    $display(
        "[%0d] round %0d: release of %0d lines answered in %0d cycles, %0d evicting stores and %0d write-backs of slice %0d meanwhile",
        env.cycle, round, lines, cycles, stores_during, writes_during, FlowStreamSlice);
    longest       = (cycles > longest) ? cycles : longest;
    fewest_writes = (writes_during < fewest_writes) ? writes_during : fewest_writes;

    // Bound and case reached
    if (cycles > int'(bound)) begin
      env.fail($sformatf("round %0d: release answered after %0d cycles, above %0d", round, cycles,
                         bound));
    end
    slice_stores = sets * L2_WAYS + evict_stores(evictors) + (round + 1) * lines;
    if (slice_stores < JOURNAL_DEPTH) begin
      drain_rounds++;
      if (cycles > int'(drain_bound)) begin
        env.fail($sformatf(
                 "round %0d: release answered after %0d cycles with only drains possible, above %0d",
                 round, cycles, drain_bound));
      end
    end
    if (writes_during < least_writes) begin
      env.fail($sformatf(
               "round %0d: only %0d write-backs of the evict sets during the release, %0d needed",
               round, writes_during, least_writes));
    end
    if (stores_during == 0) begin
      env.fail($sformatf("round %0d: no evicting store issued during the release", round));
    end
  end

  for (int unsigned core = 1; core < CORES; core++) begin
    evictors[core].stop = 1'b1;
  end
  wait_idle("streams drained");
  $display("release under stream: %0d rounds, longest %0d cycles (bound %0d), fewest %0d write-backs",
           rounds, longest, bound, fewest_writes);
  require("releases answered under the streams", longint'(env.releases.size() - answered),
          longint'(rounds));
  require("releases held to the drain bound", longint'(drain_rounds), 1);
endtask

// --------------------------------------------------------------------------
// Same-set follow pairs
// --------------------------------------------------------------------------

localparam longint unsigned FollowVictimTag = 64'h6_9000;
localparam longint unsigned FollowMixTag = 64'h6_a000;
localparam int unsigned FollowFirstSet = 8;
localparam int unsigned FollowMixSets = 4;
localparam int unsigned FollowMixTags = 24;

// Core 0 works on a few sets of one slice. Each round first leaves a dirty
// line as the PLRU victim of its set, then sends a load miss of the set with
// a load of that victim right behind it. A random stream of device loads,
// stores with an empty byte enable (which write no bank) and partial stores
// then keeps misses, fills and dirty evictions of four sets going.
task automatic test_follow_pairs(int unsigned rounds, int unsigned requests);
  kd_tb_random random;
  kd_tb_op_t   ops     [$];
  line_addr_t  lines   [$];
  line_addr_t  victim;
  line_addr_t  line;
  int unsigned set;
  longint      loads;
  longint      checked;

  random = random_for(6400);
  memory_latency(FlowLatency);
  checked = env.loads_checked;
  loads   = 0;

  // Victim line right behind the miss that evicts it
  for (int unsigned round = 0; round < rounds; round++) begin
    set    = (FollowFirstSet + round) % L2_SETS;
    victim = line_in_set(FlowStreamSlice, set, FollowVictimTag);
    ops    = '{store_op(victim, SCOPE_DEV, random.store_mask() | byte_mask_t'(1),
                        random.line_data())};
    lines.push_back(victim);
    for (int unsigned way = 1; way < L2_WAYS; way++) begin
      line = line_in_set(FlowStreamSlice, set, FollowVictimTag + 64'(way));
      ops.push_back(load_op(line, SCOPE_DEV));
      lines.push_back(line);
    end
    set_queue(0, ops);
    wait_idle($sformatf("set %0d filled", set));

    line = line_in_set(FlowStreamSlice, set, FollowVictimTag + 64'(L2_WAYS));
    lines.push_back(line);
    set_queue(0, '{load_op(line, SCOPE_DEV), load_op(victim, SCOPE_DEV)});
    wait_idle($sformatf("set %0d victim followed", set));
    loads += longint'(L2_WAYS) + 1;
  end

  // Random stream over four sets
  ops.delete();
  for (int unsigned request = 0; request < requests; request++) begin
    set  = (FollowFirstSet + rounds + random.below(FollowMixSets)) % L2_SETS;
    line = line_in_set(FlowStreamSlice, set, FollowMixTag + 64'(random.below(FollowMixTags)));
    case (random.below(10))
      0, 1, 2, 3, 4, 5: begin
        ops.push_back(load_op(line, SCOPE_DEV));
        loads++;
      end
      6, 7:    ops.push_back(store_op(line, SCOPE_DEV, '0, random.line_data()));
      default: ops.push_back(store_op(line, SCOPE_DEV, random.store_mask(), random.line_data()));
    endcase
    if (!(line inside {lines})) begin
      lines.push_back(line);
    end
  end
  set_queue(0, ops);
  wait_idle("follow stream");

  require("loads checked", env.loads_checked - checked, loads);
  audit(lines);
endtask

// --------------------------------------------------------------------------
// Dispatch
// --------------------------------------------------------------------------

task automatic run_flow_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "flow_late_join":    test_flow_late_join(plusarg_or("span", 24));
    "flow_answer_slot":  test_flow_answer_slot(plusarg_or("rounds", 3));
    "flow_fill_reserve": test_flow_fill_reserve(plusarg_or("rounds", 24));
    "release_under_stream": test_release_under_stream(plusarg_or("rounds", 4));
    "follow_pairs":      test_follow_pairs(plusarg_or("rounds", 8), plusarg_or("requests", 3000));
    default:             found = 1'b0;
  endcase
endtask

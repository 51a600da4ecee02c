// ============================================================================
// tb_kd_top_allops.svh
// Random test of every operation with errors and commands
// ============================================================================

// --------------------------------------------------------------------------
// Constants
// --------------------------------------------------------------------------

localparam line_addr_t AllopsBase = line_addr_t'(34'h0_0600_0000);
localparam line_addr_t AllopsBufferBase = line_addr_t'(34'h0_0680_0000);
localparam int unsigned AllopsShared = (CORES == 8) ? 64 : 12;
localparam int unsigned AllopsPrivate = (CORES == 8) ? 16 : 6;
localparam int unsigned AllopsBuffers = (CORES == 8) ? 16 : 4;
localparam int unsigned AllopsJournal = (CORES == 8) ? 24 : 8;
localparam int unsigned ErrorReach = 256;
localparam int unsigned ErrorLatency = 8;
localparam int unsigned CounterLatency = 4;
localparam logic [APB_DATA_W-1:0] ErrAllBits = 32'hf;
localparam logic [APB_ADDR_W-1:0] CounterAdvances = 12'h018;

// --------------------------------------------------------------------------
// Stream
// --------------------------------------------------------------------------

// Every request kind at every scope. The host owns some 8-byte words of
// each buffer line, which the cores read and never write, so host writes
// to them keep the rule of the Kaduna-L2 Interface Specification, section
// 6.4, at any time.
class kd_tb_allops_stream extends kd_tb_stream;

  kd_tb_random random;
  line_addr_t shared_lines[$];
  line_addr_t private_lines[$];
  line_addr_t journal_lines[$];
  line_addr_t buffer_lines[$];
  logic [LINE_BYTES/8-1:0] gpu_words[$];
  int unsigned remaining;
  int unsigned fence_percent;
  int unsigned system_fence_percent;
  int unsigned atomic_percent;
  int unsigned store_percent;
  int unsigned malformed_percent;
  amo_data_t last_old[line_addr_t];

  function new(kd_tb_random random, int unsigned count);
    this.random               = random;
    this.remaining            = count;
    this.fence_percent        = 3;
    this.system_fence_percent = 40;
    this.atomic_percent       = 12;
    this.store_percent        = 40;
    this.malformed_percent    = 1;
  endfunction

  function kd_scope_e pick_scope(int unsigned workgroup, int unsigned device);
    int unsigned roll;
    roll = random.below(100);
    if (roll < workgroup) begin
      return SCOPE_WG;
    end
    return (roll < workgroup + device) ? SCOPE_DEV : SCOPE_SYS;
  endfunction

  function kd_tb_op_t random_fence();
    kd_fence_e fence;
    kd_scope_e scope;
    case (random.below(
        3
    ))
      0:       fence = FENCE_REL;
      1:       fence = FENCE_ACQ;
      default: fence = FENCE_ACQREL;
    endcase
    if (random.chance(system_fence_percent)) begin
      scope = SCOPE_SYS;
    end else begin
      scope = random.chance(60) ? SCOPE_DEV : SCOPE_WG;
    end
    return fence_op(fence, scope);
  endfunction

  // Scope 3 at every op, fence kind 0, and atomics with a reserved code or
  // a byte enable that is not one aligned word
  function kd_tb_op_t random_malformed(line_addr_t addr, byte_mask_t mask);
    kd_tb_op_t op;
    case (random.below(
        6
    ))
      0: op = load_op(addr, SCOPE_RSVD);
      1: op = store_op(addr, SCOPE_RSVD, random.store_mask() & mask, random.line_data());
      2: op = fence_op(FENCE_RSVD, pick_scope(30, 30));
      3: op = fence_op(kd_fence_e'(1 + random.below(3)), SCOPE_RSVD);
      4: begin
        op     = atomic_op(addr, SCOPE_DEV, AMO_ADD, AMO_SIZE_64, 0, random.next64());
        op.amo = kd_amo_e'(10 + random.below(6));
      end
      default: begin
        op    = atomic_op(addr, pick_scope(30, 30), AMO_OR, AMO_SIZE_32, 0, random.next64());
        op.be = byte_mask_t'(8'hff) << (4 * random.below(15));
      end
    endcase
    return op;
  endfunction

  // Every operation and size. A CAS compares with the last old value seen
  // on the line half of the time, so some succeed.
  function kd_tb_op_t random_atomic(line_addr_t addr, logic [LINE_BYTES/8-1:0] words);
    kd_amo_size_e size;
    kd_amo_e      amo;
    amo_data_t    compare;
    int unsigned  word;
    int unsigned  slot;
    kd_tb_op_t    op;
    do begin
      word = random.below(LINE_BYTES / 8);
    end while (!words[word]);
    size    = random.chance(50) ? AMO_SIZE_64 : AMO_SIZE_32;
    amo     = kd_amo_e'(random.below(10));
    compare = random.next64();
    if (amo == AMO_CAS && last_old.exists(addr) && random.chance(50)) begin
      compare = last_old[addr];
    end
    slot = (size == AMO_SIZE_64) ? word : 2 * word + random.below(2);
    op   = atomic_op(addr, pick_scope(30, 35), amo, size, slot, random.next64(), compare);
    op.data |= random.line_data() & ~amo_lanes(op.be);
    return op;
  endfunction

  virtual function void observe(kd_tb_op_t op, line_data_t data);
    if (op.op == OP_ATOMIC) begin
      last_old[op.addr] = amo_extract(data, op.be, op.size);
    end
  endfunction

  virtual function bit next(output kd_tb_op_t op);
    line_addr_t                     addr;
    logic        [LINE_BYTES/8-1:0] words;
    byte_mask_t                     mask;
    int unsigned                    roll;
    int unsigned                    position;
    if (queue.size() != 0) begin
      return super.next(op);
    end
    if (remaining == 0) begin
      return 1'b0;
    end
    remaining--;

    if (random.chance(fence_percent)) begin
      op = random_fence();
      return 1'b1;
    end

    words = '1;
    roll  = random.below(100);
    if (roll < 15) begin
      position = random.below(buffer_lines.size());
      addr     = buffer_lines[position];
      words    = gpu_words[position];
    end else if (roll < 60) begin
      addr = shared_lines[random.below(shared_lines.size())];
    end else if (roll < 80) begin
      addr = private_lines[random.below(private_lines.size())];
    end else begin
      addr = journal_lines[random.below(journal_lines.size())];
    end

    mask = '0;
    for (int unsigned word = 0; word < LINE_BYTES / 8; word++) begin
      mask[word*8+:8] = {8{words[word]}};
    end
    if (random.chance(malformed_percent)) begin
      op = random_malformed(addr, mask);
      return 1'b1;
    end
    if (random.chance(atomic_percent)) begin
      op = random_atomic(addr, words);
      return 1'b1;
    end
    mask &= random.store_mask();
    if (random.chance(store_percent) && mask != '0) begin
      op = store_op(addr, pick_scope(30, 30), mask, random.line_data());
    end else begin
      op = load_op(addr, pick_scope(35, 30));
    end
    return 1'b1;
  endfunction

  virtual function bit done();
    return remaining == 0 && queue.size() == 0;
  endfunction

endclass

// --------------------------------------------------------------------------
// Error and request monitor
// --------------------------------------------------------------------------

// One error reported on an AXI or far-atomic port. The last beat of a failed
// read is kept as an end mark for the error answers, which the error log
// never sees, because the read was logged at its first failing beat.
typedef struct {
  int          cycle;
  int unsigned slice;
  line_addr_t  line;
  kd_err_e     kind;
  bit          read_end;
} kd_tb_port_error_t;

typedef struct {
  kd_core_req_t request;
  int           accepted;
  bit           open;
} kd_tb_open_request_t;

kd_tb_port_error_t   allops_errors      [     $];
kd_tb_open_request_t allops_open        [ CORES] [     IDS];
line_addr_t          allops_read_line   [SLICES] [ ReadIds];
bit                  allops_read_failed [SLICES] [ ReadIds];
line_addr_t          allops_write_line  [SLICES] [WriteIds];
line_addr_t          allops_far_line    [SLICES] [L2_MSHRS];
longint              allops_atomics     [     3];
longint              allops_err_answers;
longint              allops_malformed;
int                  allops_clear_cycle;

// Lines stored at system scope per slice while no pass can run, for the
// journal overflow count. A pass runs only for a waiting release, a
// command or the watermark, so with none of them every such line holds a
// journal entry, and more lines than LIMIT overflow it. A drain started by
// a watermark may still run after the watermark is cleared, so a window
// opens only well after any threshold write.
localparam int unsigned ThresholdSettle = 4 * JOURNAL_DEPTH + 1000;
bit          allops_window_lines  [SLICES] [line_addr_t];
bit          allops_window_open;
bit          allops_window_clean;
int          allops_window_start;
int unsigned allops_window_limit;
int unsigned allops_releases_open;
bit          allops_command_busy;
int          allops_quiet_from;
longint      allops_overflows;
longint      allops_sys_acquires;
int unsigned allops_limit;
int unsigned allops_watermark;

// Outstanding-request counters as kd_scope keeps them, and the cycles in
// which a core presented a request that was not taken
int unsigned scope_reads          [ CORES];
int unsigned scope_writes         [ CORES] [     SLICES];
int unsigned scope_slice          [ CORES] [        IDS];
longint      stall_cycles         [ CORES] [          2];
longint      stall_full           [ CORES] [          2];
longint      stall_other          [ CORES] [          2];
longint      stall_valid          [ CORES] [          2];

// +allops_trace prints every port error and system release, and
// +trace_line=<hex> every request and transfer of one line
bit          allops_trace;
bit          trace_one;
line_addr_t  trace_line;

initial begin
  allops_trace = $test$plusargs("allops_trace");
  trace_one    = $value$plusargs("trace_line=%h", trace_line);
end

always @(posedge clk_i) begin
  if (rst_ni && trace_one) begin
    for (int core = 0; core < CORES; core++) begin
      if (core_req_valid[core] && core_req_ready[core] && core_req[core].addr == trace_line) begin
        $display("[%0d] line: core %0d id 0x%02h op %0d scope %0d amo %0d be 0x%016h data 0x%0128h",
                 env.cycle, core, core_req[core].id, core_req[core].op, core_req[core].scope,
                 core_req[core].amo, core_req[core].be, core_req[core].data);
      end
      if (core_rsp_valid[core] && allops_open[core][core_rsp[core].id].open
          && allops_open[core][core_rsp[core].id].request.addr == trace_line) begin
        $display("[%0d] line: core %0d id 0x%02h answered err %0d data 0x%0128h", env.cycle, core,
                 core_rsp[core].id, core_rsp[core].err, core_rsp[core].data);
      end
    end
    for (int slice = 0; slice < SLICES; slice++) begin
      if (aw_valid[slice] && aw_ready[slice] && (aw[slice].addr >> OFFSET_W) == trace_line) begin
        $display("[%0d] line: AW id %0d addr 0x%010h len %0d", env.cycle, aw[slice].id,
                 aw[slice].addr, aw[slice].len);
      end
      if (w_valid[slice] && w_ready[slice]) begin
        $display("[%0d] line: slice %0d W strb 0x%08h data 0x%064h", env.cycle, slice,
                 w[slice].strb, w[slice].data);
      end
      if (ar_valid[slice] && ar_ready[slice] && (ar[slice].addr >> OFFSET_W) == trace_line) begin
        $display("[%0d] line: AR id %0d", env.cycle, ar[slice].id);
      end
      if (far_req_valid[slice] && far_req_ready[slice]
          && (far_req[slice].addr >> OFFSET_W) == trace_line) begin
        $display("[%0d] line: far request id %0d addr 0x%010h amo %0d", env.cycle,
                 far_req[slice].id, far_req[slice].addr, far_req[slice].amo);
      end
    end
  end
end

function automatic void note_port_error(int unsigned slice, line_addr_t line, kd_err_e kind,
                                        bit read_end = 1'b0);
  kd_tb_port_error_t event_record;
  if (allops_trace) begin
    $display("[%0d] trace: slice %0d %s of line 0x%09h%s", env.cycle, slice, kind.name(), line,
             read_end ? ", last beat" : "");
  end
  event_record.cycle    = env.cycle;
  event_record.slice    = slice;
  event_record.line     = line;
  event_record.kind     = kind;
  event_record.read_end = read_end;
  allops_errors.push_back(event_record);
endfunction

// An error response needs a failed read of its line, or a failed far
// atomic for a system atomic, that completed while it was outstanding.
// A workgroup load that joined an L1 miss may be taken shortly after the
// failure reached the slice.
function automatic void check_error_answer(int unsigned core, kd_tb_open_request_t entry);
  kd_tb_op_t op;
  op       = '0;
  op.op    = entry.request.op;
  op.addr  = entry.request.addr;
  op.scope = entry.request.scope;
  op.fence = entry.request.fence;
  op.amo   = entry.request.amo;
  op.size  = entry.request.size;
  op.be    = entry.request.be;
  if (request_malformed(op) || atomic_malformed(op)) begin
    allops_malformed++;
    return;
  end
  if (op.op == OP_FENCE) begin
    return;
  end
  allops_err_answers++;
  foreach (allops_errors[position]) begin
    kd_tb_port_error_t failure;
    failure = allops_errors[position];
    if (failure.line != entry.request.addr || failure.cycle + int'(ErrorReach) < entry.accepted)
      continue;
    if (failure.kind == ERR_RRESP || (failure.kind == ERR_FAR && op.op == OP_ATOMIC)) begin
      return;
    end
  end
  env.fail($sformatf(
           "core %0d id 0x%02h %s accepted %0d answered %0d with err, no failed read or far atomic",
           core,
           entry.request.id,
           op_name(
               op
           ),
           entry.accepted,
           env.cycle
           ));
endfunction

function automatic void scope_stall(int unsigned core);
  kd_core_req_t request;
  bit           full;
  bit           own;
  int unsigned  slice;
  request = core_req[core];
  slice   = slice_of_line(request.addr);
  full    = scope_reads[core] >= SCOPE_CNT_MAX;
  foreach (scope_writes[core][other]) begin
    full |= scope_writes[core][other] >= SCOPE_CNT_MAX;
  end
  case (request.op)
    OP_LOAD:  own = scope_reads[core] >= SCOPE_CNT_MAX;
    OP_STORE: own = scope_writes[core][slice] >= SCOPE_CNT_MAX;
    OP_ATOMIC: begin
      own = scope_reads[core] >= SCOPE_CNT_MAX || scope_writes[core][slice] >= SCOPE_CNT_MAX;
    end
    default:  own = 1'b1;
  endcase
  for (int unsigned window = 0; window < 2; window++) begin
    if (window == 1 && !env.measuring) continue;
    stall_valid[core][window]++;
    if (!core_req_ready[core]) begin
      stall_cycles[core][window]++;
      stall_full[core][window] += full;
      stall_other[core][window] += full && !own;
    end
  end
endfunction

function automatic void scope_taken(int unsigned core, kd_core_req_t request);
  int unsigned slice;
  slice                         = slice_of_line(request.addr);
  scope_slice[core][request.id] = slice;
  if (request.op inside {OP_LOAD, OP_ATOMIC}) begin
    scope_reads[core]++;
  end
  if (request.op inside {OP_STORE, OP_ATOMIC}) begin
    scope_writes[core][slice]++;
  end
endfunction

function automatic void scope_answered(int unsigned core, kd_core_rsp_t response);
  int unsigned slice;
  slice = scope_slice[core][response.id];
  if (response.kind inside {RSP_LOAD, RSP_ATOMIC} && scope_reads[core] != 0) begin
    scope_reads[core]--;
  end
  if (response.kind inside {RSP_STORE, RSP_ATOMIC} && scope_writes[core][slice] != 0) begin
    scope_writes[core][slice]--;
  end
endfunction

function automatic void journal_window_close();
  foreach (allops_window_lines[slice]) begin
    if (allops_window_open && allops_window_clean && allops_watermark == 0
        && allops_window_limit == allops_limit
        && allops_window_lines[slice].num() > allops_limit) begin
      allops_overflows++;
    end
    allops_window_lines[slice].delete();
  end
  allops_window_open = 1'b0;
endfunction

function automatic void threshold_written();
  allops_window_clean = 1'b0;
  allops_quiet_from   = env.cycle + int'(ThresholdSettle);
endfunction

always @(posedge clk_i or negedge rst_ni) begin
  if (!rst_ni) begin
    foreach (allops_open[core]) begin
      scope_reads[core] = 0;
      foreach (allops_open[core][id]) begin
        allops_open[core][id].open = 1'b0;
      end
      foreach (scope_writes[core][slice]) begin
        scope_writes[core][slice] = 0;
      end
    end
    foreach (allops_read_failed[slice]) begin
      foreach (allops_read_failed[slice][id]) begin
        allops_read_failed[slice][id] = 1'b0;
      end
    end
    allops_clear_cycle   = env.cycle;
    allops_limit         = JOURNAL_DEPTH;
    allops_watermark     = 0;
    allops_window_open   = 1'b0;
    allops_releases_open = 0;
    allops_command_busy  = 1'b0;
    allops_quiet_from    = env.cycle;
  end else begin
    for (int slice = 0; slice < SLICES; slice++) begin
      if (ar_valid[slice] && ar_ready[slice]) begin
        allops_read_line[slice][ar[slice].id]   = line_addr_t'(ar[slice].addr >> OFFSET_W);
        allops_read_failed[slice][ar[slice].id] = 1'b0;
      end
      // The first failing beat is logged, and the last one ends the read
      if (r_valid[slice] && r_ready[slice]) begin
        if (r[slice].resp != AXI_RESP_OKAY && !allops_read_failed[slice][r[slice].id]) begin
          allops_read_failed[slice][r[slice].id] = 1'b1;
          note_port_error(slice, allops_read_line[slice][r[slice].id], ERR_RRESP);
        end else if (r[slice].last && allops_read_failed[slice][r[slice].id]) begin
          note_port_error(slice, allops_read_line[slice][r[slice].id], ERR_RRESP, 1'b1);
        end
      end
      if (aw_valid[slice] && aw_ready[slice]) begin
        allops_write_line[slice][aw[slice].id] = line_addr_t'(aw[slice].addr >> OFFSET_W);
      end
      if (b_valid[slice] && b_ready[slice] && b[slice].resp != AXI_RESP_OKAY) begin
        note_port_error(slice, allops_write_line[slice][b[slice].id], ERR_BRESP);
      end
      if (far_req_valid[slice] && far_req_ready[slice]) begin
        allops_far_line[slice][far_req[slice].id] = line_addr_t'(far_req[slice].addr >> OFFSET_W);
      end
      if (far_rsp_valid[slice] && far_rsp_ready[slice] && far_rsp[slice].err) begin
        note_port_error(slice, allops_far_line[slice][far_rsp[slice].id], ERR_FAR);
      end
    end

    for (int core = 0; core < CORES; core++) begin
      if (core_req_valid[core] && env.run_age > int'(READY_LIMIT)) begin
        scope_stall(core);
      end
      if (core_rsp_valid[core]) begin
        kd_tb_open_request_t entry;
        entry = allops_open[core][core_rsp[core].id];
        scope_answered(core, core_rsp[core]);
        if (entry.open) begin
          if (core_rsp[core].err) begin
            check_error_answer(core, entry);
          end else if (entry.request.op == OP_ATOMIC && entry.request.scope != SCOPE_RSVD) begin
            allops_atomics[entry.request.scope]++;
          end else if (entry.request.op == OP_STORE && entry.request.scope == SCOPE_SYS
                       && entry.request.be != '0 && allops_window_open
                       && entry.accepted > allops_window_start) begin
            allops_window_lines[slice_of_line(entry.request.addr)][entry.request.addr] = 1'b1;
          end else if (entry.request.op == OP_FENCE && entry.request.scope == SCOPE_SYS
                       && entry.request.fence inside {FENCE_ACQ, FENCE_ACQREL}) begin
            allops_sys_acquires++;
          end
          if (entry.request.op == OP_FENCE && entry.request.scope == SCOPE_SYS
              && entry.request.fence inside {FENCE_REL, FENCE_ACQREL}) begin
            allops_releases_open--;
            if (allops_trace) begin
              $display("[%0d] trace: core %0d release accepted %0d answered, err %0d", env.cycle,
                       core, entry.accepted, core_rsp[core].err);
            end
          end
          allops_open[core][core_rsp[core].id].open = 1'b0;
        end
      end
      if (core_req_valid[core] && core_req_ready[core]) begin
        allops_open[core][core_req[core].id].request  = core_req[core];
        allops_open[core][core_req[core].id].accepted = env.cycle;
        allops_open[core][core_req[core].id].open     = 1'b1;
        scope_taken(core, core_req[core]);
        if (core_req[core].op == OP_FENCE && core_req[core].scope == SCOPE_SYS
            && core_req[core].fence inside {FENCE_REL, FENCE_ACQREL}) begin
          journal_window_close();
          allops_releases_open++;
        end
      end
    end

    if (!allops_window_open && allops_releases_open == 0 && !allops_command_busy
        && env.cycle >= allops_quiet_from) begin
      allops_window_open  = 1'b1;
      allops_window_clean = 1'b1;
      allops_window_start = env.cycle;
      allops_window_limit = allops_limit;
    end
  end
end

final begin
  longint total[2];
  longint full [2];
  longint other[2];
  for (int window = 0; window < 2; window++) begin
    total[window] = 0;
    full[window]  = 0;
    other[window] = 0;
    for (int core = 0; core < CORES; core++) begin
      total[window] += stall_cycles[core][window];
      full[window] += stall_full[core][window];
      other[window] += stall_other[core][window];
    end
  end
  for (int core = 0; core < CORES; core++) begin
    $display("scope stall: core %0d, request valid %0d cycles, not taken %0d, %s %0d, %s %0d",
             core, stall_valid[core][0], stall_cycles[core][0], "with a counter full",
             stall_full[core][0], "held by another counter", stall_other[core][0]);
  end
  $display("scope stall: all cores, not taken %0d, with a counter full %0d, %s %0d", total[0],
           full[0], "held by another counter", other[0]);
  for (int core = 0; core < CORES && stall_valid[0][1] != 0; core++) begin
    $display("scope stall in the window: core %0d, request valid %0d cycles, not taken %0d, %s %0d",
             core, stall_valid[core][1], stall_cycles[core][1], "with a counter full",
             stall_full[core][1]);
  end
end

// --------------------------------------------------------------------------
// Error log
// --------------------------------------------------------------------------

// Bit k set needs an error of kind k since the last clear, and an error of
// kind k more than the logging latency after the clear and before the read
// needs bit k. The address names one of the errors that may have arrived
// first after the clear. The clear is taken a cycle after its APB edge, and
// an error logged at that edge still counts. The last beat of a failed read
// is no error of its own, so a read that failed before the clear and ended
// after it leaves the log clear.
task automatic check_error_log(string what, bit clear);
  logic   [APB_DATA_W-1:0] status;
  logic   [APB_DATA_W-1:0] low;
  logic   [APB_DATA_W-1:0] high;
  int                      read_cycle;
  int                      first_after;
  bit                      seen        [ERR_KINDS];
  bit                      due         [ERR_KINDS];
  bit                      named;
  paddr_t                  logged;

  csr_read(CSR_ERR_STATUS, status);
  read_cycle = env.cycle;
  csr_read(CSR_ERR_ADDR_LO, low);
  csr_read(CSR_ERR_ADDR_HI, high);
  logged = {high[7:0], low};
  foreach (seen[kind]) begin
    seen[kind] = 1'b0;
    due[kind]  = 1'b0;
  end
  first_after = NEVER;
  foreach (allops_errors[position]) begin
    kd_tb_port_error_t failure;
    failure = allops_errors[position];
    if (failure.read_end) continue;
    if (failure.cycle >= allops_clear_cycle - int'(ErrorLatency) - 2) begin
      seen[failure.kind] = 1'b1;
    end
    if (failure.cycle > allops_clear_cycle + int'(ErrorLatency)
        && failure.cycle < read_cycle - int'(ErrorLatency) - 2) begin
      due[failure.kind] = 1'b1;
    end
    if (failure.cycle > allops_clear_cycle && failure.cycle < first_after) begin
      first_after = failure.cycle;
    end
  end
  $display("[%0d] %s: ERR_STATUS 0x%01h, ERR_ADDR 0x%010h kind %0d", env.cycle, what, status,
           logged, high[10:8]);
  if (status[APB_DATA_W-1:ERR_KINDS] != '0 || status[ERR_REQUEST]) begin
    env.fail($sformatf("%s: ERR_STATUS 0x%08h, no request error was caused", what, status));
  end
  for (int kind = 0; kind < ERR_KINDS; kind++) begin
    if (status[kind] && !seen[kind]) begin
      env.fail($sformatf(
               "%s: ERR_STATUS bit %0d set with no such error since cycle %0d",
               what,
               kind,
               allops_clear_cycle
               ));
    end
    if (!status[kind] && due[kind]) begin
      env.fail($sformatf("%s: ERR_STATUS bit %0d clear after such an error", what, kind));
    end
  end
  if (status != '0) begin
    named = 1'b0;
    foreach (allops_errors[position]) begin
      kd_tb_port_error_t failure;
      failure = allops_errors[position];
      if (!failure.read_end && failure.cycle >= allops_clear_cycle - int'(ErrorLatency) - 2
          && (first_after == NEVER || failure.cycle <= first_after + int'(ErrorLatency))
          && paddr_t'({failure.line, OFFSET_W'(0)}) == logged
          && int'(high[10:8]) == int'(failure.kind)) begin
        named = 1'b1;
      end
    end
    if (!named) begin
      env.fail(
          $sformatf(
          "%s: ERR_ADDR 0x%010h kind %0d names none of the first errors", what, logged, high[10:8]
          ));
    end
  end
  if (clear && status != '0) begin
    csr_write(CSR_ERR_STATUS, ErrAllBits);
    allops_clear_cycle = env.cycle;
  end
endtask

// --------------------------------------------------------------------------
// Registers and host
// --------------------------------------------------------------------------

// LIMIT takes values up to twice the depth and is bounded by it. The
// watermark stays within the depth, where every build agrees on its value.
task automatic random_threshold(kd_tb_random random, bit watermark);
  int unsigned value;
  int unsigned expected;
  case (random.below(
      6
  ))
    0: value = 0;
    1: value = 1 + random.below(3);
    2: value = 1 + random.below(JOURNAL_DEPTH);
    3: value = JOURNAL_DEPTH;
    4: value = (JOURNAL_DEPTH > 16) ? 4 + random.below(13) : 1;
    default:
    value = watermark ? random.below(JOURNAL_DEPTH) : JOURNAL_DEPTH + random.below(JOURNAL_DEPTH);
  endcase
  if (watermark && random.chance(50)) begin
    value = 0;
  end
  expected = (value > JOURNAL_DEPTH) ? JOURNAL_DEPTH : value;
  threshold_written();
  if (watermark) begin
    allops_watermark = expected;
    csr_write(CSR_JOURNAL_WMK, APB_DATA_W'(value));
    csr_expect("JOURNAL_WATERMARK", CSR_JOURNAL_WMK, APB_DATA_W'(expected));
  end else begin
    allops_limit = expected;
    csr_write(CSR_JOURNAL_LIM, APB_DATA_W'(value));
    csr_expect("JOURNAL_LIMIT", CSR_JOURNAL_LIM, APB_DATA_W'(expected));
  end
endtask

// A command under traffic, then the flush rule for every store answered
// before it
task automatic allops_command(bit invalidate, ref int unsigned counts[2]);
  int    started;
  string verdict;
  string what;
  what                = invalidate ? "invalidate-all" : "flush-all";
  allops_command_busy = 1'b1;
  journal_window_close();
  run_command(what, invalidate ? 32'h2 : 32'h1, started);
  allops_command_busy = 1'b0;
  verdict             = env.model.flush_check(started);
  if (verdict != "") begin
    env.fail($sformatf("%s started at %0d: %s", what, started, verdict));
  end
  counts[invalidate]++;
endtask

task automatic set_thresholds(int unsigned limit, int unsigned watermark);
  threshold_written();
  allops_limit     = limit;
  allops_watermark = watermark;
  csr_write(CSR_JOURNAL_LIM, APB_DATA_W'(limit));
  csr_write(CSR_JOURNAL_WMK, APB_DATA_W'(watermark));
  csr_expect("JOURNAL_LIMIT", CSR_JOURNAL_LIM, APB_DATA_W'(limit));
  csr_expect("JOURNAL_WATERMARK", CSR_JOURNAL_WMK, APB_DATA_W'(watermark));
endtask

// Right after a flush-all the journal is empty, and with the watermark at
// zero no drain runs until a release. Every core then stores its own
// journal lines at system scope, more lines per slice than LIMIT, so the
// journal overflows and the releases that follow walk the tags.
task automatic journal_overflow(kd_tb_random random, int unsigned kernel);
  allops_quiet_from = env.cycle;
  repeat (2) @(negedge clk_i);
  for (int unsigned core = 0; core < CORES; core++) begin
    line_addr_t lines[$];
    kd_tb_op_t  ops  [$];
    journal_lines(core, lines);
    foreach (lines[position]) begin
      ops.push_back(store_op(lines[position], SCOPE_SYS, sparse_mask(random), random.line_data()));
    end
    set_queue(core, ops);
  end
  wait_idle($sformatf("system stores over the journal limit after kernel %0d", kernel));
  for (int unsigned core = 0; core < CORES; core++) begin
    release_from(core);
  end
endtask

function automatic void host_bytes(kd_tb_random random, line_addr_t line,
                                   logic [LINE_BYTES/8-1:0] words);
  byte_mask_t mask;
  mask = '0;
  for (int unsigned word = 0; word < LINE_BYTES / 8; word++) begin
    mask[word*8+:8] = {8{words[word]}};
  end
  mask &= random.store_mask() | byte_mask_t'(random.next64());
  if (mask != '0) begin
    host_write(line, mask, random.line_data());
  end
endfunction

// Epoch advances of the slice with the fewest. Where the slice block
// holds no ADVANCES counter, every system acquire advances every slice.
task automatic epoch_advances(output longint unsigned fewest);
  logic [APB_DATA_W-1:0] low;
  logic [APB_DATA_W-1:0] high;
  logic                  slverr;
  fewest = allops_sys_acquires;
  for (int unsigned slice = 0; slice < SLICES; slice++) begin
    apb_read(slice_counter(slice, CounterAdvances), low, slverr);
    if (slverr) begin
      return;
    end
    csr_read(slice_counter(slice, CounterAdvances + 12'h4), high);
    if (slice == 0 || {high[15:0], low} < fewest) begin
      fewest = {high[15:0], low};
    end
  end
endtask

// --------------------------------------------------------------------------
// Test
// --------------------------------------------------------------------------

function automatic void allops_lines(kd_tb_random random, ref line_addr_t shared[$],
                                     ref line_addr_t buffers[$],
                                     ref logic [LINE_BYTES/8-1:0] words[$]);
  for (int unsigned count = 0; count < AllopsShared; count++) begin
    shared.push_back(AllopsBase + line_addr_t'(random.below(1 << 16)));
  end
  for (int unsigned count = 0; count < AllopsBuffers; count++) begin
    logic [LINE_BYTES/8-1:0] gpu;
    buffers.push_back(AllopsBufferBase + line_addr_t'(count * 11));
    do begin
      gpu = (LINE_BYTES / 8)'(random.next64());
    end while ($countones(
        gpu
    ) < 2 || $countones(
        gpu
    ) > LINE_BYTES / 8 - 2);
    words.push_back(gpu);
  end
endfunction

// Lines of one core spread over every slice
function automatic void journal_lines(int unsigned core, ref line_addr_t lines[$]);
  spread_lines((AllopsJournal + SLICES - 1) / SLICES, 64'hc_0000 + 64'(core) * 64'h100, lines);
endfunction

function automatic void start_allops(kd_tb_random random, line_addr_t shared[$],
                                     line_addr_t buffers[$], logic [LINE_BYTES/8-1:0] words[$],
                                     int unsigned requests, int unsigned stream_base);
  for (int unsigned core = 0; core < CORES; core++) begin
    kd_tb_allops_stream stream;
    stream              = new(random_for(stream_base + core), requests);
    stream.shared_lines = shared;
    stream.buffer_lines = buffers;
    stream.gpu_words    = words;
    private_lines(core, stream.private_lines);
    stream.private_lines = stream.private_lines[0:AllopsPrivate-1];
    journal_lines(core, stream.journal_lines);
    env.streams[core] = stream;
  end
endfunction

// Kernels of random traffic of every kind, with AXI and far-channel
// backpressure and injected read, write and far errors. A control thread
// runs host writes, commands, threshold changes and error log checks
// while the cores run. Between kernels every core releases, a flush-all
// runs, the host rewrites lines that the GPU wrote, and every core
// acquires before the next kernel. The first read, write and far atomic of
// each kernel fail whatever their draw, so that every error minimum holds
// however short the kernel. A short run must lower +wraps, because one
// kernel of 600 requests advances the epoch of the reduced slice only three
// times.
task automatic test_allops(int unsigned requests);
  kd_tb_random                        random;
  line_addr_t                         shared        [$];
  line_addr_t                         buffers       [$];
  logic            [LINE_BYTES/8-1:0] words         [$];
  line_addr_t                         lines         [$];
  int unsigned                        kernels;
  int unsigned                        commands      [2];
  int unsigned                        host_writes;
  int unsigned                        thresholds;
  int unsigned                        rresp_percent;
  int unsigned                        bresp_percent;
  int unsigned                        far_percent;
  int unsigned                        wraps;
  bit                                 kernel_done;
  longint unsigned                    count;
  longint unsigned                    advances;
  int                                 started;
  string                              verdict;

  random        = random_for(60);
  kernels       = plusarg_or("kernels", 3);
  rresp_percent = plusarg_or("rresp", 2);
  bresp_percent = plusarg_or("bresp", 2);
  far_percent   = plusarg_or("far_errors", 4);
  wraps         = plusarg_or("wraps", 2);
  commands      = '{0, 0};
  host_writes   = 0;
  thresholds    = 0;
  allops_lines(random, shared, buffers, words);
  foreach (buffers[position]) begin
    void'(env.model.line_state(buffers[position]));
  end

  env.errors_expected         = 1'b1;
  env.release_errors_expected = 1'b1;
  for (int unsigned kernel = 0; kernel < kernels; kernel++) begin
    env.read_error_percent  = rresp_percent;
    env.write_error_percent = bresp_percent;
    env.far_error_percent   = far_percent;
    env.read_error_due      = 1'b1;
    env.write_error_due     = 1'b1;
    env.far_error_due       = 1'b1;
    start_allops(random, shared, buffers, words, requests, 6000 + kernel * 16);
    kernel_done = 1'b0;
    fork
      begin
        wait_idle($sformatf("kernel %0d", kernel));
        kernel_done = 1'b1;
      end
      while (!kernel_done) begin
        repeat (20 + random.below(300)) @(negedge clk_i);
        if (kernel_done) break;
        case (random.below(
            10
        ))
          0, 1, 2: begin
            int unsigned position;
            position = random.below(buffers.size());
            host_bytes(random, buffers[position], ~words[position]);
            host_writes++;
          end
          3, 4: begin
            random_threshold(random, random.chance(50));
            thresholds++;
          end
          5:       allops_command(random.chance(40), commands);
          6: begin
            foreach (env.far_hold[slice]) begin
              env.far_hold[slice] = random.chance(50);
            end
            repeat (random.below(200)) @(negedge clk_i);
            foreach (env.far_hold[slice]) begin
              env.far_hold[slice] = 1'b0;
            end
          end
          default: check_error_log($sformatf("kernel %0d", kernel), random.chance(70));
        endcase
      end
    join

    // Every GPU byte reaches memory before the host writes it, and no core
    // writes until every core has acquired
    for (int unsigned core = 0; core < CORES; core++) begin
      release_from(core);
    end
    set_thresholds(1 + random.below(3), 0);
    allops_command(1'b0, commands);
    journal_overflow(random, kernel);
    for (int unsigned count = 0; count < AllopsShared / 4; count++) begin
      line_addr_t line;
      line = shared[random.below(shared.size())];
      if (lost_since(line, 0) == '0) begin
        host_bytes(random, line, '1);
        host_writes++;
      end
    end
    for (int unsigned core = 0; core < CORES; core++) begin
      set_queue(core, '{fence_op(FENCE_ACQ, SCOPE_SYS)});
    end
    wait_idle($sformatf("system acquires after kernel %0d", kernel));
  end

  // Final check without errors: releases, a flush, an invalidate and every
  // line read at every scope
  env.read_error_percent  = 0;
  env.write_error_percent = 0;
  env.far_error_percent   = 0;
  env.read_error_due      = 1'b0;
  env.write_error_due     = 1'b0;
  env.far_error_due       = 1'b0;
  repeat (ErrorReach) @(negedge clk_i);
  for (int unsigned core = 0; core < CORES; core++) begin
    release_from(core);
  end
  for (int unsigned core = 0; core < CORES; core++) begin
    release_from(core);
    if (env.releases[$].err) begin
      env.fail($sformatf("core %0d: second release with no write error answered with err", core));
    end
  end
  env.errors_expected         = 1'b0;
  env.release_errors_expected = 1'b0;
  allops_command(1'b0, commands);
  allops_command(1'b1, commands);
  lines = shared;
  foreach (buffers[position]) begin
    lines.push_back(buffers[position]);
  end
  for (int unsigned core = 0; core < CORES; core++) begin
    kd_tb_op_t ops[$];
    ops = '{fence_op(FENCE_ACQ, SCOPE_SYS)};
    foreach (lines[position]) begin
      ops.push_back(load_op(lines[position], LoadScopes[(position+core)%3]));
    end
    set_queue(core, ops);
  end
  wait_idle("final loads");
  check_error_log("end of test", 1'b1);
  repeat (ErrorLatency + 2) @(negedge clk_i);
  check_error_log("after the clear", 1'b0);

  repeat (CounterLatency + 4) @(negedge clk_i);
  counter_read(CSR_REL_COUNT, count);
  expect_count("REL_COUNT", int'(count), env.releases.size());
  epoch_advances(advances);

  $display("allops: %0d host writes, %0d flush-all, %0d invalidate-all, %0d threshold writes",
           host_writes, commands[0], commands[1], thresholds);
  $display("allops: atomics answered %0d workgroup, %0d device, %0d system", allops_atomics[0],
           allops_atomics[1], allops_atomics[2]);
  $display("allops: %0d system releases, %0d system acquires, %0d epoch advances %s",
           env.releases.size(), allops_sys_acquires, advances, "on the slice with the fewest");
  $display("allops: %0d journal overflows certain from the stored lines", allops_overflows);
  $display("allops: %0d port errors, %0d error answers, %0d store errors, %0d malformed",
           allops_errors.size(), allops_err_answers, env.store_errors, allops_malformed);

  require("loads checked", env.loads_checked, CORES * requests * kernels / 4);
  require("stores answered", env.stores_answered, CORES * requests * kernels / 8);
  for (int scope = 0; scope < 3; scope++) begin
    require($sformatf("atomics answered at %s", LoadScopes[scope].name()), allops_atomics[scope],
            1);
  end
  require("system releases", env.releases.size(), 4 * CORES);
  require("epoch wraps", advances / (1 << EPOCH_W), wraps);
  require("journal overflows", allops_overflows, kernels);
  require("host writes", host_writes, 2);
  require("flush-all commands", commands[0], kernels + 1);
  require("invalidate-all commands", commands[1], 1);
  require("threshold writes", thresholds, 1);
  require("read errors", env.load_errors + env.store_errors + env.atomic_errors, 1);
  require("write errors", env.write_errors.size(), 1);
  require("far errors", env.far_errors, 1);
  require("malformed requests", allops_malformed, 1);
endtask

// --------------------------------------------------------------------------
// Release error rule
// --------------------------------------------------------------------------

// One release of core, with or without err as expected
task automatic release_expect(int unsigned core, bit err, string what);
  release_from(core);
  directed_checks++;
  if (env.releases[$].err != err) begin
    env.fail($sformatf(
             "core %0d release %s: err %0d, expected %0d", core, what, env.releases[$].err, err));
  end
endtask

// A write of one line fails at a slice. The line was written by one core
// (through its release, a flush-all or an eviction), and every core's next
// system release is answered with err, whatever bytes it wrote, while the
// release after that is clean. The error log names the line.
task automatic test_release_error_rule();
  kd_tb_random random;
  line_addr_t  line;
  int unsigned owner;
  int unsigned number;
  int          started;

  random = random_for(61);
  number = 0;
  for (int unsigned slice = 0; slice < SLICES; slice++) begin
    for (int unsigned source = 0; source < 3; source++) begin
      owner = (slice + source) % CORES;
      line  = line_in_set(slice, (number * 5 + 1) % L2_SETS, 64'hd_0000 + 64'(number));
      number++;
      store_line(owner, line, (source == 0) ? SCOPE_SYS : SCOPE_DEV, sparse_mask(random),
                 random.line_data());
      env.write_error_lines[line] = 1'b1;
      env.release_errors_expected = 1'b1;
      case (source)
        0:       release_expect(owner, 1'b1, "over its own failed write");
        1:       run_command("flush-all", 32'h1, started);
        default: evict_line(owner, line, 40 + number);
      endcase
      settle();
      repeat (int'(NormalLatency) + 40) @(negedge clk_i);
      env.write_error_lines.delete();
      expect_count($sformatf("failed writes of line 0x%09h", line), lost_since(line, 0) != '0, 1);

      // Error log, then every core that has not yet been told
      repeat (ErrorLatency) @(negedge clk_i);
      csr_expect("ERR_STATUS", CSR_ERR_STATUS, ErrBrespBit);
      csr_expect("ERR_ADDR_LO", CSR_ERR_ADDR_LO, APB_DATA_W'(64'(line) << OFFSET_W));
      csr_expect("ERR_ADDR_HI", CSR_ERR_ADDR_HI, APB_DATA_W'({
                 3'(ERR_BRESP), 8'(64'(line) >> (32 - OFFSET_W))}));
      csr_write(CSR_ERR_STATUS, ErrBrespBit);
      allops_clear_cycle = env.cycle;
      for (int unsigned core = 0; core < CORES; core++) begin
        if (source != 0 || core != owner) begin
          release_expect(core, 1'b1, $sformatf("after a failed write of core %0d", owner));
        end
      end
      env.release_errors_expected = 1'b0;
      for (int unsigned core = 0; core < CORES; core++) begin
        release_expect(core, 1'b0, "after the one that was told");
      end
      csr_expect("ERR_STATUS after the releases", CSR_ERR_STATUS, '0);
    end
  end
  require("release error checks", longint'(directed_checks), SLICES * 3 * (2 * CORES + 1));
endtask

// --------------------------------------------------------------------------
// Error log latency
// --------------------------------------------------------------------------

// One read, write and far error each, with ERR_STATUS polled over APB from
// the request on. The bit must be set within 8 cycles of the port transfer
// that reports the error, here the first failing R beat, the B response or
// the far response. A poll takes 3 cycles, and the bit is seen an edge after
// it is set.
task automatic test_error_log_latency();
  kd_tb_random                  random;
  line_addr_t                   line;
  kd_tb_op_t                    ops         [$];
  logic        [APB_DATA_W-1:0] status;
  int                           first_event;
  int                           reported;
  int                           seen;

  random = random_for(62);
  for (int unsigned kind = 0; kind < 3; kind++) begin
    line = fresh_line(3000 + kind);
    csr_write(CSR_ERR_STATUS, ErrAllBits);
    allops_clear_cycle = env.cycle;
    first_event        = allops_errors.size();
    case (kind)
      0: begin
        env.errors_expected    = 1'b1;
        env.read_error_percent = 100;
        ops                    = '{load_op(line, SCOPE_DEV)};
      end
      1: begin
        env.release_errors_expected = 1'b1;
        env.write_error_lines[line] = 1'b1;
        ops = '{
            store_op(line, SCOPE_SYS, sparse_mask(random), random.line_data()),
            fence_op(FENCE_REL, SCOPE_SYS)
        };
      end
      default: begin
        env.far_error_percent = 100;
        ops = '{atomic_op(line, SCOPE_SYS, AMO_ADD, AMO_SIZE_64, 0, random.next64())};
      end
    endcase
    set_queue(0, ops);
    seen = NEVER;
    for (int unsigned poll = 0; poll < 1000 && seen == NEVER; poll++) begin
      csr_read(CSR_ERR_STATUS, status);
      if (status[kind]) begin
        seen = env.cycle - 1;
      end
    end
    settle();
    env.errors_expected         = 1'b0;
    env.read_error_percent      = 0;
    env.release_errors_expected = 1'b0;
    env.far_error_percent       = 0;
    env.write_error_lines.delete();

    reported = NEVER;
    for (int position = first_event; position < allops_errors.size(); position++) begin
      if (int'(allops_errors[position].kind) == int'(kind) && allops_errors[position].line == line
          && allops_errors[position].cycle < reported) begin
        reported = allops_errors[position].cycle;
      end
    end
    $display("[%0d] %s error of line 0x%09h at %0d, ERR_STATUS bit seen at %0d", env.cycle,
             kd_err_e'(kind), line, reported, seen);
    expect_count($sformatf("%s errors reported", kd_err_e'(kind)), reported != NEVER, 1);
    if (seen == NEVER || seen > reported + int'(ErrorLatency) + 4) begin
      env.fail($sformatf(
               "%s error at %0d, ERR_STATUS bit %0d not set by %0d",
               kd_err_e'(kind),
               reported,
               kind,
               reported + int'(ErrorLatency) + 4
               ));
    end
  end
endtask

// A load whose read fails on the first beat while the second beat is held
// back for HeldBeatCycles. The RRESP bit and the address must be logged
// within 8 cycles of the first beat, long before the fill.
localparam int unsigned HeldBeatCycles = 100;

task automatic test_error_log_held_beat();
  line_addr_t                  line;
  logic       [APB_DATA_W-1:0] status;
  logic       [APB_DATA_W-1:0] low;
  logic       [APB_DATA_W-1:0] high;
  int                          first_event;
  int                          reported;
  int                          seen;
  int                          released;

  line = fresh_line(3100);
  csr_write(CSR_ERR_STATUS, ErrAllBits);
  allops_clear_cycle          = env.cycle;
  first_event                 = allops_errors.size();
  env.errors_expected         = 1'b1;
  env.read_error_percent      = 100;
  env.hold_second_beats[line] = 1'b1;
  set_queue(0, '{load_op(line, SCOPE_DEV)});

  // Wait for the first beat
  reported = NEVER;
  for (int unsigned cycle = 0; cycle < 2000 && reported == NEVER; cycle++) begin
    @(negedge clk_i);
    for (int position = first_event; position < allops_errors.size(); position++) begin
      if (allops_errors[position].kind == ERR_RRESP && allops_errors[position].line == line) begin
        reported = allops_errors[position].cycle;
      end
    end
  end
  expect_count("failing first beats", reported != NEVER, 1);

  // Poll while the second beat is held
  seen = NEVER;
  while (env.cycle < reported + int'(HeldBeatCycles) && seen == NEVER) begin
    csr_read(CSR_ERR_STATUS, status);
    if (status[ERR_RRESP]) begin
      seen = env.cycle - 1;
    end
  end
  csr_read(CSR_ERR_ADDR_LO, low);
  csr_read(CSR_ERR_ADDR_HI, high);
  released = env.cycle;
  env.hold_second_beats.delete();
  settle();
  env.errors_expected    = 1'b0;
  env.read_error_percent = 0;

  $display("[%0d] line 0x%09h first beat failed at %0d, ERR_STATUS bit seen at %0d, held to %0d",
           env.cycle, line, reported, seen, released);
  if (seen == NEVER || seen > reported + int'(ErrorLatency) + 4) begin
    env.fail($sformatf(
             "RRESP error at %0d, ERR_STATUS bit %0d not set by %0d",
             reported,
             ERR_RRESP,
             reported + int'(ErrorLatency) + 4
             ));
  end else if ({high[7:0], low} != paddr_t'({line, OFFSET_W'(0)}) || high[10:8] != 3'(ERR_RRESP))
  begin
    env.fail($sformatf(
             "ERR_ADDR 0x%010h kind %0d, expected line 0x%09h kind %0d",
             {
               high[7:0], low
             },
             high[10:8],
             line,
             ERR_RRESP
             ));
  end
  check_error_log("after the held beat", 1'b1);
endtask

// First port error of a kind and line since first_event
task automatic wait_port_error(int first_event, kd_err_e kind, line_addr_t line, bit read_end,
                               output int cycle);
  cycle = NEVER;
  for (int unsigned wait_cycle = 0; wait_cycle < 4000 && cycle == NEVER; wait_cycle++) begin
    @(negedge clk_i);
    for (int position = first_event; position < allops_errors.size(); position++) begin
      if (allops_errors[position].kind == kind && allops_errors[position].line == line
          && allops_errors[position].read_end == read_end) begin
        cycle = allops_errors[position].cycle;
      end
    end
  end
endtask

// A load's read fails on its first beat, and the log is read and cleared
// while the second beat is held back. A far atomic then fails well after
// that beat, which is no error of its own, so the far error is the first
// one after the clear and must be the one logged.
task automatic test_error_log_beat_after_clear();
  kd_tb_random random;
  line_addr_t  line;
  line_addr_t  atomic_line;
  int          first_event;
  int          failed;
  int          cleared;
  int          ended;
  int          far_failed;

  random      = random_for(65);
  line        = fresh_line(3200);
  atomic_line = fresh_line(3201);
  csr_write(CSR_ERR_STATUS, ErrAllBits);
  allops_clear_cycle          = env.cycle;
  first_event                 = allops_errors.size();

  // First beat fails, second held
  env.errors_expected         = 1'b1;
  env.read_error_percent      = 100;
  env.hold_second_beats[line] = 1'b1;
  set_queue(0, '{load_op(line, SCOPE_DEV)});
  wait_port_error(first_event, ERR_RRESP, line, 1'b0, failed);
  env.read_error_percent = 0;
  expect_count("failing first beats", failed != NEVER, 1);

  // Log read and cleared under the held beat
  repeat (ErrorLatency + 2) @(negedge clk_i);
  check_error_log("first beat failed", 1'b1);
  cleared = allops_clear_cycle;

  // Second beat after the clear
  env.hold_second_beats.delete();
  wait_port_error(first_event, ERR_RRESP, line, 1'b1, ended);
  settle();
  env.errors_expected = 1'b0;
  repeat (4 * ErrorLatency) @(negedge clk_i);

  // Far atomic fails
  env.far_error_percent = 100;
  set_queue(0, '{atomic_op(atomic_line, SCOPE_SYS, AMO_ADD, AMO_SIZE_64, 0, random.next64())});
  wait_port_error(first_event, ERR_FAR, atomic_line, 1'b0, far_failed);
  settle();
  env.far_error_percent = 0;
  repeat (ErrorLatency + 2) @(negedge clk_i);

  $display("[%0d] first beat at %0d, clear at %0d, last beat at %0d, far error at %0d", env.cycle,
           failed, cleared, ended, far_failed);
  expect_count("last beats after the clear", ended != NEVER && ended > cleared, 1);
  expect_count("far errors after the last beat",
               far_failed != NEVER && far_failed > ended + int'(ErrorLatency), 1);
  csr_expect("ERR_ADDR_LO", CSR_ERR_ADDR_LO, APB_DATA_W'(64'(atomic_line) << OFFSET_W));
  csr_expect("ERR_ADDR_HI", CSR_ERR_ADDR_HI, APB_DATA_W'({
             3'(ERR_FAR), 8'(64'(atomic_line) >> (32 - OFFSET_W))}));
  check_error_log("far atomic failed", 1'b1);
endtask

// --------------------------------------------------------------------------
// Failed store behind a system atomic
// --------------------------------------------------------------------------

// Core 1 writes a line, then core 0 sends a system atomic and a store to it.
// The store waits for the far response and for a new read, which fails, so
// it is answered with err and leaves the line as it was. The atomic's answer
// is the check at which the model prunes the line's history, while the
// store is still open. A device load of core 0 must then see the line
// without its store.
task automatic test_failed_store_floor(int unsigned rounds);
  kd_tb_random        random;
  kd_tb_record_stream record;
  kd_tb_trace_stream  trace;
  kd_tb_op_t          ops           [$];
  kd_tb_op_t          atomic;
  line_addr_t         line;
  line_data_t         current;
  line_data_t         seen;
  byte_mask_t         mask;
  line_data_t         data;
  int unsigned        slice;
  int unsigned        loads;
  longint             far_before;
  longint             errors_before;

  if (CORES < 2) begin
    env.fail("failed_store_floor needs two cores");
  end
  random = random_for(63);
  for (int unsigned round = 0; round < rounds; round++) begin
    line    = fresh_line(3100 + round);
    slice   = slice_of_line(line);
    current = kd_ref_memory::pattern(line);

    // History of core 1, one check short of a prune
    ops.delete();
    for (int unsigned count = 0; count <= PRUNE_LENGTH; count++) begin
      mask = random.store_mask() | byte_mask_t'(1);
      data = random.line_data();
      ops.push_back(store_op(line, SCOPE_DEV, mask, data));
      current = merged(current, mask, data);
    end
    run_record(1, ops, record);
    loads = 0;
    while (env.model.line_state(
        line
    ).checks != PRUNE_LENGTH - 1 && loads < 2 * PRUNE_LENGTH) begin
      load_line(1, line, SCOPE_DEV, seen);
      loads++;
    end
    expect_count($sformatf("checks of line 0x%09h before the atomic", line),
                 int'(env.model.line_state(line).checks), int'(PRUNE_LENGTH - 1));

    // Atomic held at the far end while the store reaches the slice
    atomic = atomic_op(
        line,
        SCOPE_SYS,
        kd_amo_e'(random.below(
            10
        )),
        kd_amo_size_e'(random.below(
            2
        )),
        random.below(
            8
        ),
        random.next64(),
        random.next64()
    );
    mask = random.store_mask() | byte_mask_t'(1);
    data = random.line_data();
    trace = new();
    trace.add(atomic);
    trace.add(store_op(line, SCOPE_DEV, mask, data));
    far_before          = env.far_requests;
    errors_before       = env.store_errors;
    env.far_hold[slice] = 1'b1;
    env.streams[0]      = trace;
    do begin
      @(negedge clk_i);
    end while (env.far_requests == far_before);
    repeat (200) @(negedge clk_i);

    // Only the store's read is left, so every beat of it fails
    env.errors_expected    = 1'b1;
    env.read_error_percent = 100;
    env.far_hold[slice]    = 1'b0;
    settle();
    env.read_error_percent = 0;
    env.errors_expected    = 1'b0;
    expect_count($sformatf("error answers to the store to 0x%09h", line),
                 int'(env.store_errors - errors_before), 1);
    expect_count($sformatf("checks of line 0x%09h since the prune at the atomic", line),
                 int'(env.model.line_state(line).checks), 0);
    expect_word({op_name(atomic), ", old value"}, trace.old_of(0), amo_extract(
                current, atomic.be, atomic.size));
    current = with_word(current, atomic, result_for(atomic, trace.old_of(0)));

    load_line(0, line, SCOPE_DEV, seen);
    expect_line("device load of core 0 after its store failed", line, seen, current);
    read_back(1, line, current, $sformatf("failed store round %0d", round));
  end
  require("directed checks", longint'(directed_checks), longint'(8 * rounds));
endtask

// --------------------------------------------------------------------------
// Dispatch
// --------------------------------------------------------------------------

task automatic run_allops_test(string name, int unsigned requests, output bit found);
  found = 1'b1;
  case (name)
    "allops":                     test_allops(requests);
    "release_error_rule":         test_release_error_rule();
    "error_log_latency":          test_error_log_latency();
    "error_log_held_beat":        test_error_log_held_beat();
    "error_log_beat_after_clear": test_error_log_beat_after_clear();
    "failed_store_floor":         test_failed_store_floor(4);
    default:                      found = 1'b0;
  endcase
endtask

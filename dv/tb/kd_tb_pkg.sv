// ============================================================================
// kd_tb_pkg.sv
// Top-level testbench environment, streams and helpers
// ============================================================================

package kd_tb_pkg;

  import kd_pkg::*;
  import kd_ref_pkg::*;

  localparam int unsigned IDS = 1 << REQ_ID_W;
  localparam int unsigned READY_LIMIT = L2_SETS + 64;
  localparam int unsigned SET_BITS = $clog2(L2_SETS);
  localparam int unsigned HANG_CYCLES = 20000;

  // --------------------------------------------------------------------------
  // Address map
  // --------------------------------------------------------------------------

  // Slice, set and tag per the address map, written independently of kd_pkg
  function automatic int unsigned fold(line_addr_t line);
    int unsigned folded;
    folded = 0;
    if (SLICE_BITS > 0) begin
      for (int unsigned lsb = 0; lsb < LINE_ADDR_W; lsb += SLICE_BITS) begin
        folded ^= int'((line >> lsb) & line_addr_t'((1 << SLICE_BITS) - 1));
      end
    end
    return folded;
  endfunction

  function automatic int unsigned slice_of_line(line_addr_t line);
    return fold(line);
  endfunction

  // Tag bits XORed into the set index, SET_BITS at a time
  function automatic int unsigned tag_fold(longint unsigned tag);
    int unsigned folded;
    folded = 0;
    while (tag != 0) begin
      folded ^= int'(tag & longint'(L2_SETS - 1));
      tag = tag >> SET_BITS;
    end
    return folded;
  endfunction

  function automatic int unsigned set_of_line(line_addr_t line);
    longint unsigned tag;
    tag = longint'(line >> (SLICE_BITS + SET_BITS));
    return int'((line >> SLICE_BITS) & line_addr_t'(L2_SETS - 1)) ^ tag_fold(tag);
  endfunction

  function automatic line_addr_t line_in_set(int unsigned slice, int unsigned set,
                                             longint unsigned tag);
    line_addr_t upper;
    tag = tag & ((64'd1 << (LINE_ADDR_W - SLICE_BITS - SET_BITS)) - 1);
    upper = (line_addr_t'(tag) << (SLICE_BITS + SET_BITS)) |
        (line_addr_t'(set ^ tag_fold(tag)) << SLICE_BITS);
    return upper | line_addr_t'(slice ^ fold(upper));
  endfunction

  // --------------------------------------------------------------------------
  // Named seeds and random numbers
  // --------------------------------------------------------------------------

  function automatic int unsigned seed_of(string name);
    int unsigned hash;
    hash = 32'h811c_9dc5;
    for (int position = 0; position < name.len(); position++) begin
      hash = (hash ^ int'(name[position])) * 32'h0100_0193;
    end
    return hash;
  endfunction

  // SplitMix64, one generator per stream so stimulus does not depend on
  // the order in which the design's processes run
  class kd_tb_random;

    logic [63:0] state;

    function new(int unsigned seed, int unsigned stream);
      state = {32'(seed), 32'(stream)} ^ 64'h2545_f491_4f6c_dd1d;
    endfunction

    function logic [63:0] next64();
      logic [63:0] mix;
      state = state + 64'h9e37_79b9_7f4a_7c15;
      mix   = state;
      mix   = (mix ^ (mix >> 30)) * 64'hbf58_476d_1ce4_e5b9;
      mix   = (mix ^ (mix >> 27)) * 64'h94d0_49bb_1331_11eb;
      return mix ^ (mix >> 31);
    endfunction

    function int unsigned below(int unsigned limit);
      return (limit == 0) ? 0 : int'(next64() % 64'(limit));
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction

    function line_data_t line_data();
      line_data_t data;
      for (int unsigned word = 0; word < LINE_BYTES / 8; word++) begin
        data[word*64+:64] = next64();
      end
      return data;
    endfunction

    // Mostly sparse or half-line masks, sometimes the whole line or nothing
    function byte_mask_t store_mask();
      byte_mask_t  mask;
      int unsigned first;
      int unsigned length;
      case (below(
          8
      ))
        0:       mask = '1;
        1:       mask = '0;
        2:       mask = {{(LINE_BYTES / 2) {1'b0}}, {(LINE_BYTES / 2) {1'b1}}};
        3:       mask = {{(LINE_BYTES / 2) {1'b1}}, {(LINE_BYTES / 2) {1'b0}}};
        4, 5: begin
          first  = below(LINE_BYTES);
          length = 1 + below(LINE_BYTES - first);
          mask   = '0;
          for (int unsigned index = first; index < first + length; index++) begin
            mask[index] = 1'b1;
          end
        end
        default: mask = next64() & next64();
      endcase
      return mask;
    endfunction

  endclass

  // --------------------------------------------------------------------------
  // Operations
  // --------------------------------------------------------------------------

  typedef struct packed {
    kd_op_e       op;
    kd_scope_e    scope;
    kd_fence_e    fence;
    line_addr_t   addr;
    byte_mask_t   be;
    line_data_t   data;
    kd_amo_e      amo;
    kd_amo_size_e size;
    amo_data_t    compare;
  } kd_tb_op_t;

  function automatic kd_tb_op_t load_op(line_addr_t addr, kd_scope_e scope);
    kd_tb_op_t op;
    op       = '0;
    op.op    = OP_LOAD;
    op.scope = scope;
    op.addr  = addr;
    return op;
  endfunction

  function automatic kd_tb_op_t store_op(line_addr_t addr, kd_scope_e scope, byte_mask_t be,
                                         line_data_t data);
    kd_tb_op_t op;
    op       = '0;
    op.op    = OP_STORE;
    op.scope = scope;
    op.addr  = addr;
    op.be    = be;
    op.data  = data;
    return op;
  endfunction

  function automatic kd_tb_op_t fence_op(kd_fence_e fence, kd_scope_e scope);
    kd_tb_op_t op;
    op       = '0;
    op.op    = OP_FENCE;
    op.scope = scope;
    op.fence = fence;
    return op;
  endfunction

  // The word is counted in units of the size, so word 3 of a 32-bit atomic
  // is bytes 12 to 15
  function automatic kd_tb_op_t atomic_op(line_addr_t addr, kd_scope_e scope, kd_amo_e amo,
                                          kd_amo_size_e size, int unsigned word, amo_data_t operand,
                                          amo_data_t compare = '0);
    kd_tb_op_t   op;
    int unsigned bytes;
    bytes      = (size == AMO_SIZE_64) ? 8 : 4;
    op         = '0;
    op.op      = OP_ATOMIC;
    op.scope   = scope;
    op.addr    = addr;
    op.amo     = amo;
    op.size    = size;
    op.be      = byte_mask_t'((1 << bytes) - 1) << (word * bytes);
    op.data    = amo_place(operand, op.be, size);
    op.compare = compare & amo_size_mask(size);
    return op;
  endfunction

  function automatic bit atomic_malformed(kd_tb_op_t op);
    return op.op == OP_ATOMIC &&
        (op.scope == SCOPE_RSVD || !amo_op_ok(op.amo) || !amo_be_ok(op.be, op.size));
  endfunction

  // Scope 3 and fence kind 0 are answered with err at once
  function automatic bit request_malformed(kd_tb_op_t op);
    return op.scope == SCOPE_RSVD || (op.op == OP_FENCE && op.fence == FENCE_RSVD);
  endfunction

  function automatic string op_name(kd_tb_op_t op);
    string scope;
    case (op.scope)
      SCOPE_WG:  scope = "workgroup";
      SCOPE_DEV: scope = "device";
      SCOPE_SYS: scope = "system";
      default:   scope = "reserved";
    endcase
    case (op.op)
      OP_LOAD:  return $sformatf("%s load of line 0x%09h", scope, op.addr);
      OP_STORE: return $sformatf("%s store of line 0x%09h be 0x%016h", scope, op.addr, op.be);
      OP_FENCE: return $sformatf("%s fence %s", scope, op.fence.name());
      default: begin
        return $sformatf(
            "%s atomic %0d size %0d of line 0x%09h be 0x%016h",
            scope,
            op.amo,
            op.size,
            op.addr,
            op.be
        );
      end
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Streams
  // --------------------------------------------------------------------------

  // Plain list of operations
  class kd_tb_stream;

    kd_tb_op_t queue[$];

    virtual function bit next(output kd_tb_op_t op);
      if (queue.size() == 0) begin
        return 1'b0;
      end
      op = queue.pop_front();
      return 1'b1;
    endfunction

    virtual function bit done();
      return queue.size() == 0;
    endfunction

    virtual function void observe(kd_tb_op_t op, line_data_t data);
    endfunction

  endclass

  // Random loads, stores and fences on shared and private lines
  class kd_tb_mix_stream extends kd_tb_stream;

    kd_tb_random random;
    line_addr_t shared_lines[$];
    line_addr_t private_lines[$];
    line_addr_t input_lines[$];
    int unsigned remaining;
    int unsigned store_percent;
    int unsigned device_percent;
    int unsigned fence_percent;
    int unsigned shared_percent;
    int unsigned atomic_percent;
    amo_data_t last_old[line_addr_t];

    function new(kd_tb_random random, int unsigned count);
      this.random         = random;
      this.remaining      = count;
      this.store_percent  = 40;
      this.device_percent = 40;
      this.fence_percent  = 3;
      this.shared_percent = 60;
      this.atomic_percent = 0;
    endfunction

    // Every operation and size at every scope. A CAS compares with the last
    // old value seen on the line half of the time, so some succeed.
    function kd_tb_op_t random_atomic(line_addr_t addr);
      kd_scope_e    scope;
      kd_amo_size_e size;
      kd_amo_e      amo;
      amo_data_t    compare;
      amo_data_t    junk;
      int unsigned  word;
      kd_tb_op_t    op;
      case (random.below(
          3
      ))
        0:       scope = SCOPE_WG;
        1:       scope = SCOPE_DEV;
        default: scope = SCOPE_SYS;
      endcase
      size    = random.chance(50) ? AMO_SIZE_64 : AMO_SIZE_32;
      amo     = kd_amo_e'(random.below(10));
      compare = random.next64();
      if (amo == AMO_CAS && last_old.exists(addr) && random.chance(50)) begin
        compare = last_old[addr];
      end
      word = (size == AMO_SIZE_64) ? random.below(2) : random.below(4);
      op   = atomic_op(addr, scope, amo, size, word, random.next64(), compare);

      // The block ignores the bytes outside the word and the upper half of
      // a 32-bit compare value, so they carry junk
      junk = random.next64();
      op.data |= random.line_data() & ~amo_lanes(op.be);
      if (size == AMO_SIZE_32) begin
        op.compare[63:32] = junk[63:32];
      end
      return op;
    endfunction

    virtual function void observe(kd_tb_op_t op, line_data_t data);
      if (op.op == OP_ATOMIC) begin
        last_old[op.addr] = amo_extract(data, op.be, op.size);
      end
    endfunction

    virtual function bit next(output kd_tb_op_t op);
      line_addr_t addr;
      kd_scope_e  scope;
      if (queue.size() != 0) begin
        return super.next(op);
      end
      if (remaining == 0) begin
        return 1'b0;
      end
      remaining--;

      if (random.chance(fence_percent)) begin
        case (random.below(
            5
        ))
          0:       op = fence_op(FENCE_REL, SCOPE_DEV);
          1:       op = fence_op(FENCE_ACQ, SCOPE_DEV);
          2:       op = fence_op(FENCE_ACQREL, SCOPE_DEV);
          3:       op = fence_op(FENCE_REL, SCOPE_WG);
          default: op = fence_op(FENCE_ACQ, SCOPE_WG);
        endcase
        return 1'b1;
      end

      // Lines written by the host are only read
      if (input_lines.size() != 0 && random.chance(10)) begin
        op = load_op(
            input_lines[random.below(
                input_lines.size()
            )],
            random.chance(
                device_percent) ? SCOPE_DEV : SCOPE_WG
        );
        return 1'b1;
      end

      if (private_lines.size() == 0 || random.chance(shared_percent)) begin
        addr = shared_lines[random.below(shared_lines.size())];
      end else begin
        addr = private_lines[random.below(private_lines.size())];
      end
      scope = random.chance(device_percent) ? SCOPE_DEV : SCOPE_WG;
      if (random.chance(atomic_percent)) begin
        op = random_atomic(addr);
      end else if (random.chance(store_percent)) begin
        op = store_op(addr, scope, random.store_mask(), random.line_data());
      end else begin
        op = load_op(addr, scope);
      end
      return 1'b1;
    endfunction

    virtual function bit done();
      return remaining == 0 && queue.size() == 0;
    endfunction

  endclass

  // Heavy conflict on a few lines. Each core also owns a lane of bytes in
  // every line, so its own loads of that lane have one legal value.
  class kd_tb_conflict_stream extends kd_tb_mix_stream;

    int unsigned core;
    int unsigned lane_bytes;

    function new(kd_tb_random random, int unsigned count, int unsigned core);
      super.new(random, count);
      this.core           = core;
      this.lane_bytes     = LINE_BYTES / CORES;
      this.store_percent  = 50;
      this.device_percent = 50;
      this.fence_percent  = 2;
      this.shared_percent = 100;
    endfunction

    virtual function bit next(output kd_tb_op_t op);
      byte_mask_t lane;
      if (!super.next(op)) begin
        return 1'b0;
      end
      if (op.op == OP_STORE && random.chance(50)) begin
        lane = '0;
        for (int unsigned index = 0; index < lane_bytes; index++) begin
          lane[core*lane_bytes+index] = random.chance(70);
        end
        op.be = lane;
      end
      return 1'b1;
    endfunction

  endclass

  // Uniform random loads over a pool of lines, until stopped
  class kd_tb_pool_stream extends kd_tb_stream;

    kd_tb_random random;
    line_addr_t  base;
    int unsigned lines;
    kd_scope_e   scope;
    bit          stop;

    function new(kd_tb_random random, line_addr_t base, int unsigned lines, kd_scope_e scope);
      this.random = random;
      this.base   = base;
      this.lines  = lines;
      this.scope  = scope;
      this.stop   = 1'b0;
    endfunction

    virtual function bit next(output kd_tb_op_t op);
      if (queue.size() != 0) begin
        return super.next(op);
      end
      if (stop) begin
        return 1'b0;
      end
      op = load_op(base + line_addr_t'(random.below(lines)), scope);
      return 1'b1;
    endfunction

    virtual function bit done();
      return stop && queue.size() == 0;
    endfunction

  endclass

  // Sequential loads of lines never touched before, until stopped
  class kd_tb_sweep_stream extends kd_tb_stream;

    line_addr_t addr;
    kd_scope_e  scope;
    bit         stop;

    function new(line_addr_t base, kd_scope_e scope);
      this.addr  = base;
      this.scope = scope;
      this.stop  = 1'b0;
    endfunction

    virtual function bit next(output kd_tb_op_t op);
      if (stop) begin
        return 1'b0;
      end
      op   = load_op(addr, scope);
      addr = addr + 1'b1;
      return 1'b1;
    endfunction

    virtual function bit done();
      return stop;
    endfunction

  endclass

  // Polls the flag, and on every new value acquires and reads the data. The
  // flag counts rounds up from its memory contents.
  class kd_tb_consumer_stream extends kd_tb_stream;

    line_addr_t  data_lines[$];
    line_addr_t  flag;
    int unsigned lane;
    int unsigned rounds;
    int unsigned seen;
    int unsigned handovers;
    bit          polling;

    function new(line_addr_t flag, int unsigned lane, int unsigned rounds);
      this.flag      = flag;
      this.lane      = lane;
      this.rounds    = rounds;
      this.seen      = 0;
      this.handovers = 0;
      this.polling   = 1'b0;
    endfunction

    virtual function bit next(output kd_tb_op_t op);
      if (queue.size() != 0) begin
        return super.next(op);
      end
      if (polling || seen >= rounds) begin
        return 1'b0;
      end
      polling = 1'b1;
      op      = load_op(flag, SCOPE_DEV);
      return 1'b1;
    endfunction

    virtual function void observe(kd_tb_op_t op, line_data_t data);
      int unsigned value;
      if (op.op != OP_LOAD || op.addr != flag || op.scope != SCOPE_DEV || !polling) begin
        return;
      end
      polling = 1'b0;
      value   = int'(8'(data[lane*8+:8] - byte_at(kd_ref_memory::pattern(flag), lane)));
      if (value > seen) begin
        seen = value;
        handovers++;
        queue.push_back(fence_op(FENCE_ACQ, SCOPE_DEV));
        foreach (data_lines[position]) begin
          queue.push_back(load_op(data_lines[position], SCOPE_WG));
          queue.push_back(load_op(data_lines[position], SCOPE_DEV));
        end
      end
    endfunction

    virtual function bit done();
      return seen >= rounds && queue.size() == 0 && !polling;
    endfunction

  endclass

  // Message passing: data stores, a device release, then a flag store
  class kd_tb_producer_stream extends kd_tb_stream;

    kd_tb_random random;
    line_addr_t data_lines[$];
    line_addr_t flag;
    int unsigned lane;
    int unsigned rounds;
    int unsigned round;
    kd_tb_consumer_stream consumer;

    function new(kd_tb_random random, line_addr_t flag, int unsigned lane, int unsigned rounds);
      this.random = random;
      this.flag   = flag;
      this.lane   = lane;
      this.rounds = rounds;
      this.round  = 0;
    endfunction

    virtual function bit next(output kd_tb_op_t op);
      byte_mask_t be;
      line_data_t data;
      // The next round starts once the consumer has seen this one
      if (queue.size() == 0 && round < rounds && consumer.seen >= round) begin
        round++;
        foreach (data_lines[position]) begin
          queue.push_back(store_op(
                          data_lines[position],
                          random.chance(
                              50
                          ) ? SCOPE_DEV : SCOPE_WG,
                          random.store_mask() | byte_mask_t'(1),
                          random.line_data()
                          ));
        end
        queue.push_back(fence_op(FENCE_REL, SCOPE_DEV));
        be              = '0;
        be[lane]        = 1'b1;
        data            = '0;
        data[lane*8+:8] = byte_at(kd_ref_memory::pattern(flag), lane) + 8'(round);
        queue.push_back(store_op(flag, SCOPE_DEV, be, data));
      end
      return super.next(op);
    endfunction

    virtual function bit done();
      return round == rounds && queue.size() == 0;
    endfunction

  endclass

  // --------------------------------------------------------------------------
  // Memory write log
  // --------------------------------------------------------------------------

  // Bytes written on AXI per line, counted at the W beat
  class kd_tb_byte_log;

    int unsigned count[LINE_BYTES];
    line_data_t  data;

    function new();
      foreach (count[index]) begin
        count[index] = 0;
      end
      data = '0;
    endfunction

    function void add(line_data_t beat_data, byte_mask_t strb);
      for (int unsigned index = 0; index < LINE_BYTES; index++) begin
        if (strb[index]) begin
          count[index]++;
          data[index*8+:8] = beat_data[index*8+:8];
        end
      end
    endfunction

  endclass

  // One failed B response
  typedef struct {
    int          cycle;
    int unsigned slice;
    line_addr_t  line;
    byte_mask_t  strb;
  } kd_tb_write_error_t;

  // One system release seen at a core port
  typedef struct {
    int unsigned core;
    int          accepted;
    int          answered;
    bit          err;
  } kd_tb_release_t;

  // --------------------------------------------------------------------------
  // Far atomics
  // --------------------------------------------------------------------------

  // One far atomic as the far end performed it, kept until a core response
  // claims its old value
  class kd_tb_far_record;
    int unsigned  port;
    paddr_t       addr;
    kd_amo_e      amo;
    kd_amo_size_e size;
    amo_data_t    operand;
    amo_data_t    compare;
    amo_data_t    old;
    amo_data_t    result;
    bit           err;
    int           accepted;
  endclass

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------

  class kd_tb_env;

    kd_ref_memory       memory;
    kd_ref_model        model;
    kd_tb_stream        streams                 [      CORES];
    string              test_name;
    string              seed_name;
    int unsigned        seed;
    int                 cycle;
    int                 reset_age;
    int                 run_age;
    int                 last_progress;
    int unsigned        max_cycles;

    // Memory behaviour
    int unsigned        latency;
    int unsigned        write_delay;
    int unsigned        ready_percent;
    int unsigned        read_error_percent;
    bit                 read_error_due;
    bit                 errors_expected;
    int unsigned        write_error_percent;
    bit                 write_error_due;
    bit                 write_error_lines       [line_addr_t];
    bit                 hold_writes             [line_addr_t];
    bit                 hold_reads              [line_addr_t];
    bit                 hold_ar                 [     SLICES];
    bit                 hold_second_beats       [line_addr_t];
    bit                 release_errors_expected;

    // Atomics and the far end
    int unsigned        atomic_percent;
    int unsigned        far_latency;
    int unsigned        far_jitter;
    int unsigned        far_ready_percent;
    int unsigned        far_error_percent;
    bit                 far_error_due;
    bit                 far_hold                [     SLICES];
    kd_tb_far_record    far_done                [          $];

    // Core state
    int unsigned        outstanding             [      CORES];
    int unsigned        presenting              [      CORES];
    int unsigned        outstanding_limit;
    bit                 hold_in_reset;

    // Statistics
    longint             loads_checked;
    longint             stores_answered;
    longint             store_errors;
    longint             fences_answered;
    longint             load_errors;
    longint             fences_overtaken;
    longint             write_beats;
    longint             single_beat_writes;
    longint             bytes_written;
    longint             read_bursts;
    longint             race_reads;
    longint             race_bytes;
    longint             race_new;
    int unsigned        lines_written           [line_addr_t];
    kd_tb_byte_log      byte_log                [line_addr_t];
    kd_tb_write_error_t write_errors            [          $];
    kd_tb_release_t     releases                [          $];
    longint             atomics_answered;
    longint             atomic_errors;
    longint             malformed_answered;
    longint             far_requests;
    longint             far_errors;

    // Measurement window
    bit                 measuring;
    longint             window_cycles;
    longint             window_loads;
    longint             window_read_beats       [     SLICES];
    longint             window_reads_open       [     SLICES];
    longint             window_loads_open;
    int unsigned        window_outstanding_peak;

    function new();
      memory = new();
      model  = new(memory);
      foreach (streams[core]) begin
        streams[core] = new();
      end
      cycle                   = 0;
      reset_age               = 0;
      run_age                 = 0;
      last_progress           = 0;
      max_cycles              = 200000;
      outstanding_limit       = IDS;
      latency                 = 80;
      write_delay             = 0;
      ready_percent           = 100;
      read_error_percent      = 0;
      read_error_due          = 1'b0;
      errors_expected         = 1'b0;
      write_error_percent     = 0;
      write_error_due         = 1'b0;
      release_errors_expected = 1'b0;
      hold_in_reset           = 1'b0;
      measuring               = 1'b0;
      atomic_percent          = 0;
      far_latency             = 40;
      far_jitter              = 40;
      far_ready_percent       = 100;
      far_error_percent       = 0;
      far_error_due           = 1'b0;
    endfunction

    // A far atomic whose request matches the core's, returning the old value
    // that the core saw. Each record answers one core response.
    function kd_tb_far_record far_claim(kd_tb_op_t op, amo_data_t old, bit err);
      paddr_t    addr;
      amo_data_t operand;
      addr    = {op.addr, OFFSET_W'(amo_offset(op.be))};
      operand = amo_extract(op.data, op.be, op.size);
      foreach (far_done[position]) begin
        kd_tb_far_record record;
        record = far_done[position];
        if (record.addr == addr && record.amo == op.amo && record.size == op.size
            && record.operand == operand && record.err == err
            && (op.amo != AMO_CAS || record.compare == (op.compare & amo_size_mask(
                op.size
            ))) && (err || record.old == old)) begin
          far_done.delete(position);
          return record;
        end
      end
      return null;
    endfunction

    function void fail(string message);
      $display("[%0d] %s: FAIL %s", cycle, test_name, message);
      $fatal(1, "%s failed at cycle %0d", test_name, cycle);
    endfunction

    function void progress();
      last_progress = cycle;
    endfunction

    // Loads and stores may fail under read errors, and system releases
    // under write errors
    function bit error_allowed(kd_tb_op_t op);
      if (request_malformed(op)) begin
        return 1'b1;
      end
      if (op.op inside {OP_LOAD, OP_STORE}) begin
        return errors_expected;
      end
      return release_errors_expected && op.op == OP_FENCE && op.scope == SCOPE_SYS
          && op.fence inside {FENCE_REL, FENCE_ACQREL};
    endfunction

    function void log_bytes(line_addr_t line, line_data_t data, byte_mask_t strb);
      if (!byte_log.exists(line)) begin
        byte_log[line] = new();
      end
      byte_log[line].add(data, strb);
    endfunction

    function int unsigned bytes_logged(line_addr_t line, int unsigned index);
      return byte_log.exists(line) ? byte_log[line].count[index] : 0;
    endfunction

    function bit idle();
      foreach (streams[core]) begin
        if (!streams[core].done() || outstanding[core] != 0 || presenting[core] != 0) begin
          return 1'b0;
        end
      end
      return 1'b1;
    endfunction

    function bit quiet();
      foreach (outstanding[core]) begin
        if (outstanding[core] != 0) begin
          return 1'b0;
        end
      end
      return 1'b1;
    endfunction

  endclass

  kd_tb_env env;

endpackage

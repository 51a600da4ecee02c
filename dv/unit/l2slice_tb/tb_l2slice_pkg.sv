// ============================================================================
// tb_l2slice_pkg.sv
// Reference model and shared state of the slice testbench
// ============================================================================

package tb_l2slice_pkg;

  import kd_pkg::*;

  localparam int unsigned HALF_BYTES = LINE_BYTES / 2;
  localparam int unsigned LINE_WORDS = LINE_W / 32;
  localparam int unsigned REPORT_MAX = 20;

  // --------------------------------------------------------------------------
  // Data helpers
  // --------------------------------------------------------------------------

  // Memory starts with a pattern that depends on the line, so a load served
  // from the wrong line or from uninitialized storage shows up.
  function automatic line_data_t initial_line(line_addr_t line);
    line_data_t        data;
    logic       [31:0] word;
    for (int unsigned i = 0; i < LINE_WORDS; i++) begin
      word = line[31:0] * 32'h9e37_79b1;
      word ^= {line[LINE_ADDR_W-1:32], 30'h0} ^ (i * 32'h85eb_ca6b);
      word ^= word >> 15;
      word *= 32'h2c1b_3c6d;
      word ^= word >> 12;
      data[32*i+:32] = word;
    end
    return data;
  endfunction

  function automatic line_data_t random_line();
    line_data_t data;
    for (int unsigned i = 0; i < LINE_WORDS; i++) begin
      data[32*i+:32] = $urandom;
    end
    return data;
  endfunction

  function automatic logic [7:0] byte_of(line_data_t data, int unsigned index);
    return data[8*index+:8];
  endfunction

  function automatic line_data_t merge_bytes(line_data_t old, byte_mask_t mask, line_data_t data);
    line_data_t merged;
    merged = old;
    for (int unsigned b = 0; b < LINE_BYTES; b++) begin
      if (mask[b]) merged[8*b+:8] = data[8*b+:8];
    end
    return merged;
  endfunction

  // Store byte enables in the shapes that matter for write-backs
  typedef enum int unsigned {
    MASK_FULL,
    MASK_RANDOM,
    MASK_LOWER,
    MASK_UPPER,
    MASK_SINGLE,
    MASK_RUN,
    MASK_ZERO
  } mask_shape_e;

  function automatic byte_mask_t make_mask(mask_shape_e shape);
    byte_mask_t  mask;
    int unsigned first;
    int unsigned length;
    mask = '0;
    case (shape)
      MASK_FULL:   mask = '1;
      MASK_RANDOM: mask = {$urandom, $urandom};
      MASK_LOWER:  mask = {32'h0, $urandom | 32'h1};
      MASK_UPPER:  mask = {$urandom | 32'h1, 32'h0};
      MASK_SINGLE: mask[$urandom_range(LINE_BYTES-1)] = 1'b1;
      MASK_RUN: begin
        first  = $urandom_range(LINE_BYTES - 1);
        length = $urandom_range(LINE_BYTES - first, 1);
        for (int unsigned b = first; b < first + length; b++) mask[b] = 1'b1;
      end
      default:     mask = '0;
    endcase
    if (shape == MASK_RANDOM && mask == '0) mask[0] = 1'b1;
    return mask;
  endfunction

  // --------------------------------------------------------------------------
  // Atomics
  // --------------------------------------------------------------------------

  // Written from the operation table of the Interface Specification, in
  // signed and unsigned arithmetic of the word size
  function automatic logic [63:0] amo_result(kd_amo_e amo, kd_amo_size_e size, logic [63:0] old,
                                             logic [63:0] operand, logic [63:0] compare);
    logic [63:0] mask;
    logic [63:0] a;
    logic [63:0] b;
    logic [63:0] c;
    logic        less_signed;
    logic        less_unsigned;
    logic [63:0] result;
    mask = (size == AMO_SIZE_64) ? '1 : 64'h0000_0000_ffff_ffff;
    a    = old & mask;
    b    = operand & mask;
    c    = compare & mask;
    if (size == AMO_SIZE_64) begin
      less_signed = $signed(a) < $signed(b);
    end else begin
      less_signed = $signed(a[31:0]) < $signed(b[31:0]);
    end
    less_unsigned = a < b;
    case (amo)
      AMO_ADD:  result = a + b;
      AMO_AND:  result = a & b;
      AMO_OR:   result = a | b;
      AMO_XOR:  result = a ^ b;
      AMO_SMIN: result = less_signed ? a : b;
      AMO_SMAX: result = less_signed ? b : a;
      AMO_UMIN: result = less_unsigned ? a : b;
      AMO_UMAX: result = less_unsigned ? b : a;
      AMO_XCHG: result = b;
      AMO_CAS:  result = (a == c) ? b : a;
      default:  result = a;
    endcase
    return result & mask;
  endfunction

  // The word of an atomic at its byte lanes, moved to the low bits
  function automatic logic [63:0] word_at(line_data_t data, byte_mask_t be);
    logic        [63:0] word;
    int unsigned        count;
    word  = '0;
    count = 0;
    for (int unsigned b = 0; b < LINE_BYTES; b++) begin
      if (be[b]) begin
        word[8*count+:8] = data[8*b+:8];
        count++;
      end
    end
    return word;
  endfunction

  function automatic line_data_t word_to_lanes(line_data_t data, byte_mask_t be, logic [63:0] word);
    line_data_t  placed;
    int unsigned count;
    placed = data;
    count  = 0;
    for (int unsigned b = 0; b < LINE_BYTES; b++) begin
      if (be[b]) begin
        placed[8*b+:8] = word[8*count+:8];
        count++;
      end
    end
    return placed;
  endfunction

  function automatic logic atomic_ok(kd_xreq_t req);
    return amo_op_ok(req.amo) && amo_be_ok(req.be, req.size);
  endfunction

  function automatic mask_shape_e random_shape(int unsigned zero_pct);
    int unsigned roll;
    if ($urandom_range(99) < zero_pct) return MASK_ZERO;
    roll = $urandom_range(99);
    if (roll < 12) return MASK_FULL;
    if (roll < 42) return MASK_RANDOM;
    if (roll < 57) return MASK_LOWER;
    if (roll < 72) return MASK_UPPER;
    if (roll < 84) return MASK_SINGLE;
    return MASK_RUN;
  endfunction

  // --------------------------------------------------------------------------
  // Request record
  // --------------------------------------------------------------------------

  class bench_request;
    longint unsigned serial;
    kd_xreq_t        req;
    longint          accept;
    longint          response;
    logic            err;
    kd_xrsp_kind_e   kind;
    line_data_t      data;
    byte_mask_t      unwritten;
    // A local atomic is logged as a store whose value is known only once it
    // has been answered
    logic            value_known;

    function new(longint unsigned serial, kd_xreq_t req);
      this.serial      = serial;
      this.req         = req;
      this.accept      = -1;
      this.response    = -1;
      this.err         = 1'b0;
      this.kind        = XRSP_DATA;
      this.data        = '0;
      this.unwritten   = '0;
      this.value_known = (req.op != XOP_ATOMIC);
    endfunction

    function string describe();
      return $sformatf(
          "#%0d %s src %0d line %h be %h accepted %0d answered %0d",
          serial,
          req.op.name(),
          req.src,
          req.addr,
          req.be,
          accept,
          response
      );
    endfunction
  endclass

  // A memory write of a byte that waits for an atomic's value
  class deferred_byte;
    int unsigned       index;
    logic        [7:0] value;
    longint            written;

    function new(int unsigned index, logic [7:0] value, longint written);
      this.index   = index;
      this.value   = value;
      this.written = written;
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Slice model
  // --------------------------------------------------------------------------

  class slice_model;

    longint       cycle;
    logic         relaxed_order;

    // Memory behind the port, and the value of every line as seen through the
    // slice in response order
    line_data_t   memory          [line_addr_t];
    line_data_t   base            [line_addr_t];
    line_data_t   image           [line_addr_t];
    bench_request stores          [line_addr_t] [$];
    bench_request unwritten       [line_addr_t] [$];
    deferred_byte deferred        [line_addr_t] [$];

    // Results
    int unsigned  failures;
    int unsigned  load_checks;
    int unsigned  store_acks;
    int unsigned  byte_writes;
    int unsigned  image_bytes;
    int unsigned  order_only;
    int unsigned  atomic_checks;
    int unsigned  deferred_writes;

    function new();
      cycle           = 0;
      relaxed_order   = 1'b0;
      failures        = 0;
      load_checks     = 0;
      store_acks      = 0;
      byte_writes     = 0;
      image_bytes     = 0;
      order_only      = 0;
      atomic_checks   = 0;
      deferred_writes = 0;
    endfunction

    function void fail(string message);
      failures++;
      if (failures <= REPORT_MAX) $display("%0d CHECK FAILED: %s", cycle, message);
    endfunction

    function int unsigned checks();
      return load_checks + store_acks + byte_writes + image_bytes + atomic_checks;
    endfunction

    // ------------------------------------------------------------------------
    // Line views
    // ------------------------------------------------------------------------

    function line_data_t memory_line(line_addr_t line);
      return memory.exists(line) ? memory[line] : initial_line(line);
    endfunction

    function line_data_t base_line(line_addr_t line);
      return base.exists(line) ? base[line] : initial_line(line);
    endfunction

    function line_data_t view_line(line_addr_t line);
      return image.exists(line) ? image[line] : base_line(line);
    endfunction

    // ------------------------------------------------------------------------
    // Requests
    // ------------------------------------------------------------------------

    // A system atomic is performed at memory, so the slice never writes its
    // bytes and it stays out of the write log
    function void note_sent(bench_request request);
      line_addr_t line;
      line = request.req.addr;
      if (request.req.op == XOP_ATOMIC && !atomic_ok(request.req)) return;
      if (!(request.req.op inside {XOP_WRITE, XOP_ATOMIC})) return;
      stores[line].push_back(request);
      if (request.req.op == XOP_ATOMIC && request.req.scope == SCOPE_SYS) return;
      request.unwritten = request.req.be;
      if (request.req.be != '0) unwritten[line].push_back(request);
    endfunction

    // The old word must be the model's word in response order, the other
    // lanes zero. The result then takes the place of the operand, so the
    // window rule and the write log see the value the atomic wrote.
    function void answer_atomic(bench_request request, line_data_t data);
      line_addr_t        line;
      logic       [63:0] old;
      logic       [63:0] seen;
      logic       [63:0] result;
      line = request.req.addr;
      old = word_at(view_line(line), request.req.be);
      seen = word_at(data, request.req.be);
      result = amo_result(
          request.req.amo,
          request.req.size,
          old,
          word_at(
              request.req.data, request.req.be
          ),
          request.req.compare
      );
      atomic_checks++;
      if (seen != old) begin
        fail($sformatf(
             "atomic %s %s returned %h, model has %h",
             request.describe(),
             request.req.amo.name(),
             seen,
             old
             ));
      end
      if ((data & ~word_to_lanes('0, request.req.be, '1)) != '0) begin
        fail($sformatf("atomic %s returned nonzero bytes outside its lanes", request.describe()));
      end
      request.req.data    = word_to_lanes(request.req.data, request.req.be, result);
      request.value_known = 1'b1;
      image[line]         = word_to_lanes(view_line(line), request.req.be, result);
      settle(line);
    endfunction

    function void drop_atomic(bench_request request);
      request.value_known = 1'b1;
      drop_store(request);
      settle(request.req.addr);
    endfunction

    function void ack_store(bench_request request);
      line_addr_t line;
      line = request.req.addr;
      store_acks++;
      image[line] = merge_bytes(view_line(line), request.req.be, request.req.data);
    endfunction

    // A store answered with err has no effect, so its bytes leave the log
    function void drop_store(bench_request request);
      request.unwritten = '0;
      prune(request.req.addr);
    endfunction

    // Each load is checked twice. Its line must equal the model in response
    // order, and every byte must be a value that the window rule allows.
    // The second check catches a load that overtook an older store of its
    // own source and was also answered ahead of that store.
    function void check_load(bench_request request);
      line_addr_t  line;
      line_data_t  expected;
      string       detail;
      int unsigned wrong;
      int unsigned illegal;
      line     = request.req.addr;
      expected = view_line(line);
      load_checks++;
      wrong   = 0;
      illegal = 0;
      detail  = "";
      for (int unsigned b = 0; b < LINE_BYTES; b++) begin
        logic [7:0] seen;
        logic       legal;
        logic       differs;
        seen    = byte_of(request.data, b);
        legal   = window_allows(request, b, seen);
        differs = seen != byte_of(expected, b);
        if (differs) wrong++;
        if (!legal) illegal++;
        if ((differs || !legal) && wrong + illegal <= 4) begin
          detail = {
            detail,
            $sformatf(
                " byte %0d expected %h seen %h (%s)",
                b,
                byte_of(
                    expected, b
                ),
                seen,
                legal ? "order only" : "no legal write"
            )
          };
        end
      end
      if (illegal == 0 && (wrong == 0 || relaxed_order)) begin
        if (wrong != 0) order_only++;
        return;
      end
      fail($sformatf(
           "load %s: %0d bytes differ from response order, %0d with no legal write:%s",
           request.describe(),
           wrong,
           illegal,
           detail
           ));
    endfunction

    // ------------------------------------------------------------------------
    // Window rule
    // ------------------------------------------------------------------------

    // True when the memory model lets the load return this value for the
    // byte, whatever order the slice performed concurrent requests in. Only
    // direct precedence is used, which can admit a value that a chain of
    // requests would rule out but never rejects a legal one.
    function logic window_allows(bench_request load, int unsigned index, logic [7:0] value);
      bench_request writes [$];
      bench_request earlier[$];
      line_addr_t   line;
      line = load.req.addr;
      if (stores.exists(line)) begin
        foreach (stores[line][i]) begin
          bench_request store;
          store = stores[line][i];
          if (!store.req.be[index] || (store.response >= 0 && store.err)) continue;
          if (store.accept > load.response) continue;
          writes.push_back(store);
          if ((store.response >= 0 && store.response < load.accept) ||
              (store.req.src == load.req.src && store.accept < load.accept)) begin
            earlier.push_back(store);
          end
        end
      end
      if (earlier.size() == 0 && byte_of(base_line(line), index) == value) return 1'b1;

      foreach (writes[i]) begin
        logic excluded;
        if (byte_of(writes[i].req.data, index) != value) continue;
        if (writes[i].req.src == load.req.src && writes[i].accept > load.accept) continue;
        excluded = 1'b0;
        foreach (earlier[j]) begin
          if (earlier[j] != writes[i] &&
              ((writes[i].req.src == earlier[j].req.src && writes[i].accept < earlier[j].accept) ||
               (writes[i].response >= 0 && writes[i].response < earlier[j].accept))) begin
            excluded = 1'b1;
          end
        end
        if (!excluded) return 1'b1;
      end
      return 1'b0;
    endfunction

    // ------------------------------------------------------------------------
    // Memory writes
    // ------------------------------------------------------------------------

    // Each written byte must carry the value of a store accepted since the
    // byte was last written. The earliest matching store is taken, so a later
    // store with the same value can never be blamed for a double write. A
    // byte that an unanswered atomic may have written is checked once the
    // atomic's value is known, and later writes of it wait behind it.
    function void memory_write(line_addr_t line, int unsigned half, logic [AXI_STRB_W-1:0] strb,
                               logic [AXI_DATA_W-1:0] data);
      line_data_t updated;
      updated = memory_line(line);
      for (int unsigned j = 0; j < HALF_BYTES; j++) begin
        int unsigned        index;
        logic         [7:0] value;
        deferred_byte       later;
        if (!strb[j]) continue;
        index = half * HALF_BYTES + j;
        value = data[8*j+:8];
        byte_writes++;
        if (byte_blocked(line, index)) begin
          later = new(index, value, cycle);
          deferred[line].push_back(later);
          deferred_writes++;
        end else begin
          check_byte(line, index, value, cycle);
        end
        updated[8*index+:8] = value;
      end
      memory[line] = updated;
      prune(line);
    endfunction

    function logic byte_blocked(line_addr_t line, int unsigned index);
      if (deferred.exists(line)) begin
        foreach (deferred[line][i]) if (deferred[line][i].index == index) return 1'b1;
      end
      if (unwritten.exists(line)) begin
        foreach (unwritten[line][i]) begin
          if (unwritten[line][i].unwritten[index] && !unwritten[line][i].value_known) return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function void check_byte(line_addr_t line, int unsigned index, logic [7:0] value,
                             longint written);
      int   match;
      logic pending;
      match   = -1;
      pending = 1'b0;
      if (unwritten.exists(line)) begin
        foreach (unwritten[line][i]) begin
          if (unwritten[line][i].unwritten[index] && unwritten[line][i].accept <= written) begin
            pending = 1'b1;
            if (byte_of(unwritten[line][i].req.data, index) == value) begin
              match = i;
              break;
            end
          end
        end
      end
      if (!pending) begin
        fail($sformatf(
             "line %h byte %0d written (value %h) with no store since its last write",
             line,
             index,
             value
             ));
      end else if (match < 0) begin
        fail($sformatf(
             "line %h byte %0d written with %h, which no pending store holds", line, index, value));
      end else begin
        for (int i = 0; i <= match; i++) unwritten[line][i].unwritten[index] = 1'b0;
      end
    endfunction

    // Check the deferred writes of a line whose atomics have been answered,
    // in the order they were written
    function void settle(line_addr_t line);
      deferred_byte kept[$];
      logic         held[int unsigned];
      if (!deferred.exists(line)) return;
      foreach (deferred[line][i]) begin
        deferred_byte entry;
        logic         blocked;
        entry   = deferred[line][i];
        blocked = held.exists(entry.index);
        if (!blocked && unwritten.exists(line)) begin
          foreach (unwritten[line][k]) begin
            if (unwritten[line][k].unwritten[entry.index] && !unwritten[line][k].value_known &&
                unwritten[line][k].accept <= entry.written) begin
              blocked = 1'b1;
            end
          end
        end
        if (blocked) begin
          held[entry.index] = 1'b1;
          kept.push_back(entry);
        end else begin
          check_byte(line, entry.index, entry.value, entry.written);
        end
      end
      deferred[line] = kept;
      prune(line);
    endfunction

    function void prune(line_addr_t line);
      bench_request kept[$];
      if (!unwritten.exists(line)) return;
      foreach (unwritten[line][i]) begin
        if (unwritten[line][i].unwritten != '0) kept.push_back(unwritten[line][i]);
      end
      unwritten[line] = kept;
    endfunction

    // ------------------------------------------------------------------------
    // Reset and final image
    // ------------------------------------------------------------------------

    // After a reset the slice holds nothing, so its view restarts from memory
    function void rebase();
      base = memory;
      image.delete();
      stores.delete();
      unwritten.delete();
      deferred.delete();
    endfunction

    function void check_image();
      line_addr_t lines[$];
      foreach (image[line]) lines.push_back(line);
      foreach (memory[line]) begin
        if (!image.exists(line)) lines.push_back(line);
      end
      foreach (lines[i]) begin
        line_data_t seen;
        line_data_t expected;
        seen     = memory_line(lines[i]);
        expected = view_line(lines[i]);
        for (int unsigned b = 0; b < LINE_BYTES; b++) begin
          image_bytes++;
          if (byte_of(seen, b) != byte_of(expected, b)) begin
            fail($sformatf(
                 "final memory line %h byte %0d is %h, model has %h",
                 lines[i],
                 b,
                 byte_of(
                     seen, b
                 ),
                 byte_of(
                     expected, b
                 )
                 ));
          end
        end
      end
    endfunction

  endclass

  // --------------------------------------------------------------------------
  // Shared state
  // --------------------------------------------------------------------------

  // Memory-port facts that the tests read back for their own checks
  class port_record;
    int unsigned reads_out;
    int unsigned writes_out;
    int unsigned max_reads_out;
    int unsigned max_writes_out;
    int unsigned interleaved;
    int unsigned one_beat_lower;
    int unsigned one_beat_upper;
    int unsigned two_beat;
    int unsigned partial_beats;
    int unsigned rresp_injected;
    int unsigned bresp_injected;
    int unsigned b_handshakes;
    int unsigned ar_total;
    logic        idle;
    int unsigned ar_count       [line_addr_t];
    longint      last_ar        [line_addr_t];
    longint      last_aw        [line_addr_t];
    longint      last_b         [line_addr_t];
    int unsigned write_busy     [line_addr_t];
    int unsigned read_busy      [line_addr_t];
    logic        rresp_lines    [line_addr_t];
    logic        bresp_lines    [line_addr_t];
    longint      last_r_done    [line_addr_t];

    // Read release control for the fill sweep
    logic        hold_active;
    line_addr_t  hold_line;
    logic        hold_release;

    // Per-test controls, changed by the directed cases
    int unsigned b_lat_min;
    int unsigned b_lat_max;
    logic        errors_on;
    logic        aw_block;
    int unsigned aw_count       [line_addr_t];

    function new();
      reads_out      = 0;
      writes_out     = 0;
      max_reads_out  = 0;
      max_writes_out = 0;
      interleaved    = 0;
      one_beat_lower = 0;
      one_beat_upper = 0;
      two_beat       = 0;
      partial_beats  = 0;
      rresp_injected = 0;
      bresp_injected = 0;
      b_handshakes   = 0;
      ar_total       = 0;
      idle           = 1'b1;
      hold_active    = 1'b0;
      hold_line      = '0;
      hold_release   = 1'b0;
      b_lat_min      = 0;
      b_lat_max      = 0;
      errors_on      = 1'b1;
      aw_block       = 1'b0;
    endfunction

    function int unsigned writes_of(line_addr_t line);
      return aw_count.exists(line) ? aw_count[line] : 0;
    endfunction

    function int unsigned reads_of(line_addr_t line);
      return ar_count.exists(line) ? ar_count[line] : 0;
    endfunction

    function logic write_pending(line_addr_t line);
      return write_busy.exists(line) && write_busy[line] != 0;
    endfunction

    function logic read_pending(line_addr_t line);
      return read_busy.exists(line) && read_busy[line] != 0;
    endfunction
  endclass

  slice_model model;
  port_record port;

endpackage

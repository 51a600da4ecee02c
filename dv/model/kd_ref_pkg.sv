// ============================================================================
// kd_ref_pkg.sv
// Scoped memory reference model and memory image
// ============================================================================

package kd_ref_pkg;

  import kd_pkg::*;

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------

  localparam int unsigned SOURCES = CORES + 1;
  localparam int HOST = CORES;
  localparam int NO_SOURCE = -1;
  localparam int NEVER = 32'h7fff_ffff;
  localparam int BEFORE_START = -1;
  localparam int unsigned PRUNE_LENGTH = 12;

  // Unanswered atomics whose old value may come from one another are
  // followed this deep, and any value is accepted beyond it
  localparam int unsigned SPAN_DEPTH = 4;
  localparam int unsigned SPAN_BUDGET = 64;

  // A byte that a later store has overwritten may still leave in a write-back
  // that was already buffered. It is accepted for this many cycles after the
  // later store was performed, then treated as stale.
  localparam int DIRTY_WINDOW = 20000;

  function automatic logic [7:0] byte_at(line_data_t data, int unsigned index);
    return data[index*8+:8];
  endfunction

  function automatic int max(int first, int second);
    return (first > second) ? first : second;
  endfunction

  // --------------------------------------------------------------------------
  // Atomic words
  // --------------------------------------------------------------------------

  function automatic amo_data_t amo_size_mask(kd_amo_size_e size);
    return (size == AMO_SIZE_64) ? '1 : amo_data_t'(32'hffff_ffff);
  endfunction

  function automatic int unsigned amo_offset(byte_mask_t be);
    for (int unsigned index = 0; index < LINE_BYTES; index++) begin
      if (be[index]) begin
        return index;
      end
    end
    return 0;
  endfunction

  function automatic amo_data_t amo_extract(line_data_t data, byte_mask_t be, kd_amo_size_e size);
    return amo_data_t'(data >> (amo_offset(be) * 8)) & amo_size_mask(size);
  endfunction

  function automatic line_data_t amo_place(amo_data_t word, byte_mask_t be, kd_amo_size_e size);
    return line_data_t'(word & amo_size_mask(size)) << (amo_offset(be) * 8);
  endfunction

  function automatic line_data_t amo_lanes(byte_mask_t be);
    line_data_t lanes;
    for (int unsigned index = 0; index < LINE_BYTES; index++) begin
      lanes[index*8+:8] = {8{be[index]}};
    end
    return lanes;
  endfunction

  // Signed compares sign-extend a 32-bit word first
  function automatic amo_data_t amo_result(kd_amo_e amo, kd_amo_size_e size, amo_data_t old,
                                           amo_data_t operand, amo_data_t compare);
    amo_data_t     mask;
    amo_data_t     first;
    amo_data_t     second;
    longint signed first_signed;
    longint signed second_signed;
    amo_data_t     result;

    mask   = amo_size_mask(size);
    first  = old & mask;
    second = operand & mask;
    if (size == AMO_SIZE_64) begin
      first_signed  = longint'(first);
      second_signed = longint'(second);
    end else begin
      first_signed  = longint'(signed'(first[31:0]));
      second_signed = longint'(signed'(second[31:0]));
    end

    case (amo)
      AMO_ADD:  result = first + second;
      AMO_AND:  result = first & second;
      AMO_OR:   result = first | second;
      AMO_XOR:  result = first ^ second;
      AMO_SMIN: result = (first_signed < second_signed) ? first : second;
      AMO_SMAX: result = (first_signed > second_signed) ? first : second;
      AMO_UMIN: result = (first < second) ? first : second;
      AMO_UMAX: result = (first > second) ? first : second;
      AMO_XCHG: result = second;
      AMO_CAS:  result = (first == (compare & mask)) ? second : first;
      default:  result = first;
    endcase
    return result & mask;
  endfunction

  // --------------------------------------------------------------------------
  // Memory image
  // --------------------------------------------------------------------------

  class kd_ref_memory;

    line_data_t lines[line_addr_t];

    // Untouched memory holds a pattern derived from the address
    static function line_data_t pattern(line_addr_t line);
      line_data_t        data;
      logic       [63:0] mix;
      for (int unsigned word = 0; word < LINE_BYTES / 8; word++) begin
        mix = 64'(line) * 64'h9e37_79b9_7f4a_7c15 + 64'(word + 1) * 64'hbf58_476d_1ce4_e5b9;
        mix = mix ^ (mix >> 29);
        mix = mix * 64'h94d0_49bb_1331_11eb;
        mix = mix ^ (mix >> 32);
        data[word*64+:64] = mix;
      end
      return data;
    endfunction

    function line_data_t read(line_addr_t line);
      if (lines.exists(line)) begin
        return lines[line];
      end
      return pattern(line);
    endfunction

    function void write(line_addr_t line, line_data_t data, byte_mask_t mask);
      line_data_t merged;
      merged = read(line);
      for (int unsigned index = 0; index < LINE_BYTES; index++) begin
        if (mask[index]) begin
          merged[index*8+:8] = data[index*8+:8];
        end
      end
      lines[line] = merged;
    endfunction

  endclass

  // --------------------------------------------------------------------------
  // Byte value sets
  // --------------------------------------------------------------------------

  // The values each byte of a line may hold, kept only for the bytes named
  class kd_ref_span;

    logic [255:0] values[int unsigned];

    function void add(int unsigned index, logic [7:0] value);
      if (!values.exists(index)) begin
        values[index] = '0;
      end
      values[index][value] = 1'b1;
    endfunction

    function bit has(int unsigned index, logic [7:0] value);
      return values.exists(index) && values[index][value];
    endfunction

    function int unsigned count(int unsigned index);
      return values.exists(index) ? $countones(values[index]) : 0;
    endfunction

  endclass

  // --------------------------------------------------------------------------
  // Store record
  // --------------------------------------------------------------------------

  // A store is known to be performed from its performed cycle on. Its live
  // bytes may still be read by some core, and its dirty bytes are not yet
  // written back.
  class kd_ref_store;

    int         source;
    int         accepted;
    int         performed;
    byte_mask_t mask;
    line_data_t data;
    byte_mask_t live;
    byte_mask_t dirty;
    bit         lost_copy;
    bit         awaiting;
    bit         answered;
    bit         atomic;
    bit         at_memory;
    bit         known;
    kd_amo_e    amo;
    amo_data_t  operand;
    kd_ref_span span;
    int         span_cycle;

    function new(int source, int accepted, int performed, byte_mask_t mask, line_data_t data,
                 bit writes_back);
      this.source     = source;
      this.accepted   = accepted;
      this.performed  = performed;
      this.mask       = mask;
      this.data       = data;
      this.live       = mask;
      this.dirty      = writes_back ? mask : '0;
      this.lost_copy  = 1'b0;
      this.awaiting   = 1'b0;
      this.answered   = 1'b0;
      this.atomic     = 1'b0;
      this.at_memory  = 1'b0;
      this.known      = 1'b1;
      this.span_cycle = NEVER;
    endfunction

    // Until its old value returns, an atomic's bytes are checked against the
    // set of results that the model names for it (kd_ref_model::holds)
    function bit holds(int unsigned index, logic [7:0] value);
      return known && byte_at(data, index) == value;
    endfunction

    // Certainly ordered before later at the point of coherence
    function bit precedes(kd_ref_store later);
      return (performed < later.accepted) || (source == later.source && accepted < later.accepted);
    endfunction

    function string describe(int unsigned index);
      string value;
      if (!known) begin
        return $sformatf(
            "one of %0d results (core %0d atomic, accepted %0d, unanswered)",
            (span == null) ? 256 : span.count(
                index
            ),
            source,
            accepted
        );
      end
      value = $sformatf("0x%02h", byte_at(data, index));
      if (lost_copy) begin
        return $sformatf("%s (memory, write failed at %0d)", value, accepted);
      end
      if (source == HOST) begin
        return (accepted == BEFORE_START) ? {value, " (memory)"} :
            $sformatf("%s (host, %0d)", value, accepted);
      end
      if (performed == NEVER) begin
        return
            $sformatf("%s (core %0d, accepted %0d, not known performed)", value, source, accepted);
      end
      return $sformatf("%s (core %0d, %0d-%0d)", value, source, accepted, performed);
    endfunction

  endclass

  // --------------------------------------------------------------------------
  // Floors
  // --------------------------------------------------------------------------

  // A floor excludes a store known to be performed before time_floor, and a
  // store of source s accepted before order_floor[s].
  class kd_ref_floor;

    int time_floor [LINE_BYTES];
    int order_floor[LINE_BYTES] [SOURCES];

    function new();
      foreach (time_floor[index]) begin
        time_floor[index] = BEFORE_START;
        foreach (order_floor[index][from]) begin
          order_floor[index][from] = BEFORE_START;
        end
      end
    endfunction

    function void raise(int unsigned index, int floor, int from);
      if (floor > time_floor[index]) begin
        time_floor[index] = floor;
      end
      if (from != NO_SOURCE && floor > order_floor[index][from]) begin
        order_floor[index][from] = floor;
      end
    endfunction

    function bit excludes(kd_ref_store store, int unsigned index);
      return store.performed < time_floor[index]
          || store.accepted < order_floor[index][store.source];
    endfunction

  endclass

  // The floor of one byte for one load
  class kd_ref_bound;

    int time_floor;
    int order_floor[SOURCES];

    function void clear();
      time_floor = BEFORE_START;
      foreach (order_floor[from]) begin
        order_floor[from] = BEFORE_START;
      end
    endfunction

    function void raise(int floor, int from);
      time_floor = max(time_floor, floor);
      if (from != NO_SOURCE) begin
        order_floor[from] = max(order_floor[from], floor);
      end
    endfunction

  endclass

  // Own stores bind every later load of the core. What a device- or
  // system-scope load observed binds only later loads of those scopes.
  class kd_ref_update;

    int          key;
    bit          observed;
    kd_ref_store store;
    byte_mask_t  mask;
    int          time_floor[LINE_BYTES];
    int          source    [LINE_BYTES];

    function new(int key, bit observed, kd_ref_store store = null);
      this.key      = key;
      this.observed = observed;
      this.store    = store;
      this.mask     = '0;
    endfunction

    function void set(int unsigned index, int floor, int from);
      mask[index]       = 1'b1;
      time_floor[index] = floor;
      source[index]     = from;
    endfunction

    function void apply_to(kd_ref_floor floor);
      for (int unsigned index = 0; index < LINE_BYTES; index++) begin
        if (mask[index]) begin
          floor.raise(index, time_floor[index], source[index]);
        end
      end
    endfunction

  endclass

  class kd_ref_view;

    kd_ref_floor  own;
    kd_ref_floor  observed;
    kd_ref_update updates  [$];

    function new();
      own      = new();
      observed = new();
    endfunction

    // Fold in the updates that every pending and future load follows. The
    // update of a store stays apart until the store is answered, because an
    // err answer must still be able to take it back.
    function void settle(int oldest_pending);
      kd_ref_update kept[$];
      foreach (updates[position]) begin
        if (updates[position].key < oldest_pending
            && (updates[position].store == null || updates[position].store.answered)) begin
          updates[position].apply_to(updates[position].observed ? observed : own);
        end else begin
          kept.push_back(updates[position]);
        end
      end
      updates = kept;
    endfunction

  endclass

  // --------------------------------------------------------------------------
  // Line and core state
  // --------------------------------------------------------------------------

  // Records that no load can read any more move to retired, where only the
  // write log looks at them
  class kd_ref_line;

    line_addr_t  addr;
    kd_ref_store stores      [         $];
    kd_ref_store retired     [         $];
    kd_ref_view  views       [     CORES];
    kd_ref_store last_written[LINE_BYTES];
    int          lost_at     [LINE_BYTES];
    int unsigned checks;

    function new(line_addr_t addr, line_data_t contents);
      kd_ref_store initial_store;
      this.addr   = addr;
      this.checks = 0;
      foreach (lost_at[index]) begin
        lost_at[index] = BEFORE_START;
      end
      initial_store = new(HOST, BEFORE_START, BEFORE_START, '1, contents, 1'b0);
      stores.push_back(initial_store);
    endfunction

  endclass

  // Each pending load keeps the acquire floor it was accepted under
  class kd_ref_core;

    int acquire_floor;
    int system_floor;
    int pending       [$];
    int pending_floor [$];
    int pending_system[$];

    function new();
      acquire_floor = BEFORE_START;
      system_floor  = BEFORE_START;
    endfunction

    function int oldest();
      return (pending.size() == 0) ? NEVER : pending[0];
    endfunction

    function int weakest_floor();
      return (pending.size() == 0) ? acquire_floor : pending_floor[0];
    endfunction

  endclass

  // --------------------------------------------------------------------------
  // Model
  // --------------------------------------------------------------------------

  class kd_ref_model;

    kd_ref_memory memory;
    kd_ref_line lines[line_addr_t];
    kd_ref_core cores[CORES];

    // System stores whose bytes no release has confirmed in memory yet
    kd_ref_store awaiting[$];
    line_addr_t awaiting_line[$];
    longint release_bytes;
    longint lost_bytes;
    int latest;
    int unsigned span_budget;

    function new(kd_ref_memory memory);
      this.memory = memory;
      this.latest = BEFORE_START;
      foreach (cores[core]) begin
        cores[core] = new();
      end
    endfunction

    // Cache contents are lost in reset, so every line restarts from memory
    function void restart();
      lines.delete();
      awaiting.delete();
      awaiting_line.delete();
      foreach (cores[core]) begin
        cores[core] = new();
      end
    endfunction

    function kd_ref_line line_state(line_addr_t addr);
      kd_ref_line state;
      if (!lines.exists(addr)) begin
        state       = new(addr, memory.read(addr));
        lines[addr] = state;
      end
      return lines[addr];
    endfunction

    function kd_ref_view view_of(kd_ref_line state, int core);
      if (state.views[core] == null) begin
        state.views[core] = new();
      end
      return state.views[core];
    endfunction

    // ------------------------------------------------------------------------
    // Core events
    // ------------------------------------------------------------------------

    // Latest cycle of any event, the time at which memory is checked
    function void tick(int cycle);
      latest = max(latest, cycle);
    endfunction

    function kd_ref_store store_accept(int core, line_addr_t addr, byte_mask_t be, line_data_t data,
                                       int cycle, kd_scope_e scope = SCOPE_WG);
      kd_ref_line   state;
      kd_ref_store  store;
      kd_ref_update update;
      tick(cycle);
      if (be == '0) begin
        return null;
      end
      state = line_state(addr);
      store = new(core, cycle, NEVER, be, data, 1'b1);
      state.stores.push_back(store);
      if (scope == SCOPE_SYS) begin
        store.awaiting = 1'b1;
        awaiting.push_back(store);
        awaiting_line.push_back(addr);
      end
      update = new(cycle, 1'b0, store);
      for (int unsigned index = 0; index < LINE_BYTES; index++) begin
        if (be[index]) begin
          update.set(index, cycle, core);
        end
      end
      view_of(state, core).updates.push_back(update);
      return store;
    endfunction

    // At its response, or at the response of a later release of its core
    function void store_performed(kd_ref_store store, int cycle);
      if (store != null && cycle < store.performed) begin
        store.performed = cycle;
      end
    endfunction

    // At its own response without err
    function void store_answer(kd_ref_store store, int cycle);
      if (store != null) begin
        store.answered = 1'b1;
      end
      store_performed(store, cycle);
    endfunction

    function void load_accept(int core, int cycle);
      cores[core].pending.push_back(cycle);
      cores[core].pending_floor.push_back(cores[core].acquire_floor);
      cores[core].pending_system.push_back(cores[core].system_floor);
    endfunction

    // Acceptance of the latest system acquire answered before the load
    function int system_window(int core, int accepted);
      foreach (cores[core].pending[position]) begin
        if (cores[core].pending[position] == accepted) begin
          return cores[core].pending_system[position];
        end
      end
      return cores[core].system_floor;
    endfunction

    function int load_drop(int core, int accepted);
      int floor;
      floor = cores[core].acquire_floor;
      foreach (cores[core].pending[position]) begin
        if (cores[core].pending[position] == accepted) begin
          floor = cores[core].pending_floor[position];
          cores[core].pending.delete(position);
          cores[core].pending_floor.delete(position);
          cores[core].pending_system.delete(position);
          break;
        end
      end
      return floor;
    endfunction

    function void acquire_done(int core, int accepted, kd_scope_e scope = SCOPE_DEV);
      if (accepted > cores[core].acquire_floor) begin
        cores[core].acquire_floor = accepted;
      end
      if (scope == SCOPE_SYS && accepted > cores[core].system_floor) begin
        cores[core].system_floor = accepted;
      end
    endfunction

    // A host write is known to be performed only for a system-scope load
    // whose core made a system acquire after it. For every other load the
    // earlier contents stay legal.
    function void host_write(line_addr_t addr, line_data_t data, byte_mask_t mask, int cycle);
      kd_ref_store store;
      tick(cycle);
      memory.write(addr, data, mask);
      if (lines.exists(addr)) begin
        store = new(HOST, cycle, NEVER, mask, data, 1'b0);
        lines[addr].stores.push_back(store);
      end
    endfunction

    // ------------------------------------------------------------------------
    // Load check
    // ------------------------------------------------------------------------

    // Floor of one byte for a load of core accepted at accepted, whose
    // window opens at window
    function void byte_floor(kd_ref_line state, kd_ref_view view, int unsigned index, bit device,
                             int accepted, int window, int system_floor, kd_ref_bound bound);
      bound.clear();

      // Own stores before the load, and earlier observations
      if (view != null) begin
        bound.time_floor = view.own.time_floor[index];
        foreach (bound.order_floor[from]) begin
          bound.order_floor[from] = view.own.order_floor[index][from];
        end
        if (device) begin
          bound.time_floor = max(bound.time_floor, view.observed.time_floor[index]);
          foreach (bound.order_floor[from]) begin
            bound.order_floor[from] =
                max(bound.order_floor[from], view.observed.order_floor[index][from]);
          end
        end
        foreach (view.updates[position]) begin
          kd_ref_update earlier;
          earlier = view.updates[position];
          if (earlier.key < accepted && earlier.mask[index] && (device || !earlier.observed)) begin
            bound.raise(earlier.time_floor[index], earlier.source[index]);
          end
        end
      end

      // Stores known to be performed before the window opened. A host
      // write counts when a system acquire of the core followed it. The
      // copy of memory left by a failed write never counts.
      foreach (state.stores[position]) begin
        kd_ref_store store;
        bit          known;
        store = state.stores[position];
        known = !store.lost_copy && (store.performed < window
            || (store.source == HOST && store.accepted > BEFORE_START
                && store.accepted < system_floor));
        if (store.mask[index] && known) begin
          bound.raise(store.accepted, store.source);
        end
      end
    endfunction

    // A record that a load of core may read for the byte
    function bit candidate(kd_ref_store store, int unsigned index, int core, int accepted,
                           int answered, kd_ref_bound bound, kd_ref_store self);
      if (!store.mask[index] || !store.live[index] || store == self) return 1'b0;
      if (store.accepted >= answered) return 1'b0;
      if (store.source == core && store.accepted > accepted) return 1'b0;
      return !(store.performed < bound.time_floor
               || store.accepted < bound.order_floor[store.source]);
    endfunction

    // Returns an empty string when every byte is legal, else the failing case
    function string load_check(int core, line_addr_t addr, kd_scope_e scope, int accepted,
                               int answered, line_data_t data, byte_mask_t lanes = '1,
                               kd_ref_store self = null);
      kd_ref_line   state;
      kd_ref_view   view;
      kd_ref_update observation;
      kd_ref_bound  bound;
      int           window;
      int           system_floor;
      int           hits;
      bit           from_host;
      int           earliest;
      int           common;
      int unsigned  bad_bytes;
      bit           device;
      string        report;
      string        legal;

      tick(answered);
      state  = line_state(addr);
      view   = state.views[core];
      device = scope != SCOPE_WG;
      if (view != null) begin
        view.settle(cores[core].oldest());
      end
      system_floor = (scope == SCOPE_SYS) ? system_window(core, accepted) : BEFORE_START;
      window       = load_drop(core, accepted);
      if (device) begin
        window = accepted;
      end

      observation = new(answered, 1'b1);
      bound       = new();
      bad_bytes   = 0;
      report      = "";
      for (int unsigned index = 0; index < LINE_BYTES; index++) begin
        logic [7:0] value;
        if (!lanes[index]) continue;
        value = byte_at(data, index);
        byte_floor(state, view, index, device, accepted, window, system_floor, bound);

        // Candidates
        hits      = 0;
        earliest  = NEVER;
        common    = NO_SOURCE;
        legal     = "";
        from_host = 1'b0;
        foreach (state.stores[position]) begin
          kd_ref_store store;
          store = state.stores[position];
          if (!candidate(store, index, core, accepted, answered, bound, self)) continue;
          if (!holds(state, store, index, value, answered)) begin
            if (legal.len() < 400) begin
              legal = {legal, (legal.len() == 0) ? "" : ", ", store.describe(index)};
            end
            continue;
          end
          if (hits == 0) begin
            common = store.source;
          end else if (common != store.source) begin
            common = NO_SOURCE;
          end
          if (store.accepted < earliest) begin
            earliest = store.accepted;
          end
          from_host |= store.source == HOST && store.accepted > BEFORE_START;
          hits++;
        end

        if (hits == 0) begin
          if (bad_bytes == 0) begin
            report = $sformatf("byte %0d is 0x%02h, legal {%s}", index, value, legal);
          end
          bad_bytes++;
        end else if (earliest > BEFORE_START && !from_host) begin
          // A later device-scope load need not see a host value that this
          // one saw, so host values bind no later load
          observation.set(index, earliest, common);
        end
      end

      if (bad_bytes != 0) begin
        return $sformatf("%0d bad bytes, first %s", bad_bytes, report);
      end
      if (device && observation.mask != '0) begin
        view_of(state, core).updates.push_back(observation);
      end
      state.checks++;
      if ((state.stores.size() > PRUNE_LENGTH || state.retired.size() > 4 * PRUNE_LENGTH)
          && state.checks >= PRUNE_LENGTH) begin
        prune(state, answered);
      end
      return "";
    endfunction

    // ------------------------------------------------------------------------
    // Atomics
    // ------------------------------------------------------------------------

    // An atomic is a load of its word at device scope and a store of the
    // result. A system atomic writes memory directly, so its bytes are
    // never dirty in the block.
    function kd_ref_store atomic_accept(int core, line_addr_t addr, byte_mask_t be, bit at_memory,
                                        int cycle, kd_amo_e amo, amo_data_t operand);
      kd_ref_store store;
      store         = store_accept(core, addr, be, '0, cycle);
      store.atomic  = 1'b1;
      store.known   = 1'b0;
      store.amo     = amo;
      store.operand = operand;
      if (at_memory) begin
        store.dirty     = '0;
        store.at_memory = 1'b1;
      end
      load_accept(core, cycle);
      return store;
    endfunction

    // The old value must be legal for a device-scope load of the word, and
    // the record then takes the result. The slice writes back the line before
    // a system atomic goes to the far end, so the far write replaces in memory
    // every value of the word that precedes the atomic.
    function string atomic_answer(int core, kd_ref_store store, line_addr_t addr, int accepted,
                                  int answered, line_data_t old, line_data_t result);
      string verdict;
      verdict     = load_check(core, addr, SCOPE_DEV, accepted, answered, old, store.mask, store);
      store.data  = result;
      store.known = 1'b1;
      store.span  = null;
      store_answer(store, answered);
      if (store.at_memory) begin
        clean_before(line_state(addr), store);
      end
      return verdict;
    endfunction

    function void clean_before(kd_ref_line state, kd_ref_store later);
      foreach (state.stores[position]) begin
        if (state.stores[position].precedes(later)) begin
          state.stores[position].dirty &= ~later.mask;
        end
      end
      foreach (state.retired[position]) begin
        if (state.retired[position].precedes(later)) begin
          state.retired[position].dirty &= ~later.mask;
        end
      end
    endfunction

    // A store answered with an error has no effect
    function void store_drop(int core, kd_ref_store store, line_addr_t addr, int accepted);
      kd_ref_view   view;
      kd_ref_update kept [$];
      if (store == null) begin
        return;
      end
      store.mask     = '0;
      store.live     = '0;
      store.dirty    = '0;
      store.known    = 1'b1;
      store.awaiting = 1'b0;
      store.answered = 1'b1;
      store.span     = null;
      if (!lines.exists(addr)) begin
        return;
      end
      view = lines[addr].views[core];
      if (view == null) begin
        return;
      end
      foreach (view.updates[position]) begin
        if (view.updates[position].observed || view.updates[position].key != accepted) begin
          kept.push_back(view.updates[position]);
        end
      end
      view.updates = kept;
    endfunction

    // An atomic answered with an error has no effect
    function void atomic_drop(int core, kd_ref_store store, line_addr_t addr, int accepted);
      void'(load_drop(core, accepted));
      store_drop(core, store, addr, accepted);
    endfunction

    // ------------------------------------------------------------------------
    // Unanswered atomics
    // ------------------------------------------------------------------------

    // A byte value that a record may carry at cycle now. An unanswered
    // atomic carries the result of its operation on one of the old values
    // that the model allows it.
    function bit holds(kd_ref_line state, kd_ref_store store, int unsigned index, logic [7:0] value,
                       int now);
      kd_ref_store chain[$];
      if (store.known) begin
        return store.holds(index, value);
      end
      if (store.span_cycle != now) begin
        span_budget      = SPAN_BUDGET;
        store.span       = result_span(state, store, now, chain);
        store.span_cycle = now;
      end
      return store.span == null || store.span.has(index, value);
    endfunction

    // Results of an unanswered atomic, byte by byte. A null span stands for
    // any value. The carry into each byte of an add may be 0 or 1, and a
    // compare-and-swap, minimum or maximum leaves the old value or the
    // operand.
    function kd_ref_span result_span(kd_ref_line state, kd_ref_store atomic, int now,
                                     kd_ref_store chain[$]);
      kd_ref_span  olds;
      kd_ref_span  results;
      int unsigned offset;

      if (atomic.amo != AMO_XCHG) begin
        if (chain.size() >= SPAN_DEPTH || span_budget == 0) begin
          return null;
        end
        span_budget--;
        chain.push_back(atomic);
        olds = old_span(state, atomic, now, chain);
        if (olds == null) begin
          return null;
        end
      end

      results = new();
      offset  = amo_offset(atomic.mask);
      for (int unsigned index = 0; index < LINE_BYTES; index++) begin
        int unsigned       lane;
        logic        [7:0] operand;
        if (!atomic.mask[index]) continue;
        lane    = index - offset;
        operand = atomic.operand[lane*8+:8];
        if (atomic.amo == AMO_XCHG) begin
          results.add(index, operand);
          continue;
        end
        for (int value = 0; value < 256; value++) begin
          logic [7:0] old;
          old = 8'(value);
          if (!olds.has(index, old)) continue;
          case (atomic.amo)
            AMO_ADD: begin
              results.add(index, old + operand);
              if (lane != 0) begin
                results.add(index, old + operand + 8'd1);
              end
            end
            AMO_AND: results.add(index, old & operand);
            AMO_OR:  results.add(index, old | operand);
            AMO_XOR: results.add(index, old ^ operand);
            default: begin
              results.add(index, old);
              results.add(index, operand);
            end
          endcase
        end
      end
      return results;
    endfunction

    // Values the atomic may read, as a device-scope load of its word
    // accepted with it and answered at now. Atomics already on the chain
    // follow this one in that order, so they are not its source.
    function kd_ref_span old_span(kd_ref_line state, kd_ref_store atomic, int now,
                                  kd_ref_store chain[$]);
      kd_ref_span  olds;
      kd_ref_span  inner;
      kd_ref_bound bound;
      kd_ref_view  view;
      int          core;

      olds  = new();
      bound = new();
      core  = atomic.source;
      view  = state.views[core];
      for (int unsigned index = 0; index < LINE_BYTES; index++) begin
        if (!atomic.mask[index]) continue;
        byte_floor(state, view, index, 1'b1, atomic.accepted, atomic.accepted, BEFORE_START, bound);
        foreach (state.stores[position]) begin
          kd_ref_store store;
          bit          on_chain;
          store = state.stores[position];
          if (!candidate(store, index, core, atomic.accepted, now, bound, atomic)) continue;
          if (store.known) begin
            olds.add(index, byte_at(store.data, index));
            continue;
          end
          on_chain = 1'b0;
          foreach (chain[link]) begin
            on_chain |= chain[link] == store;
          end
          if (on_chain) continue;
          inner = result_span(state, store, now, chain);
          if (inner == null) begin
            return null;
          end
          if (inner.values.exists(index)) begin
            if (!olds.values.exists(index)) begin
              olds.values[index] = '0;
            end
            olds.values[index] |= inner.values[index];
          end
        end
      end
      return olds;
    endfunction

    // ------------------------------------------------------------------------
    // Write log
    // ------------------------------------------------------------------------

    function bit precedes_all(kd_ref_store store, kd_ref_store later[$]);
      foreach (later[position]) begin
        if (!store.precedes(later[position])) begin
          return 1'b0;
        end
      end
      return 1'b1;
    endfunction

    // Every written byte must carry a store that is still dirty
    function string axi_write(line_addr_t addr, line_data_t data, byte_mask_t strb, int cycle);
      kd_ref_line        state;
      kd_ref_store       matched      [$];
      logic        [7:0] value;
      string             dirty_values;

      tick(cycle);
      state = line_state(addr);
      for (int unsigned index = 0; index < LINE_BYTES; index++) begin
        if (!strb[index]) continue;
        value = byte_at(data, index);
        matched.delete();
        dirty_values = "";
        for (
            int position = 0; position < state.stores.size() + state.retired.size(); position++
        ) begin
          kd_ref_store store;
          store = (position < state.stores.size()) ? state.stores[position]
                : state.retired[position-state.stores.size()];
          if (!store.dirty[index] || store.accepted >= cycle) continue;
          if (dirty_values.len() < 300) begin
            dirty_values = {
              dirty_values, (dirty_values.len() == 0) ? "" : ", ", store.describe(index)
            };
          end
          if (!holds(state, store, index, value, cycle)) continue;
          matched.push_back(store);
        end

        if (matched.size() == 0) begin
          if (state.last_written[index] != null && byte_at(
                  state.last_written[index].data, index
              ) == value) begin
            return $sformatf(
                "byte %0d = 0x%02h written twice for one store %s",
                index,
                value,
                state.last_written[index].describe(
                    index
                )
            );
          end
          return $sformatf(
              "byte %0d = 0x%02h written with no matching dirty store, dirty {%s}",
              index,
              value,
              dirty_values
          );
        end

        // Older values can never reach memory after this one. When several
        // stores carry the value, only a store known to precede all of them
        // is settled, because the write may belong to any of them.
        foreach (state.stores[position]) begin
          if (precedes_all(state.stores[position], matched)) begin
            state.stores[position].dirty[index] = 1'b0;
          end
        end
        foreach (state.retired[position]) begin
          if (precedes_all(state.retired[position], matched)) begin
            state.retired[position].dirty[index] = 1'b0;
          end
        end
        if (matched.size() == 1) begin
          matched[0].dirty[index]   = 1'b0;
          state.last_written[index] = matched[0];
        end
      end
      return "";
    endfunction

    // ------------------------------------------------------------------------
    // Failed writes and releases
    // ------------------------------------------------------------------------

    // Memory keeps its old bytes when a write fails, while the L2 has already
    // cleaned them. Those old bytes become legal again from this cycle, until
    // a later store is known to be performed.
    function void write_lost(line_addr_t addr, byte_mask_t strb, int cycle);
      kd_ref_line  state;
      kd_ref_store copy;
      tick(cycle);
      state          = line_state(addr);
      copy           = new(HOST, cycle, cycle, strb, memory.read(addr), 1'b0);
      copy.lost_copy = 1'b1;
      state.stores.push_back(copy);
      for (int unsigned index = 0; index < LINE_BYTES; index++) begin
        if (strb[index]) begin
          state.lost_at[index] = cycle;
          lost_bytes++;
        end
      end
    endfunction

    // Memory must hold the store's value or that of a write not known to
    // precede it. Bytes that a failed write covered after the store was
    // accepted are excused. A byte that is neither live nor dirty has been
    // replaced by a later write, whose record pruning may have deleted, so
    // it is not checked.
    function string memory_holds(kd_ref_line state, kd_ref_store store);
      line_data_t contents;
      bit         later;
      contents = memory.read(state.addr);
      for (int unsigned index = 0; index < LINE_BYTES; index++) begin
        if (!store.mask[index] || !(store.live[index] || store.dirty[index])) continue;
        if (byte_at(contents, index) == byte_at(store.data, index)) continue;
        if (state.lost_at[index] >= store.accepted) continue;
        later = 1'b0;
        for (
            int position = 0; position < state.stores.size() + state.retired.size(); position++
        ) begin
          kd_ref_store other;
          other = (position < state.stores.size()) ? state.stores[position]
                : state.retired[position-state.stores.size()];
          if (other == store || other.lost_copy || !other.mask[index]) continue;
          if (other.precedes(store)) continue;
          if (holds(state, other, index, byte_at(contents, index), latest + 1)) begin
            later = 1'b1;
            break;
          end
        end
        if (!later) begin
          return $sformatf(
              "line 0x%09h byte %0d is 0x%02h in memory, expected %s or a later write",
              state.addr,
              index,
              byte_at(
                  contents, index
              ),
              store.describe(
                  index
              )
          );
        end
      end
      return "";
    endfunction

    // At the response of a system release of core, accepted at accepted
    function string release_check(int core, int accepted);
      kd_ref_store kept     [$];
      line_addr_t  kept_line[$];
      string       verdict;
      verdict = "";
      foreach (awaiting[position]) begin
        kd_ref_store store;
        store = awaiting[position];
        if (verdict == "" && ((store.source == core && store.accepted < accepted)
            || store.performed < accepted)) begin
          verdict = memory_holds(line_state(awaiting_line[position]), store);
          if (verdict == "") begin
            store.awaiting = 1'b0;
            release_bytes += $countones(store.mask);
            continue;
          end
        end
        kept.push_back(store);
        kept_line.push_back(awaiting_line[position]);
      end
      awaiting      = kept;
      awaiting_line = kept_line;
      return verdict;
    endfunction

    // After a flush-all or invalidate-all started at cycle, for every store
    // answered before it. Stores that no core can read and that are clean
    // have been overwritten already.
    function string flush_check(int cycle);
      string verdict;
      foreach (lines[addr]) begin
        kd_ref_line state;
        state = lines[addr];
        for (
            int position = 0; position < state.stores.size() + state.retired.size(); position++
        ) begin
          kd_ref_store store;
          store = (position < state.stores.size()) ? state.stores[position]
                : state.retired[position-state.stores.size()];
          if (store.source == HOST || store.performed >= cycle) continue;
          if (store.live == '0 && store.dirty == '0 && !store.awaiting) continue;
          verdict = memory_holds(state, store);
          if (verdict != "") begin
            return verdict;
          end
        end
      end
      return "";
    endfunction

    // ------------------------------------------------------------------------
    // History pruning
    // ------------------------------------------------------------------------

    // A store byte is dropped once every core's weakest floor excludes it
    function void prune(kd_ref_line state, int now);
      kd_ref_floor floors [CORES];
      kd_ref_store kept   [    $];
      kd_ref_store retired[    $];

      state.checks = 0;
      foreach (cores[core]) begin
        kd_ref_view view;
        int         window;
        view         = state.views[core];
        window       = cores[core].weakest_floor();
        floors[core] = new();
        if (view != null) begin
          view.settle(cores[core].oldest());
          floors[core].time_floor  = view.own.time_floor;
          floors[core].order_floor = view.own.order_floor;
        end
        foreach (state.stores[position]) begin
          kd_ref_store store;
          store = state.stores[position];
          if (store.lost_copy) continue;
          for (int unsigned index = 0; index < LINE_BYTES; index++) begin
            if (store.mask[index] && store.performed < window) begin
              floors[core].raise(index, store.accepted, store.source);
            end
          end
        end
      end

      foreach (state.stores[position]) begin
        kd_ref_store store;
        store = state.stores[position];
        for (int unsigned index = 0; index < LINE_BYTES; index++) begin
          if (store.live[index]) begin
            bit dead;
            dead = 1'b1;
            foreach (floors[core]) begin
              if (!floors[core].excludes(store, index)) begin
                dead = 1'b0;
                break;
              end
            end
            if (dead) begin
              store.live[index] = 1'b0;
            end
          end
        end
      end

      // A dirty byte expires once a store it precedes has been performed for
      // longer than the window
      for (int unsigned index = 0; index < LINE_BYTES; index++) begin
        int settled;
        settled = BEFORE_START;
        for (
            int position = 0; position < state.stores.size() + state.retired.size(); position++
        ) begin
          kd_ref_store later;
          later = (position < state.stores.size()) ? state.stores[position]
                : state.retired[position-state.stores.size()];
          if (later.mask[index] && later.performed != NEVER && !later.lost_copy
              && later.performed + DIRTY_WINDOW < now) begin
            settled = max(settled, later.accepted);
          end
        end
        foreach (state.stores[position]) begin
          if (state.stores[position].performed < settled) begin
            state.stores[position].dirty[index] = 1'b0;
          end
        end
        foreach (state.retired[position]) begin
          if (state.retired[position].performed < settled) begin
            state.retired[position].dirty[index] = 1'b0;
          end
        end
      end

      foreach (state.stores[position]) begin
        kd_ref_store store;
        store = state.stores[position];
        if (store.live != '0) begin
          kept.push_back(store);
        end else if (store.dirty != '0 || store.awaiting || explains(state, store)) begin
          retired.push_back(store);
        end
      end
      foreach (state.retired[position]) begin
        kd_ref_store store;
        store = state.retired[position];
        if (store.dirty != '0 || store.awaiting || explains(state, store)) begin
          retired.push_back(store);
        end
      end
      state.stores  = kept;
      state.retired = retired;
    endfunction

    // Keep a clean record that may be the later write behind memory's value
    // for a byte of another store. An atomic accepted before the store it
    // read was performed is not known to follow it, so that store stays dirty
    // after the atomic's write-back.
    function bit explains(kd_ref_line state, kd_ref_store later);
      if (later.lost_copy) begin
        return 1'b0;
      end
      for (
          int position = 0; position < state.stores.size() + state.retired.size(); position++
      ) begin
        kd_ref_store older;
        older = (position < state.stores.size()) ? state.stores[position]
              : state.retired[position-state.stores.size()];
        if (older == later || older.source == HOST || later.precedes(older)) continue;
        if ((later.mask & (older.live | older.dirty)) != '0) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

  endclass

endpackage

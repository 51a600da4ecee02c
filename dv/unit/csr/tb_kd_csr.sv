// ============================================================================
// tb_kd_csr.sv
// Self-checking testbench of the APB register block
// ============================================================================

`timescale 1ns / 1ps

module tb_kd_csr;
  import kd_pkg::*;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------

  localparam int unsigned HalfPeriod = 5;
  localparam longint WatchdogCycles = 400_000;
  localparam int unsigned ApbTimeout = 16;
  localparam int unsigned EventLatency = 4;
  localparam int unsigned ErrorLatency = 8;
  localparam int unsigned SettleCycles = 12;
  localparam int unsigned BusyClearMax = 3;
  localparam int unsigned InvalClearMax = 3;
  localparam int unsigned InitLatency = 2;
  localparam int unsigned PulseLatency = 2;
  localparam int unsigned PortLatency = 2;
  localparam int unsigned CommandTimeout = 4_000;
  localparam int unsigned HistoryDepth = 64;
  localparam int unsigned FailPrintLimit = 40;
  localparam int unsigned FieldW = JOURNAL_W + 1;
  localparam int unsigned PerSlice = 4;
  localparam int unsigned Counters = 3 + PerSlice * SLICES;
  localparam int unsigned RelCount = 0;
  localparam int unsigned RelTotal = 1;
  localparam int unsigned RelMax = 2;
  localparam longint WordSpan = 64'h1_0000_0000;
  localparam longint CounterSpan = 64'h1_0000_0000_0000;
  localparam logic [31:0] LatencyMax = 32'hffff_ffff;
  localparam logic [31:0] JournalReset = 32'(JOURNAL_DEPTH);

  // Register offsets
  localparam logic [31:0] IdValue = 32'h4b44_0100;
  localparam logic [APB_ADDR_W-1:0] RegId = 12'h000;
  localparam logic [APB_ADDR_W-1:0] RegCtrl = 12'h004;
  localparam logic [APB_ADDR_W-1:0] RegStatus = 12'h008;
  localparam logic [APB_ADDR_W-1:0] RegJournalLimit = 12'h010;
  localparam logic [APB_ADDR_W-1:0] RegJournalWatermark = 12'h014;
  localparam logic [APB_ADDR_W-1:0] RegErrStatus = 12'h020;
  localparam logic [APB_ADDR_W-1:0] RegErrAddrLo = 12'h024;
  localparam logic [APB_ADDR_W-1:0] RegErrAddrHi = 12'h028;
  localparam logic [APB_ADDR_W-1:0] RegIrqEnable = 12'h02c;
  localparam logic [APB_ADDR_W-1:0] RegRelCount = 12'h040;
  localparam logic [APB_ADDR_W-1:0] RegSliceBase = 12'h100;
  localparam logic [APB_ADDR_W-1:0] SliceStride = 12'h020;
  localparam logic [APB_ADDR_W-1:0] SliceHits = 12'h000;
  localparam logic [APB_ADDR_W-1:0] SliceMisses = 12'h008;
  localparam logic [APB_ADDR_W-1:0] SliceWritebacks = 12'h010;
  localparam logic [APB_ADDR_W-1:0] SliceAdvances = 12'h018;

  // --------------------------------------------------------------------------
  // Design under test
  // --------------------------------------------------------------------------

  logic                  clk = 1'b0;
  logic                  rst_n = 1'b1;
  kd_apb_req_t           apb_req;
  kd_apb_rsp_t           apb_rsp;
  logic                  irq;
  logic                  init_done;
  journal_count_t        journal_limit;
  journal_count_t        journal_watermark;
  logic                  flush_req;
  logic                  inval_req;
  logic                  walk_busy         [SLICES];
  logic                  inval_all;
  logic                  stat_hit          [SLICES];
  logic                  stat_miss         [SLICES];
  logic                  stat_wb           [SLICES];
  logic                  stat_advance      [SLICES];
  logic                  err_valid         [SLICES];
  kd_err_e               err_kind          [SLICES];
  paddr_t                err_addr          [SLICES];
  logic                  rel_done          [ CORES];
  logic           [31:0] rel_cycles        [ CORES];

  kd_csr u_dut (
    .clk_i              (clk),
    .rst_ni             (rst_n),
    .apb_i              (apb_req),
    .apb_o              (apb_rsp),
    .irq_o              (irq),
    .init_done_i        (init_done),
    .journal_limit_o    (journal_limit),
    .journal_watermark_o(journal_watermark),
    .flush_req_o        (flush_req),
    .inval_req_o        (inval_req),
    .walk_busy_i        (walk_busy),
    .inval_all_o        (inval_all),
    .stat_hit_i         (stat_hit),
    .stat_miss_i        (stat_miss),
    .stat_wb_i          (stat_wb),
    .stat_advance_i     (stat_advance),
    .err_valid_i        (err_valid),
    .err_kind_i         (err_kind),
    .err_addr_i         (err_addr),
    .rel_done_i         (rel_done),
    .rel_cycles_i       (rel_cycles)
  );

  // --------------------------------------------------------------------------
  // Clock, cycle count and watchdog
  // --------------------------------------------------------------------------

  // Inputs are driven at the falling edge and outputs sampled 1 ns later, so
  // a read in cycle r sees the state left by rising edge r.
  longint cycle = 0;

  always #HalfPeriod clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
    end
  end

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------

  int unsigned checks = 0;
  int unsigned failures = 0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      failures++;
      if (failures <= FailPrintLimit) begin
        $display("FAIL cycle %0d: %s", cycle, what);
      end
    end
  endfunction

  function automatic void check_word(logic [31:0] seen, logic [31:0] expected, string what);
    check(seen === expected, $sformatf("%s: expected 0x%08h, seen 0x%08h", what, expected, seen));
  endfunction

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------

  logic [APB_ADDR_W-1:0] mapped_list[$];

  function automatic logic [APB_ADDR_W-1:0] counter_addr(int unsigned index);
    /*verilator no_inline_task*/
    logic [APB_ADDR_W-1:0] slice_block;
    if (index < 3) begin
      return RegRelCount + APB_ADDR_W'(8 * index);
    end
    slice_block = RegSliceBase + APB_ADDR_W'((index - 3) / PerSlice) * SliceStride;
    case ((index - 3) % PerSlice)
      0:       return slice_block + SliceHits;
      1:       return slice_block + SliceMisses;
      2:       return slice_block + SliceWritebacks;
      default: return slice_block + SliceAdvances;
    endcase
  endfunction

  function automatic string counter_name(int unsigned index);
    /*verilator no_inline_task*/
    case (index)
      RelCount: return "REL_COUNT";
      RelTotal: return "REL_TOTAL";
      RelMax:   return "REL_MAX";
      default: begin
        case ((index - 3) % PerSlice)
          0:       return $sformatf("HITS(%0d)", (index - 3) / PerSlice);
          1:       return $sformatf("MISSES(%0d)", (index - 3) / PerSlice);
          2:       return $sformatf("WRITEBACKS(%0d)", (index - 3) / PerSlice);
          default: return $sformatf("ADVANCES(%0d)", (index - 3) / PerSlice);
        endcase
      end
    endcase
  endfunction

  function automatic void build_map();
    mapped_list = '{
        RegId,
        RegCtrl,
        RegStatus,
        RegJournalLimit,
        RegJournalWatermark,
        RegErrStatus,
        RegErrAddrLo,
        RegErrAddrHi,
        RegIrqEnable
    };
    for (int unsigned index = 0; index < Counters; index++) begin
      mapped_list.push_back(counter_addr(index));
      mapped_list.push_back(counter_addr(index) + 4);
    end
  endfunction

  function automatic bit is_mapped(logic [APB_ADDR_W-1:0] addr);
    foreach (mapped_list[i]) begin
      if (mapped_list[i] == addr) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Counter index and word of an address, or -1
  function automatic int counter_of(logic [APB_ADDR_W-1:0] addr, output bit high);
    /*verilator no_inline_task*/
    logic [APB_ADDR_W-1:0] offset;
    high = addr[2];
    if (addr[1:0] != 2'b00) return -1;
    if (addr >= RegRelCount && addr < RegRelCount + 24) return int'((addr - RegRelCount) >> 3);
    if (addr < RegSliceBase || addr >= RegSliceBase + APB_ADDR_W'(SLICES) * SliceStride) return -1;
    offset = (addr - RegSliceBase) & (SliceStride - 1);
    if (offset >= SliceAdvances + 8) return -1;
    return 3 + PerSlice * int'((addr - RegSliceBase) >> $clog2(SliceStride)) + int'(offset >> 3);
  endfunction

  function automatic string reg_name(logic [APB_ADDR_W-1:0] addr);
    /*verilator no_inline_task*/
    int index;
    bit high;
    case (addr)
      RegId:               return "ID";
      RegCtrl:             return "CTRL";
      RegStatus:           return "STATUS";
      RegJournalLimit:     return "JOURNAL_LIMIT";
      RegJournalWatermark: return "JOURNAL_WATERMARK";
      RegErrStatus:        return "ERR_STATUS";
      RegErrAddrLo:        return "ERR_ADDR_LO";
      RegErrAddrHi:        return "ERR_ADDR_HI";
      RegIrqEnable:        return "IRQ_ENABLE";
      default: begin
        index = counter_of(addr, high);
        if (index < 0) return $sformatf("unmapped 0x%03h", addr);
        return {counter_name(index), high ? "_HI" : "_LO"};
      end
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Counter model
  // --------------------------------------------------------------------------

  // Each counter keeps two running sums (or maxima for REL_MAX). The upper one
  // takes every event that may be counted, the lower one only those that must
  // be, so a read in cycle r lies between lower(r - 4) and upper(r - 1).
  longint        cycle_step   [Counters];
  longint        step_ring    [Counters] [HistoryDepth];
  longint        upper_ring   [Counters] [HistoryDepth];
  longint        lower_ring   [Counters] [HistoryDepth];
  longint        upper_run    [Counters];
  longint        lower_run    [Counters];
  longint        lower_from   [Counters];
  longint        clear_cycle  [Counters];
  longint        copy_lower   [Counters];
  longint        copy_upper   [Counters];
  logic   [31:0] copy_low_word[Counters];

  function automatic longint combine(int unsigned index, longint left, longint right);
    if (index == RelMax) return (left > right) ? left : right;
    return left + right;
  endfunction

  function automatic int unsigned slot(longint at);
    return int'(at % HistoryDepth);
  endfunction

  function automatic void counter_step(longint at);
    for (int unsigned index = 0; index < Counters; index++) begin
      step_ring[index][slot(at)] = cycle_step[index];
      upper_run[index]           = combine(index, upper_run[index], cycle_step[index]);
      if (at >= lower_from[index]) begin
        lower_run[index] = combine(index, lower_run[index], cycle_step[index]);
      end
      upper_ring[index][slot(at)] = upper_run[index];
      lower_ring[index][slot(at)] = lower_run[index];
    end
  endfunction

  // Events within EventLatency cycles either side of the clear are optional
  function automatic void counter_clear(int unsigned index, longint at);
    longint kept;
    kept = 0;
    for (longint past = at - EventLatency; past <= at; past++) begin
      if (past >= 0) kept = combine(index, kept, step_ring[index][slot(past)]);
    end
    upper_run[index]            = kept;
    lower_run[index]            = 0;
    lower_from[index]           = at + EventLatency + 1;
    clear_cycle[index]          = at;
    upper_ring[index][slot(at)] = kept;
    lower_ring[index][slot(at)] = 0;
    copy_lower[index]           = 0;
    copy_upper[index]           = 0;
    copy_low_word[index]        = '0;
  endfunction

  function automatic void counter_reset(longint at);
    for (int unsigned index = 0; index < Counters; index++) begin
      for (int unsigned past = 0; past < HistoryDepth; past++) begin
        step_ring[index][past]  = 0;
        upper_ring[index][past] = 0;
        lower_ring[index][past] = 0;
      end
      upper_run[index]     = 0;
      lower_run[index]     = 0;
      lower_from[index]    = at + 1;
      clear_cycle[index]   = at;
      copy_lower[index]    = 0;
      copy_upper[index]    = 0;
      copy_low_word[index] = '0;
    end
  endfunction

  function automatic void counter_bounds(int unsigned index, longint at, output longint lower,
                                         output longint upper);
    upper = upper_ring[index][slot(at-1)];
    lower = 0;
    if (at - EventLatency >= clear_cycle[index]) begin
      lower = lower_ring[index][slot(at-EventLatency)];
    end
  endfunction

  function automatic bit in_window(longint value, longint lower, longint upper, longint span);
    /*verilator no_inline_task*/
    longint offset;
    offset = (value - lower) % span;
    if (offset < 0) offset += span;
    return offset <= upper - lower;
  endfunction

  function automatic void judge_counter(int unsigned index, bit high, longint at,
                                        logic [31:0] data);
    longint lower;
    longint upper;
    longint value;
    if (!high) begin
      counter_bounds(index, at, lower, upper);
      check(in_window(longint'(data), lower, upper, WordSpan), $sformatf(
            "read %s_LO: expected low word of %0d..%0d, seen 0x%08h",
            counter_name(
                index
            ),
            lower,
            upper,
            data
            ));
      copy_lower[index]    = lower;
      copy_upper[index]    = upper;
      copy_low_word[index] = data;
    end else begin
      value = {data[15:0], copy_low_word[index]};
      check(data[31:16] == '0 && in_window(value, copy_lower[index], copy_upper[index], CounterSpan
            ), $sformatf(
            "read %s_HI after low word 0x%08h: expected bits 47:32 of %0d..%0d, seen 0x%08h",
            counter_name(
                index
            ),
            copy_low_word[index],
            copy_lower[index],
            copy_upper[index],
            data
            ));
    end
  endfunction

  // Exact count, valid only when no event is in flight
  function automatic longint counter_value(int unsigned index);
    return upper_run[index] % CounterSpan;
  endfunction

  // --------------------------------------------------------------------------
  // Error log model
  // --------------------------------------------------------------------------

  typedef struct {
    longint      at;
    bit          clear;
    int unsigned slice;
    kd_err_e     kind;
    paddr_t      addr;
    logic [3:0]  mask;
  } err_event_t;

  err_event_t       err_log         [$];
  logic       [3:0] irq_enable_m;
  longint           last_err_cycle;
  longint           last_irq_change;

  // Clears go ahead of errors of their own cycle
  function automatic void err_log_clear(longint at, logic [3:0] mask);
    err_event_t item;
    int         position;
    item     = '{at: at, clear: 1'b1, slice: 0, kind: ERR_RRESP, addr: '0, mask: mask};
    position = err_log.size();
    while (position > 0 && err_log[position-1].at >= at) position--;
    err_log.insert(position, item);
  endfunction

  function automatic void err_state(output logic [3:0] status, output paddr_t addr,
                                    output logic [2:0] kind);
    status = '0;
    addr   = '0;
    kind   = '0;
    foreach (err_log[i]) begin
      if (err_log[i].clear) begin
        status &= ~err_log[i].mask;
      end else begin
        if (status == '0) begin
          addr = {err_log[i].addr[PADDR_W-1:OFFSET_W], OFFSET_W'(0)};
          kind = err_log[i].kind;
        end
        status[err_log[i].kind] = 1'b1;
      end
    end
  endfunction

  function automatic logic irq_expected();
    logic   [3:0] status;
    paddr_t       addr;
    logic   [2:0] kind;
    err_state(status, addr, kind);
    return |(status & irq_enable_m);
  endfunction

  function automatic bit err_settled(longint at);
    return at > last_err_cycle + ErrorLatency;
  endfunction

  function automatic bit irq_settled(longint at);
    return at > last_irq_change + ErrorLatency + 1;
  endfunction

  // --------------------------------------------------------------------------
  // Command, walk and initialization model
  // --------------------------------------------------------------------------

  typedef enum int {
    CmdNone,
    CmdFlush,
    CmdInval
  } command_e;

  command_e           command;
  longint             command_cycle;
  longint             pulse_cycle;
  longint             walk_fall_cycle;
  longint             inval_all_cycle;
  longint             init_rise_cycle;
  int unsigned        flush_pulses;
  int unsigned        inval_pulses;
  int unsigned        inval_all_pulses;
  int unsigned        flush_expected;
  int unsigned        inval_expected;
  int unsigned        inval_all_expected;
  int unsigned        walk_length         [SLICES];
  int unsigned        walk_min = 1;
  int unsigned        walk_max = 40;
  int unsigned        init_length = 40;
  logic        [31:0] journal_limit_m;
  logic        [31:0] journal_watermark_m;
  int unsigned        reset_count = 0;

  // Value and must-match mask of STATUS for a read in cycle at
  function automatic void status_expect(longint at, output logic [31:0] value,
                                        output logic [31:0] care);
    value = '0;
    care  = '1;
    if (init_rise_cycle < 0 || at < init_rise_cycle) value[2] = 1'b1;
    else if (at < init_rise_cycle + InitLatency) care[2] = 1'b0;
    if (command == CmdFlush) begin
      if (walk_fall_cycle <= command_cycle || at <= walk_fall_cycle) value[0] = 1'b1;
      else if (at < walk_fall_cycle + BusyClearMax) care[0] = 1'b0;
    end
    if (command == CmdInval) begin
      if (inval_all_cycle <= command_cycle || at <= inval_all_cycle) value[1] = 1'b1;
      else if (at < inval_all_cycle + InvalClearMax) care[1] = 1'b0;
    end
  endfunction

  // 0 idle, 1 busy, 2 either
  function automatic int busy_state(longint at);
    logic [31:0] value;
    logic [31:0] care;
    status_expect(at, value, care);
    if (|(value & care)) return 1;
    if (care[2:0] == 3'b111) return 0;
    return 2;
  endfunction

  // STATUS for a write issued now is known if it is idle, or if a walk or the
  // tag initialization has more than three cycles to run. Any other state may
  // change at this falling edge before the model sees it.
  function automatic bit command_safe();
    int unsigned longest;
    longest = 0;
    for (int unsigned s = 0; s < SLICES; s++) begin
      if (walk_busy[s] && walk_left[s] > longest) longest = walk_left[s];
    end
    if (busy_state(cycle + 1) == 0) return 1'b1;
    if (!init_done && init_count + 3 < init_length) return 1'b1;
    return command != CmdNone && walk_running && longest > 3;
  endfunction

  function automatic void command_write(logic [31:0] data, longint at);
    int state;
    state = busy_state(at);
    check(state != 2, $sformatf("testbench wrote CTRL 0x%08h while STATUS was unsettled", data));
    if (state != 0 || data[1:0] == 2'b00) return;
    command         = data[1] ? CmdInval : CmdFlush;
    command_cycle   = at;
    walk_fall_cycle = -1;
    inval_all_cycle = -1;
    if (data[1]) begin
      inval_expected++;
      inval_all_expected++;
    end else begin
      flush_expected++;
    end
  endfunction

  // Slice walk: busy from the cycle after the request for walk_length cycles
  logic        walk_request = 1'b0;
  bit          walk_running = 1'b0;
  int unsigned walk_left           [SLICES];

  always begin
    @(negedge clk);
    if (!rst_n) begin
      for (int unsigned s = 0; s < SLICES; s++) walk_busy[s] = 1'b0;
      walk_request = 1'b0;
      walk_running = 1'b0;
    end else begin
      for (int unsigned s = 0; s < SLICES; s++) begin
        if (walk_busy[s]) begin
          if (walk_left[s] <= 1) walk_busy[s] = 1'b0;
          else walk_left[s]--;
        end
      end
      if (walk_request) begin
        for (int unsigned s = 0; s < SLICES; s++) begin
          walk_busy[s] = 1'b1;
          walk_left[s] = (walk_length[s] != 0) ? walk_length[s] :
              $urandom_range(walk_max, walk_min);
        end
        walk_request = 1'b0;
        walk_running = 1'b1;
      end else if (walk_running) begin
        walk_running = 1'b0;
        for (int unsigned s = 0; s < SLICES; s++) walk_running |= walk_busy[s];
        if (!walk_running) walk_fall_cycle = cycle;
      end
    end
    #1;
    if (rst_n && (flush_req || inval_req)) begin
      walk_request = 1'b1;
      pulse_cycle  = cycle;
    end
  end

  // Tag initialization of the slices after reset
  int unsigned init_count;

  always begin
    @(negedge clk);
    if (!rst_n) begin
      init_done  = 1'b0;
      init_count = 0;
    end else if (!init_done) begin
      if (init_count >= init_length) begin
        init_done       = 1'b1;
        init_rise_cycle = cycle;
      end else begin
        init_count++;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Output monitor
  // --------------------------------------------------------------------------

  logic flush_req_q = 1'b0;
  logic inval_req_q = 1'b0;
  logic inval_all_q = 1'b0;

  always begin
    @(negedge clk);
    #1;
    if (!rst_n) begin
      check(!apb_rsp.pready && !irq && !flush_req && !inval_req && !inval_all, $sformatf(
            "in reset: PREADY %b irq_o %b flush_req_o %b inval_req_o %b inval_all_o %b",
            apb_rsp.pready,
            irq,
            flush_req,
            inval_req,
            inval_all
            ));
    end else begin
      if (flush_req) flush_pulses++;
      if (inval_req) inval_pulses++;
      if (inval_all) begin
        inval_all_pulses++;
        inval_all_cycle = cycle;
      end
      if (flush_req || inval_req || inval_all) begin
        check(
            !(flush_req && flush_req_q) && !(inval_req && inval_req_q) &&
              !(inval_all && inval_all_q) && !(flush_req && inval_req),
            $sformatf(
            "command pulses: flush_req_o %b inval_req_o %b inval_all_o %b, %s",
            flush_req,
            inval_req,
            inval_all,
            "expected single-cycle pulses of one kind"
            ));
      end
    end
    flush_req_q = flush_req;
    inval_req_q = inval_req;
    inval_all_q = inval_all;
  end

  // --------------------------------------------------------------------------
  // Counter events
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic [CORES-1:0]       done;
    logic [CORES-1:0][31:0] cycles;
  } rel_plan_t;

  rel_plan_t   rel_plan      [$];
  int unsigned stat_rate = 0;
  int unsigned rel_rate = 0;
  int unsigned rel_mode = 0;

  function automatic logic [31:0] pick_latency();
    case (rel_mode)
      1:       return $urandom();
      2:       return LatencyMax;
      3:       return ($urandom_range(9) == 0) ? $urandom() : $urandom_range(2000, 1);
      4:       return $urandom_range(40, 1);
      default: return $urandom_range(2000, 1);
    endcase
  endfunction

  always begin
    rel_plan_t plan;
    @(negedge clk);
    for (int unsigned index = 0; index < Counters; index++) cycle_step[index] = 0;
    if (!rst_n) begin
      for (int unsigned s = 0; s < SLICES; s++) begin
        stat_hit[s]     = 1'b0;
        stat_miss[s]    = 1'b0;
        stat_wb[s]      = 1'b0;
        stat_advance[s] = 1'b0;
      end
      for (int unsigned c = 0; c < CORES; c++) begin
        rel_done[c]   = 1'b0;
        rel_cycles[c] = '0;
      end
    end else begin
      for (int unsigned s = 0; s < SLICES; s++) begin
        stat_hit[s]                = $urandom_range(99) < stat_rate;
        stat_miss[s]               = $urandom_range(99) < stat_rate;
        stat_wb[s]                 = $urandom_range(99) < stat_rate;
        stat_advance[s]            = $urandom_range(99) < stat_rate;
        cycle_step[3+PerSlice*s]   = longint'(stat_hit[s]);
        cycle_step[3+PerSlice*s+1] = longint'(stat_miss[s]);
        cycle_step[3+PerSlice*s+2] = longint'(stat_wb[s]);
        cycle_step[3+PerSlice*s+3] = longint'(stat_advance[s]);
      end
      if (rel_plan.size() > 0) begin
        plan = rel_plan.pop_front();
      end else begin
        for (int unsigned c = 0; c < CORES; c++) begin
          plan.done[c]   = $urandom_range(99) < rel_rate;
          plan.cycles[c] = pick_latency();
        end
      end
      for (int unsigned c = 0; c < CORES; c++) begin
        rel_done[c]   = plan.done[c];
        rel_cycles[c] = plan.done[c] ? plan.cycles[c] : $urandom();
        if (plan.done[c]) begin
          cycle_step[RelCount] += 1;
          cycle_step[RelTotal] += longint'({32'b0, plan.cycles[c]});
          cycle_step[RelMax] =
              combine(RelMax, cycle_step[RelMax], longint'({32'b0, plan.cycles[c]}));
        end
      end
    end
    #2;
    counter_step(cycle);
  end

  // --------------------------------------------------------------------------
  // Error events
  // --------------------------------------------------------------------------

  logic                 stage_fire = 1'b0;
  logic    [SLICES-1:0] stage_mask;
  kd_err_e              stage_kind        [SLICES];
  paddr_t               stage_addr        [SLICES];

  always begin
    err_event_t item;
    @(negedge clk);
    for (int unsigned s = 0; s < SLICES; s++) begin
      if (rst_n && stage_fire && stage_mask[s]) begin
        err_valid[s] = 1'b1;
        err_kind[s] = stage_kind[s];
        err_addr[s] = stage_addr[s];
        item = '{
            at: cycle,
            clear: 1'b0,
            slice: s,
            kind: stage_kind[s],
            addr: stage_addr[s],
            mask: '0
        };
        err_log.push_back(item);
        last_err_cycle  = cycle;
        last_irq_change = cycle;
      end else begin
        err_valid[s] = 1'b0;
        err_kind[s]  = kd_err_e'($urandom_range(ERR_KINDS - 1));
        err_addr[s]  = paddr_t'({$urandom(), $urandom()});
      end
    end
    stage_fire = 1'b0;
  end

  function automatic paddr_t random_line();
    return paddr_t'({$urandom(), $urandom()}) & ~paddr_t'(LINE_BYTES - 1);
  endfunction

  // Call at a falling edge, the errors are driven in the next cycle
  task automatic fire_errors(logic [SLICES-1:0] mask);
    #1;
    stage_mask = mask;
    stage_fire = 1'b1;
    @(negedge clk);
  endtask

  task automatic fire_one_error(int unsigned slice, kd_err_e kind, paddr_t addr);
    stage_kind[slice] = kind;
    stage_addr[slice] = addr;
    fire_errors(SLICES'(1) << slice);
  endtask

  // --------------------------------------------------------------------------
  // APB driver
  // --------------------------------------------------------------------------

  logic   [31:0] apb_rdata;
  logic          apb_slverr;
  bit            apb_aborted;
  longint        apb_cycle;

  task automatic apb_idle();
    apb_req.psel    = 1'b0;
    apb_req.penable = 1'b0;
    apb_req.pwrite  = 1'($urandom());
    apb_req.paddr   = APB_ADDR_W'($urandom());
    apb_req.pwdata  = $urandom();
    apb_req.pstrb   = 4'($urandom());
    apb_req.pprot   = 3'($urandom());
  endtask

  // Starts at a falling edge and returns at the falling edge after the access
  task automatic apb_transfer(logic write, logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
    int unsigned waits;
    int unsigned resets;
    resets          = reset_count;
    apb_aborted     = 1'b0;
    apb_req.psel    = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite  = write;
    apb_req.paddr   = addr;
    apb_req.pwdata  = data;
    apb_req.pstrb   = 4'($urandom());
    apb_req.pprot   = 3'($urandom());
    @(negedge clk);
    apb_req.penable = 1'b1;
    waits           = 0;
    forever begin
      #1;
      if (!rst_n || reset_count != resets) begin
        apb_aborted = 1'b1;
        break;
      end
      if (waits == 0) begin
        check(apb_rsp.pready, $sformatf(
              "%s %s: PREADY low in the access phase", write ? "write" : "read", reg_name(addr)));
      end
      if (apb_rsp.pready) break;
      waits++;
      if (waits > ApbTimeout) begin
        check(1'b0, $sformatf("%s: no PREADY in %0d cycles", reg_name(addr), ApbTimeout));
        apb_aborted = 1'b1;
        break;
      end
      @(negedge clk);
    end
    apb_cycle  = cycle;
    apb_rdata  = apb_rsp.prdata;
    apb_slverr = apb_rsp.pslverr;
    @(negedge clk);
    if (reset_count != resets) apb_aborted = 1'b1;
    apb_idle();
  endtask

  // --------------------------------------------------------------------------
  // Register access with checks
  // --------------------------------------------------------------------------

  function automatic logic [31:0] journal_clamp(logic [31:0] data);
    /*verilator no_inline_task*/
    logic [31:0] field;
    field = 32'(data[FieldW-1:0]);
    return (field > JournalReset) ? JournalReset : field;
  endfunction

  function automatic void judge_read(logic [APB_ADDR_W-1:0] addr, longint at, logic [31:0] data);
    logic   [31:0] value;
    logic   [31:0] care;
    logic   [ 3:0] status;
    paddr_t        err_line;
    logic   [ 2:0] kind;
    int            index;
    bit            high;
    err_state(status, err_line, kind);
    case (addr)
      RegId: check_word(data, IdValue, "read ID");
      RegCtrl: check_word(data, '0, "read CTRL");
      RegJournalLimit: check_word(data, journal_limit_m, "read JOURNAL_LIMIT");
      RegJournalWatermark: check_word(data, journal_watermark_m, "read JOURNAL_WATERMARK");
      RegIrqEnable: check_word(data, 32'(irq_enable_m), "read IRQ_ENABLE");
      RegStatus: begin
        status_expect(at, value, care);
        check((data & care) === (value & care), $sformatf(
              "read STATUS: expected 0x%08h under mask 0x%08h, seen 0x%08h", value, care, data));
      end
      RegErrStatus: if (err_settled(at)) check_word(data, 32'(status), "read ERR_STATUS");
      RegErrAddrLo: if (err_settled(at)) check_word(data, err_line[31:0], "read ERR_ADDR_LO");
      RegErrAddrHi: begin
        if (err_settled(at)) begin
          check_word(data, {21'b0, kind, err_line[PADDR_W-1:32]}, "read ERR_ADDR_HI");
        end
      end
      default: begin
        index = counter_of(addr, high);
        judge_counter(index, high, at, data);
      end
    endcase
  endfunction

  task automatic serve_read(logic [APB_ADDR_W-1:0] addr);
    bit mapped;
    apb_transfer(1'b0, addr, $urandom());
    if (apb_aborted) return;
    mapped = is_mapped(addr);
    check(apb_slverr == !mapped, $sformatf(
          "read %s: expected PSLVERR %b, seen %b", reg_name(addr), !mapped, apb_slverr));
    if (!mapped) check_word(apb_rdata, '0, $sformatf("read %s", reg_name(addr)));
    // The slave takes a read in the cycle before the transfer ends
    else
      judge_read(addr, apb_cycle - 1, apb_rdata);
  endtask

  task automatic serve_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
    int index;
    bit high;
    bit mapped;
    apb_transfer(1'b1, addr, data);
    if (apb_aborted) return;
    mapped = is_mapped(addr);
    check(apb_slverr == !mapped, $sformatf(
          "write %s: expected PSLVERR %b, seen %b", reg_name(addr), !mapped, apb_slverr));
    case (addr)
      RegCtrl:             command_write(data, apb_cycle);
      RegJournalLimit:     journal_limit_m = journal_clamp(data);
      RegJournalWatermark: journal_watermark_m = journal_clamp(data);
      RegErrStatus: begin
        if (data[3:0] != '0) begin
          err_log_clear(apb_cycle, data[3:0]);
          last_irq_change = apb_cycle;
        end
      end
      RegIrqEnable: begin
        irq_enable_m    = data[3:0];
        last_irq_change = apb_cycle;
      end
      default: begin
        index = counter_of(addr, high);
        if (index >= 0 && !high) counter_clear(index, apb_cycle);
      end
    endcase
  endtask

  // One process runs every transfer, so the checking code exists once. A
  // caller resumes at the falling edge where its transfer ended.
  typedef struct packed {
    logic                  write;
    logic [APB_ADDR_W-1:0] addr;
    logic [31:0]           data;
  } apb_op_t;

  apb_op_t     apb_queue      [$];
  event        apb_kick;
  int unsigned apb_issued = 0;
  int unsigned apb_served = 0;

  initial begin
    apb_op_t op;
    apb_idle();
    forever begin
      if (apb_queue.size() == 0) @(apb_kick);
      op = apb_queue.pop_front();
      if (op.write) serve_write(op.addr, op.data);
      else serve_read(op.addr);
      apb_served++;
    end
  end

  task automatic apb_request(logic write, logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
    int unsigned ticket;
    apb_queue.push_back('{write: write, addr: addr, data: data});
    ticket = ++apb_issued;
    ->apb_kick;
    wait (apb_served >= ticket);
  endtask

  task automatic read_check(logic [APB_ADDR_W-1:0] addr);
    apb_request(1'b0, addr, $urandom());
  endtask

  task automatic write_reg(logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
    apb_request(1'b1, addr, data);
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic read_all();
    foreach (mapped_list[i]) read_check(mapped_list[i]);
  endtask

  task automatic read_counter(int unsigned index);
    read_check(counter_addr(index));
    read_check(counter_addr(index) + 4);
  endtask

  task automatic check_irq_now(string what);
    #1;
    check(irq == irq_expected(), $sformatf(
          "%s: expected irq_o %b, seen %b", what, irq_expected(), irq));
    @(negedge clk);
  endtask

  task automatic check_ports(string what);
    #1;
    check(32'(journal_limit) == journal_limit_m && 32'(journal_watermark) == journal_watermark_m,
          $sformatf(
          "%s: expected journal_limit_o %0d watermark_o %0d, seen %0d and %0d",
          what,
          journal_limit_m,
          journal_watermark_m,
          journal_limit,
          journal_watermark
          ));
    @(negedge clk);
  endtask

  task automatic wait_init();
    while (busy_state(cycle) != 0 || init_rise_cycle < 0) @(negedge clk);
  endtask

  // Polls STATUS until both busy bits are certainly clear
  task automatic wait_command(string what);
    longint started;
    started = cycle;
    while (busy_state(
        cycle + 1
    ) != 0 && cycle < started + CommandTimeout) begin
      read_check(RegStatus);
      if (apb_aborted) return;
    end
    check(cycle < started + CommandTimeout, $sformatf(
          "%s: STATUS busy for more than %0d cycles", what, CommandTimeout));
    idle(PulseLatency + 2);
  endtask

  task automatic check_pulses(string what);
    check(
        flush_pulses == flush_expected && inval_pulses == inval_expected &&
          inval_all_pulses == inval_all_expected,
        $sformatf(
        "%s: expected %0d flush, %0d inval, %0d inval_all pulses, seen %0d, %0d, %0d",
        what,
        flush_expected,
        inval_expected,
        inval_all_expected,
        flush_pulses,
        inval_pulses,
        inval_all_pulses
        ));
  endtask

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------

  task automatic model_reset();
    reset_count++;
    counter_reset(cycle);
    err_log.delete();
    rel_plan.delete();
    irq_enable_m        = '0;
    last_err_cycle      = -100;
    last_irq_change     = -100;
    command             = CmdNone;
    command_cycle       = -1;
    pulse_cycle         = -1;
    walk_fall_cycle     = -1;
    inval_all_cycle     = -1;
    init_rise_cycle     = -1;
    flush_pulses        = 0;
    inval_pulses        = 0;
    inval_all_pulses    = 0;
    flush_expected      = 0;
    inval_expected      = 0;
    inval_all_expected  = 0;
    journal_limit_m     = JournalReset;
    journal_watermark_m = '0;
    stat_rate           = 0;
    rel_rate            = 0;
    stage_fire          = 1'b0;
  endtask

  // Keeps an asynchronous reset off the sample point and the rising edge,
  // which would both race with it.
  function automatic int unsigned reset_offset();
    return ($urandom_range(1) == 0) ? $urandom_range(4, 2) : HalfPeriod + $urandom_range(3, 1);
  endfunction

  // Asserts reset at once, so it may fall between clock edges
  task automatic assert_reset();
    rst_n = 1'b0;
    model_reset();
    apb_idle();
  endtask

  // Releases reset at a falling edge with an APB access set up in the same
  // cycle, so the access phase is the second cycle out of reset.
  task automatic release_reset(int unsigned hold, int unsigned first_access);
    logic [31:0] data;
    repeat (hold) @(negedge clk);
    rst_n = 1'b1;
    case (first_access % 3)
      0:       read_check(RegId);
      1: begin
        data = $urandom_range(JOURNAL_DEPTH);
        write_reg(RegJournalWatermark, data);
        read_check(RegJournalWatermark);
      end
      default: read_check(RegStatus);
    endcase
  endtask

  task automatic power_on();
    apb_idle();
    for (int unsigned s = 0; s < SLICES; s++) walk_length[s] = 0;
    #1;
    assert_reset();
    @(negedge clk);
    release_reset(4, 0);
  endtask

  // --------------------------------------------------------------------------
  // Case: reset values
  // --------------------------------------------------------------------------

  task automatic case_reset();
    for (int unsigned round = 0; round < 3; round++) begin
      init_length = 100 + 8 * Counters;
      read_all();
      check_ports("after reset");
      check_irq_now("after reset");
      wait_init();
      read_check(RegStatus);
      read_all();
      idle($urandom_range(20, 1));
      #(reset_offset());
      assert_reset();
      release_reset($urandom_range(6, 2), round + 1);
    end
    init_length = 40;
  endtask

  // --------------------------------------------------------------------------
  // Case: access types, reserved bits and decode errors
  // --------------------------------------------------------------------------

  task automatic load_state();
    wait_init();
    write_reg(RegJournalLimit, $urandom_range(JOURNAL_DEPTH - 1, 1));
    write_reg(RegJournalWatermark, $urandom_range(JOURNAL_DEPTH - 1, 1));
    write_reg(RegIrqEnable, 32'h5);
    fire_one_error(0, ERR_BRESP, random_line());
    fire_one_error(SLICES - 1, ERR_REQUEST, random_line());
    stat_rate = 40;
    rel_rate  = 40;
    rel_mode  = 1;
    idle(60);
    stat_rate = 0;
    rel_rate  = 0;
    idle(SettleCycles);
    read_all();
  endtask

  task automatic case_access();
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_ADDR_W-1:0] read_only[$];

    load_state();

    // read-only words ignore writes
    read_only = '{RegId, RegStatus, RegErrAddrLo, RegErrAddrHi};
    for (int unsigned index = 0; index < Counters; index++) begin
      read_only.push_back(counter_addr(index) + 4);
    end
    foreach (read_only[i]) begin
      write_reg(read_only[i], '1);
      write_reg(read_only[i], $urandom());
    end
    write_reg(RegCtrl, '0);
    write_reg(RegErrStatus, '0);
    read_all();

    // reserved bits
    write_reg(RegIrqEnable, '1);
    read_check(RegIrqEnable);
    write_reg(RegIrqEnable, 32'hffff_fff0);
    read_check(RegIrqEnable);
    write_reg(RegIrqEnable, 32'h5);
    idle(SettleCycles);

    // unmapped words
    for (int unsigned word = 0; word < (1 << APB_ADDR_W) / 4; word++) begin
      addr = APB_ADDR_W'(word * 4);
      if (!is_mapped(addr)) begin
        write_reg(addr, '1);
        read_check(addr);
      end
    end

    // misaligned addresses, including every byte of every register
    foreach (mapped_list[i]) begin
      for (int unsigned offset = 1; offset < 4; offset++) begin
        write_reg(mapped_list[i] + APB_ADDR_W'(offset), '1);
        read_check(mapped_list[i] + APB_ADDR_W'(offset));
      end
    end
    repeat (200) begin
      addr = APB_ADDR_W'($urandom());
      if (addr[1:0] == 2'b00) addr[0] = 1'b1;
      write_reg(addr, $urandom());
      read_check(addr);
    end

    // no decode error left a mark
    idle(SettleCycles);
    read_all();
    check_ports("after the decode sweep");
    check_irq_now("after the decode sweep");
    check_pulses("after the decode sweep");
  endtask

  // --------------------------------------------------------------------------
  // Case: journal limit and watermark
  // --------------------------------------------------------------------------

  task automatic case_journal();
    logic [          31:0] values[$];
    logic [APB_ADDR_W-1:0] addr;

    read_check(RegJournalLimit);
    read_check(RegJournalWatermark);
    check_ports("after reset");
    values = '{
        32'd0,
        32'd1,
        JournalReset - 1,
        JournalReset,
        JournalReset + 1,
        32'((1 << FieldW) - 1),
        32'hffff_ffff
    };
    repeat (40) values.push_back($urandom_range((1 << FieldW) - 1));
    foreach (values[i]) begin
      addr = ($urandom_range(1) == 0) ? RegJournalLimit : RegJournalWatermark;
      write_reg(addr, values[i]);
      read_check(addr);
      check_ports($sformatf("after writing 0x%08h to %s", values[i], reg_name(addr)));
      read_check(addr == RegJournalLimit ? RegJournalWatermark : RegJournalLimit);
    end

    // back-to-back writes, the last one stands
    write_reg(RegJournalLimit, 32'd3);
    write_reg(RegJournalLimit, '1);
    write_reg(RegJournalWatermark, 32'd2);
    read_check(RegJournalLimit);
    read_check(RegJournalWatermark);
    check_ports("after back-to-back writes");
  endtask

  // --------------------------------------------------------------------------
  // Case: flush-all and invalidate-all
  // --------------------------------------------------------------------------

  task automatic run_command(logic [31:0] data, string what, bit poke_while_busy);
    longint written;
    write_reg(RegCtrl, data);
    written = apb_cycle;
    read_check(RegCtrl);
    read_check(RegStatus);
    if (poke_while_busy) begin
      for (int unsigned bits = 1; bits < 4; bits++) begin
        if (command_safe()) write_reg(RegCtrl, 32'(bits));
        read_check(RegStatus);
      end
    end
    wait_command(what);
    check(pulse_cycle >= written && pulse_cycle <= written + PulseLatency, $sformatf(
          "%s: CTRL written in cycle %0d, expected the pulse by %0d, seen in %0d",
          what,
          written,
          written + PulseLatency,
          pulse_cycle
          ));
    if (data[1]) begin
      check(walk_fall_cycle > written && inval_all_cycle >= walk_fall_cycle, $sformatf(
            "%s: walks ended in cycle %0d, inval_all_o seen in cycle %0d",
            what,
            walk_fall_cycle,
            inval_all_cycle
            ));
    end
    read_check(RegStatus);
    check_pulses(what);
  endtask

  task automatic case_command();
    // ignored during tag initialization
    assert_reset();
    init_length = 300;
    release_reset(3, 0);
    for (int unsigned bits = 1; bits < 4; bits++) begin
      if (command_safe()) write_reg(RegCtrl, 32'(bits));
      read_check(RegStatus);
    end
    idle(PulseLatency + 2);
    check_pulses("CTRL written during tag initialization");
    init_length = 40;
    wait_init();

    // both kinds with walks of one cycle, of different lengths and long
    for (int unsigned s = 0; s < SLICES; s++) walk_length[s] = 1;
    run_command(32'h1, "flush-all, one-cycle walks", 1'b0);
    run_command(32'h2, "invalidate-all, one-cycle walks", 1'b0);
    for (int unsigned s = 0; s < SLICES; s++) walk_length[s] = 5 + 37 * s;
    run_command(32'h1, "flush-all, staggered walks", 1'b1);
    run_command(32'h2, "invalidate-all, staggered walks", 1'b1);
    for (int unsigned s = 0; s < SLICES; s++) walk_length[s] = (s == SLICES - 1) ? 300 : 2;
    run_command(32'h1, "flush-all, one long walk", 1'b1);
    run_command(32'h2, "invalidate-all, one long walk", 1'b1);

    // both bits at once
    for (int unsigned s = 0; s < SLICES; s++) walk_length[s] = 20;
    run_command(32'h3, "CTRL written with both bits", 1'b1);
    run_command(32'hffff_ffff, "CTRL written with every bit", 1'b0);

    // random walks, commands and spare writes
    for (int unsigned s = 0; s < SLICES; s++) walk_length[s] = 0;
    walk_min = 1;
    walk_max = 60;
    repeat (16) begin
      run_command(32'($urandom_range(3, 1)), "random command", 1'($urandom()));
      if ($urandom_range(1)) write_reg(RegCtrl, '0);
    end
    check_pulses("after the command sequence");
  endtask

  // --------------------------------------------------------------------------
  // Case: error log and interrupt
  // --------------------------------------------------------------------------

  task automatic read_err_log();
    idle(ErrorLatency + 1);
    read_check(RegErrStatus);
    read_check(RegErrAddrLo);
    read_check(RegErrAddrHi);
    idle(2);
    check_irq_now("error log settled");
  endtask

  // irq_o must keep its value one cycle after the write and follow it a
  // cycle later.
  task automatic write_irq_timed(logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
    logic held;
    held = irq_expected();
    write_reg(addr, data);
    #1;
    check(irq == held, $sformatf(
          "write %s 0x%08h: expected irq_o %b one cycle later, seen %b",
          reg_name(
              addr
          ),
          data,
          held,
          irq
          ));
    @(negedge clk);
    #1;
    check(irq == irq_expected(), $sformatf(
          "write %s 0x%08h: expected irq_o %b two cycles later, seen %b",
          reg_name(
              addr
          ),
          data,
          irq_expected(),
          irq
          ));
    @(negedge clk);
  endtask

  task automatic clear_same_cycle(kd_err_e kind, int unsigned delay, string what);
    longint cleared;
    stage_kind[0] = kind;
    stage_addr[0] = random_line();
    fork
      write_reg(RegErrStatus, 32'(1) << kind);
      begin
        repeat (delay) @(negedge clk);
        fire_errors(SLICES'(1));
      end
    join
    cleared = apb_cycle;
    check(err_log[err_log.size()-1].at == cleared + delay, $sformatf(
          "%s: testbench error in cycle %0d, clear in cycle %0d",
          what,
          err_log[err_log.size()-1].at,
          cleared
          ));
    read_err_log();
  endtask

  task automatic case_errlog();
    kd_err_e                  kind;
    kd_err_e                  other;
    int unsigned              slice;
    logic        [       3:0] mask;
    bit                       raised;
    logic        [SLICES-1:0] group;

    wait_init();
    read_err_log();

    // first error is logged, later ones only set their bits
    kind  = kd_err_e'($urandom_range(ERR_KINDS - 1));
    other = kd_err_e'((int'(kind) + 1) % ERR_KINDS);
    fire_one_error($urandom_range(SLICES - 1), kind, random_line());
    read_err_log();
    fire_one_error($urandom_range(SLICES - 1), other, random_line());
    read_err_log();
    fire_one_error($urandom_range(SLICES - 1), kind, random_line());
    read_err_log();

    // interrupt enable, one bit at a time
    for (int unsigned bits = 0; bits < ERR_KINDS; bits++) begin
      write_irq_timed(RegIrqEnable, 32'(1) << bits);
      idle(3);
      check_irq_now("irq_o held");
    end
    write_irq_timed(RegIrqEnable, '0);
    write_irq_timed(RegIrqEnable, 32'hf);

    // write-1-to-clear, one bit at a time, the address stays
    write_irq_timed(RegErrStatus, '0);
    read_err_log();
    write_irq_timed(RegErrStatus, 32'(1) << kind);
    read_err_log();
    write_irq_timed(RegErrStatus, 32'hffff_fff0);
    read_err_log();
    write_irq_timed(RegErrStatus, 32'(1) << other);
    read_err_log();

    // a new error after a full clear is logged, and irq_o rises within the bound
    fire_one_error($urandom_range(SLICES - 1), ERR_FAR, random_line());
    raised = 1'b0;
    for (int unsigned wait_cycle = 0; wait_cycle <= ErrorLatency + 1; wait_cycle++) begin
      #1;
      if (irq) raised = 1'b1;
      else check(!raised, "irq_o fell before the error was cleared");
      @(negedge clk);
    end
    check(raised, $sformatf(
          "error FAR with IRQ_ENABLE 0xf: expected irq_o within %0d cycles", ErrorLatency + 1));
    idle(40);
    check_irq_now("irq_o is a level");
    read_err_log();
    write_irq_timed(RegErrStatus, 32'hf);
    read_err_log();

    // errors of several slices in one cycle, the lowest slice is logged
    if (SLICES > 1) begin
      for (int unsigned round = 0; round < 8; round++) begin
        group = SLICES'($urandom_range((1 << SLICES) - 1, 1));
        if ($countones(group) < 2) group = '1;
        for (int unsigned s = 0; s < SLICES; s++) begin
          stage_kind[s] = kd_err_e'($urandom_range(ERR_KINDS - 1));
          stage_addr[s] = random_line();
        end
        fire_errors(group);
        read_err_log();
        write_irq_timed(RegErrStatus, 32'hf);
        read_err_log();
      end
    end

    // a clear in the cycle of a new error of the same kind
    for (int unsigned bits = 0; bits < ERR_KINDS; bits++) begin
      kind = kd_err_e'(bits);
      fire_one_error(SLICES - 1, kind, random_line());
      read_err_log();
      clear_same_cycle(kind, 0, "clear with an error in its access cycle");
      clear_same_cycle(kind, 1, "clear with an error one cycle after it");
      fire_one_error(0, kd_err_e'((bits + 1) % ERR_KINDS), random_line());
      read_err_log();
      clear_same_cycle(kind, 0, "clear of one of two bits with a new error of its kind");
      write_irq_timed(RegErrStatus, 32'hf);
      read_err_log();
    end

    // random errors, clears and enables
    repeat (40) begin
      repeat ($urandom_range(
          4, 1
      )) begin
        for (int unsigned s = 0; s < SLICES; s++) begin
          stage_kind[s] = kd_err_e'($urandom_range(ERR_KINDS - 1));
          stage_addr[s] = random_line();
        end
        fire_errors(SLICES'($urandom()));
        idle($urandom_range(3));
      end
      read_err_log();
      mask = 4'($urandom());
      if ($urandom_range(1)) write_irq_timed(RegIrqEnable, 32'($urandom()));
      write_irq_timed(RegErrStatus, 32'(mask) | ($urandom() & 32'hffff_fff0));
      read_err_log();
    end
    write_irq_timed(RegErrStatus, 32'hf);

    // address bits 5:0 of the event are not logged
    slice = $urandom_range(SLICES - 1);
    fire_one_error(slice, ERR_RRESP, random_line() | paddr_t'($urandom_range(63, 1)));
    read_err_log();
  endtask

  // --------------------------------------------------------------------------
  // Case: counters
  // --------------------------------------------------------------------------

  task automatic push_release(int unsigned core, logic [31:0] latency);
    rel_plan_t plan;
    plan              = '0;
    plan.done[core]   = 1'b1;
    plan.cycles[core] = latency;
    rel_plan.push_back(plan);
  endtask

  task automatic push_all_cores(logic [31:0] latency, int unsigned cycles);
    rel_plan_t plan;
    plan = '0;
    for (int unsigned c = 0; c < CORES; c++) begin
      plan.done[c]   = 1'b1;
      plan.cycles[c] = latency;
    end
    repeat (cycles) rel_plan.push_back(plan);
  endtask

  task automatic drain_plan();
    while (rel_plan.size() > 0) @(negedge clk);
    idle(SettleCycles);
  endtask

  task automatic read_all_counters();
    for (int unsigned index = 0; index < Counters; index++) read_counter(index);
  endtask

  task automatic read_random_counter();
    int unsigned index;
    index = $urandom_range(Counters - 1);
    case ($urandom_range(
        3
    ))
      0:       read_check(counter_addr(index) + 4);
      1:       read_check(counter_addr(index));
      default: read_counter(index);
    endcase
  endtask

  task automatic case_counters();
    logic [31:0] first_high;
    logic [31:0] later_high;

    wait_init();
    read_all_counters();

    // random events with reads in flight
    stat_rate = 30;
    rel_rate  = 20;
    rel_mode  = 3;
    repeat (200) read_random_counter();
    stat_rate = 0;
    rel_rate  = 0;
    idle(SettleCycles);
    read_all_counters();
    for (int unsigned index = 0; index < Counters; index++) begin
      check(counter_value(index) > 0, $sformatf(
            "testbench sent no events to %s", counter_name(index)));
    end

    // several releases in one cycle, and the maximum only grows
    write_reg(counter_addr(RelMax), '0);
    push_release(0, 32'd3000);
    push_release(CORES - 1, 32'd50);
    push_all_cores(32'd2999, 1);
    push_release(0, 32'd100);
    drain_plan();
    read_counter(RelMax);
    check(counter_value(RelMax) == 3000, "testbench REL_MAX model is not 3000");
    push_release(CORES - 1, LatencyMax);
    drain_plan();
    read_counter(RelMax);

    // the high word is a copy taken by the low-word read
    write_reg(counter_addr(RelTotal), $urandom());
    push_all_cores(LatencyMax, 3);
    drain_plan();
    read_check(counter_addr(RelTotal));
    read_check(counter_addr(RelTotal) + 4);
    first_high = apb_rdata;
    push_all_cores(LatencyMax, 2);
    drain_plan();
    read_check(counter_addr(RelTotal) + 4);
    check_word(apb_rdata, first_high, "REL_TOTAL_HI again without a low-word read");
    read_check(counter_addr(RelTotal));
    read_check(counter_addr(RelTotal) + 4);
    later_high = apb_rdata;
    check(later_high != first_high, $sformatf(
          "REL_TOTAL_HI after a new low-word read: expected a change from 0x%08h", first_high));

    // a low-word read across a carry into bit 32
    write_reg(counter_addr(RelTotal), '0);
    push_release(0, 32'(WordSpan - 2000 * CORES));
    drain_plan();
    rel_rate = 60;
    rel_mode = 4;
    repeat (80) read_counter(RelTotal);
    rel_rate = 0;
    idle(SettleCycles);
    read_counter(RelTotal);
    check(counter_value(RelTotal) >= WordSpan, "testbench REL_TOTAL did not pass 2^32");

    // clear by any write to the low word, high-word writes are ignored
    stat_rate = 50;
    rel_rate  = 50;
    rel_mode  = 1;
    idle(50);
    stat_rate = 0;
    rel_rate  = 0;
    idle(SettleCycles);
    for (int unsigned index = 0; index < Counters; index++) begin
      read_check(counter_addr(index));
      write_reg(counter_addr(index) + 4, '1);
      read_counter(index);
      write_reg(counter_addr(index), $urandom());
      read_check(counter_addr(index) + 4);
      read_check(counter_addr(index));
    end

    // clears while events arrive
    stat_rate = 40;
    rel_rate  = 30;
    rel_mode  = 3;
    repeat (60) begin
      write_reg(counter_addr($urandom_range(Counters - 1)), $urandom());
      read_random_counter();
      read_random_counter();
    end
    stat_rate = 0;
    rel_rate  = 0;
    idle(SettleCycles);
    read_all_counters();
  endtask

  // --------------------------------------------------------------------------
  // Case: 48-bit wrap of REL_TOTAL
  // --------------------------------------------------------------------------

  task automatic case_wrap();
    longint      per_cycle;
    longint      remaining;
    int unsigned full_cycles;

    wait_init();
    write_reg(counter_addr(RelTotal), '0);
    per_cycle   = longint'(CORES) * longint'(LatencyMax);
    full_cycles = int'((CounterSpan - WordSpan) / per_cycle);

    // climb close to the top with reads on the way
    push_all_cores(LatencyMax, full_cycles);
    while (rel_plan.size() > 0) read_counter(RelTotal);
    idle(SettleCycles);
    read_counter(RelTotal);

    // stop exactly at 2^48 - 1, then wrap
    remaining = CounterSpan - 1 - counter_value(RelTotal);
    while (remaining > 0) begin
      push_release($urandom_range(CORES - 1),
                   (remaining > longint'(LatencyMax)) ? LatencyMax : 32'(remaining));
      remaining -= (remaining > longint'(LatencyMax)) ? longint'(LatencyMax) : remaining;
    end
    drain_plan();
    read_counter(RelTotal);
    check_word(apb_rdata, 32'h0000_ffff, "REL_TOTAL_HI at 2^48 - 1");
    push_release(0, 32'd1);
    drain_plan();
    read_counter(RelTotal);
    check_word(apb_rdata, '0, "REL_TOTAL_HI after the wrap");
    push_release(CORES - 1, 32'd5);
    drain_plan();
    read_counter(RelTotal);
    read_counter(RelCount);
    read_counter(RelMax);
  endtask

  // --------------------------------------------------------------------------
  // Case: reset during traffic
  // --------------------------------------------------------------------------

  bit background_stop;

  task automatic background_apb();
    logic [APB_ADDR_W-1:0] addr;
    while (!background_stop) begin
      case ($urandom_range(
          7
      ))
        0: begin
          write_reg(($urandom_range(1) == 0) ? RegJournalLimit : RegJournalWatermark,
                    $urandom_range((1 << FieldW) - 1));
        end
        1:       write_reg(RegIrqEnable, $urandom());
        2:       write_reg(counter_addr($urandom_range(Counters - 1)), $urandom());
        3: begin
          if (command_safe()) write_reg(RegCtrl, 32'($urandom_range(3)));
          else read_check(RegStatus);
        end
        4: begin
          addr = APB_ADDR_W'($urandom());
          read_check(addr);
        end
        default: read_check(mapped_list[$urandom_range(mapped_list.size()-1)]);
      endcase
    end
  endtask

  task automatic background_errors();
    while (!background_stop) begin
      for (int unsigned s = 0; s < SLICES; s++) begin
        stage_kind[s] = kd_err_e'($urandom_range(ERR_KINDS - 1));
        stage_addr[s] = random_line();
      end
      if ($urandom_range(9) == 0) fire_errors(SLICES'($urandom()));
      else @(negedge clk);
    end
  endtask

  task automatic case_midreset();
    int unsigned run;
    for (int unsigned round = 0; round < 6; round++) begin
      wait_init();
      walk_min        = 1;
      walk_max        = 80;
      stat_rate       = 40;
      rel_rate        = 30;
      rel_mode        = 3;
      background_stop = 1'b0;
      run             = $urandom_range(600, 150);
      fork
        background_apb();
        background_errors();
        begin
          idle(run);
          #(reset_offset());
          background_stop = 1'b1;
          assert_reset();
        end
      join
      release_reset($urandom_range(5, 2), round);
      init_length = 100 + 8 * Counters;
      read_all();
      check_ports("after a reset in traffic");
      check_irq_now("after a reset in traffic");
      check_pulses("after a reset in traffic");
      init_length = 40;
    end
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------

  function automatic int unsigned min_checks(string name);
    case (name)
      "reset":    return 450;
      "access":   return 6_000;
      "journal":  return 400;
      "command":  return 2_000;
      "errlog":   return 1_400;
      "counters": return 2_000;
      "wrap":     return 10_000;
      "midreset": return 2_500;
      default:    return 15_000;
    endcase
  endfunction

  initial begin
    string       name;
    int unsigned seed;
    if (!$value$plusargs("test=%s", name)) name = "all";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    build_map();
    power_on();

    case (name)
      "reset":    case_reset();
      "access":   case_access();
      "journal":  case_journal();
      "command":  case_command();
      "errlog":   case_errlog();
      "counters": case_counters();
      "wrap":     case_wrap();
      "midreset": case_midreset();
      "all": begin
        case_reset();
        case_journal();
        case_command();
        case_errlog();
        case_counters();
        case_access();
        case_midreset();
      end
      default:    check(1'b0, $sformatf("unknown test '%s'", name));
    endcase

    idle(SettleCycles);
    check_pulses("at the end");
    $display("test %s seed %0d: %0d checks, %0d failed, minimum %0d", name, seed, checks, failures,
             min_checks(name));
    if (failures == 0 && checks >= min_checks(name)) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED");
    end
    $finish;
  end

endmodule

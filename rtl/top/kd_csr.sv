// ============================================================================
// kd_csr.sv
// APB registers, commands, error log and counters
// ============================================================================

`include "kd_assert.svh"

module kd_csr
  import kd_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // APB4 slave
  input  kd_apb_req_t apb_i,
  output kd_apb_rsp_t apb_o,
  output logic        irq_o,

  // Slice control
  input  logic           init_done_i,
  output journal_count_t journal_limit_o,
  output journal_count_t journal_watermark_o,
  output logic           flush_req_o,
  output logic           inval_req_o,
  input  logic           walk_busy_i        [SLICES],
  output logic           inval_all_o,

  // Slice events
  input logic    stat_hit_i    [SLICES],
  input logic    stat_miss_i   [SLICES],
  input logic    stat_wb_i     [SLICES],
  input logic    stat_advance_i[SLICES],
  input logic    err_valid_i   [SLICES],
  input kd_err_e err_kind_i    [SLICES],
  input paddr_t  err_addr_i    [SLICES],

  // System release latency from the scopes
  input logic        rel_done_i  [CORES],
  input logic [31:0] rel_cycles_i[CORES]
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------

  typedef logic [APB_ADDR_W-1:0] apb_addr_t;
  typedef logic [APB_DATA_W-1:0] apb_data_t;
  typedef logic [COUNTER_W-1:0] counter_t;
  typedef logic [ERR_KINDS-1:0] err_mask_t;

  localparam int unsigned HighWidth = COUNTER_W - APB_DATA_W;
  localparam apb_addr_t HighWordOffset = apb_addr_t'(APB_DATA_W / 8);

  // Counter numbering: the three release counters, then four per slice
  localparam int unsigned RelCount = 0;
  localparam int unsigned RelTotal = 1;
  localparam int unsigned RelMax = 2;
  localparam int unsigned SliceFirst = 3;
  localparam int unsigned PerSlice = 4;
  localparam int unsigned Counters = SliceFirst + PerSlice * SLICES;
  localparam int unsigned SliceHits = 0;
  localparam int unsigned SliceMisses = 1;
  localparam int unsigned SliceWbs = 2;
  localparam int unsigned SliceAdvances = 3;

  localparam apb_addr_t SliceAdvancesOffset = apb_addr_t'('h018);

  // Field positions
  localparam int unsigned CtrlFlush = 0;
  localparam int unsigned CtrlInval = 1;
  localparam int unsigned StatusFlush = 0;
  localparam int unsigned StatusInval = 1;
  localparam int unsigned StatusInit = 2;
  localparam int unsigned ErrAddrHiKind = 8;

  localparam int unsigned JournalWidth = $bits(journal_count_t);
  localparam journal_count_t JournalMax = journal_count_t'(JOURNAL_DEPTH);

  // Release events are summed in a registered tree of log2(CORES) levels,
  // with one level at least
  localparam int unsigned RelCycleWidth = 32;
  localparam int unsigned RelLevels = $clog2(CORES);
  localparam int unsigned RelStages = (RelLevels > 0) ? RelLevels : 1;
  localparam int unsigned RelSumWidth = RelCycleWidth + RelLevels;
  localparam int unsigned RelNumWidth = $clog2(CORES + 1);

  typedef logic [RelSumWidth-1:0] rel_sum_t;
  typedef logic [RelNumWidth-1:0] rel_num_t;

  // A walk raises walk_busy no later than the cycle after its request, so
  // the busy flags are not sampled until this many cycles have passed.
  localparam int unsigned WalkSettle = 2;

  typedef logic [$clog2(WalkSettle+1)-1:0] settle_t;

  function automatic apb_addr_t counter_address(int unsigned index);
    apb_addr_t address;
    if (index == RelCount) begin
      address = CSR_REL_COUNT;
    end else if (index == RelTotal) begin
      address = CSR_REL_TOTAL;
    end else if (index == RelMax) begin
      address = CSR_REL_MAX;
    end else begin
      address = CSR_SLICE_BASE + apb_addr_t'((index - SliceFirst) / PerSlice) * CSR_SLICE_STRIDE;
      case ((index - SliceFirst) % PerSlice)
        SliceHits:   address = address + CSR_SLICE_HITS;
        SliceMisses: address = address + CSR_SLICE_MISSES;
        SliceWbs:    address = address + CSR_SLICE_WBS;
        default:     address = address + SliceAdvancesOffset;
      endcase
    end
    return address;
  endfunction

  // --------------------------------------------------------------------------
  // Signals
  // --------------------------------------------------------------------------

  logic                                         active_q;

  // APB access
  logic                                         sample;
  logic                                         access;
  logic                                         write_access;
  logic                                         read_sample;
  logic                                         mapped;
  logic                                         mapped_q;
  apb_data_t                                    read_value;
  apb_data_t                                    read_data_q;
  logic           [Counters-1:0]                low_hit;
  logic           [Counters-1:0]                high_hit;

  // Registers
  journal_count_t                               journal_limit_q;
  journal_count_t                               journal_watermark_q;
  journal_count_t                               journal_written;
  err_mask_t                                    err_status_q;
  err_mask_t                                    err_status_d;
  paddr_t                                       err_addr_q;
  kd_err_e                                      err_first_kind_q;
  err_mask_t                                    irq_enable_q;
  logic                                         irq_q;

  // Commands
  logic                                         flush_busy_q;
  logic                                         inval_busy_q;
  settle_t                                      settle_q;
  logic                                         walks_running;
  logic                                         command_ok;
  logic                                         start_flush;
  logic                                         start_inval;
  logic                                         walks_done;
  logic                                         flush_req_q;
  logic                                         inval_req_q;
  logic                                         inval_all_q;
  logic                                         l1_clear_q;
  logic                                         start_l1_clear;

  // Event inputs, registered once
  logic                                         stat_hit_q          [   SLICES];
  logic                                         stat_miss_q         [   SLICES];
  logic                                         stat_wb_q           [   SLICES];
  logic                                         stat_advance_q      [   SLICES];
  logic                                         err_valid_q         [   SLICES];
  kd_err_e                                      err_kind_q          [   SLICES];
  line_addr_t                                   err_line_q          [   SLICES];
  err_mask_t                                    err_new;
  logic                                         err_record;
  line_addr_t                                   err_record_line;
  logic                                         unused_inputs;
  kd_err_e                                      err_record_kind;

  // Counters
  logic           [Counters-1:0][COUNTER_W-1:0] counter_q;
  logic           [Counters-1:0][HighWidth-1:0] high_copy_q;
  counter_t                                     counter_next        [ Counters];
  logic                                         rel_any;
  rel_sum_t                                     rel_sum_total;
  rel_sum_t                                     rel_sum_peak;
  rel_num_t                                     rel_sum_count;
  rel_sum_t                                     stage_sum           [RelStages] [2*CORES];
  rel_sum_t                                     stage_peak          [RelStages] [2*CORES];
  rel_num_t                                     stage_count         [RelStages] [2*CORES];
  rel_sum_t                                     rel_sum_q           [RelStages] [  CORES];
  rel_sum_t                                     rel_peak_q          [RelStages] [  CORES];
  rel_num_t                                     rel_count_q         [RelStages] [  CORES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Address decode
  // --------------------------------------------------------------------------

  assign sample       = apb_i.psel && !access;
  assign access       = active_q && apb_i.psel && apb_i.penable;
  assign write_access = access && apb_i.pwrite && mapped;
  assign read_sample  = sample && !apb_i.pwrite && mapped;

  for (genvar index = 0; index < Counters; index++) begin : g_counter_decode
    localparam apb_addr_t LowAddress = counter_address(index);

    assign low_hit[index]  = (apb_i.paddr == LowAddress);
    assign high_hit[index] = (apb_i.paddr == LowAddress + HighWordOffset);
  end

  always_comb begin
    mapped     = 1'b1;
    read_value = '0;
    unique case (apb_i.paddr)
      CSR_ID:          read_value = CSR_ID_VALUE;
      CSR_CTRL:        read_value = '0;
      CSR_STATUS: begin
        read_value[StatusFlush] = flush_busy_q;
        read_value[StatusInval] = inval_busy_q;
        read_value[StatusInit]  = !init_done_i;
      end
      CSR_JOURNAL_LIM: read_value = apb_data_t'(journal_limit_q);
      CSR_JOURNAL_WMK: read_value = apb_data_t'(journal_watermark_q);
      CSR_ERR_STATUS:  read_value = apb_data_t'(err_status_q);
      CSR_ERR_ADDR_LO: read_value = err_addr_q[APB_DATA_W-1:0];
      CSR_ERR_ADDR_HI: begin
        read_value                                 = apb_data_t'(err_addr_q[PADDR_W-1:APB_DATA_W]);
        read_value[ErrAddrHiKind+:$bits(kd_err_e)] = err_first_kind_q;
      end
      CSR_IRQ_ENABLE:  read_value = apb_data_t'(irq_enable_q);
      default: begin
        mapped = 1'b0;
        for (int unsigned index = 0; index < Counters; index++) begin
          if (low_hit[index]) begin
            mapped     = 1'b1;
            read_value = counter_q[index][APB_DATA_W-1:0];
          end
          if (high_hit[index]) begin
            mapped     = 1'b1;
            read_value = apb_data_t'(high_copy_q[index]);
          end
        end
      end
    endcase
  end

  // PSTRB and PPROT are ignored, so every write writes the whole register
  assign unused_inputs = ^{apb_i.pstrb, apb_i.pprot};

  // A read is taken in every cycle of the transfer but its last, whose address
  // holds until it ends, so the read data and the decode leave flops.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_data_q <= '0;
      mapped_q    <= 1'b1;
    end else if (sample) begin
      read_data_q <= mapped ? read_value : '0;
      mapped_q    <= mapped;
    end
  end

  assign apb_o.pready = active_q;
  assign apb_o.prdata = read_data_q;
  assign apb_o.pslverr = access && !mapped_q;

  // --------------------------------------------------------------------------
  // Journal thresholds and interrupt enable
  // --------------------------------------------------------------------------

  // Values above the journal depth are stored as the depth
  assign journal_written = (apb_i.pwdata > APB_DATA_W'(JOURNAL_DEPTH))
                         ? JournalMax : apb_i.pwdata[JournalWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      journal_limit_q     <= JournalMax;
      journal_watermark_q <= '0;
      irq_enable_q        <= '0;
    end else if (write_access) begin
      if (apb_i.paddr == CSR_JOURNAL_LIM) begin
        journal_limit_q <= journal_written;
      end
      if (apb_i.paddr == CSR_JOURNAL_WMK) begin
        journal_watermark_q <= journal_written;
      end
      if (apb_i.paddr == CSR_IRQ_ENABLE) begin
        irq_enable_q <= apb_i.pwdata[ERR_KINDS-1:0];
      end
    end
  end

  assign journal_limit_o = journal_limit_q;
  assign journal_watermark_o = journal_watermark_q;

  // --------------------------------------------------------------------------
  // Flush and invalidate commands
  // --------------------------------------------------------------------------

  assign command_ok  = write_access && (apb_i.paddr == CSR_CTRL) && !flush_busy_q
                    && !inval_busy_q && init_done_i;
  assign start_inval = command_ok && apb_i.pwdata[CtrlInval];
  assign start_flush = command_ok && apb_i.pwdata[CtrlFlush] && !apb_i.pwdata[CtrlInval];

  always_comb begin
    walks_running = 1'b0;
    for (int unsigned slice = 0; slice < SLICES; slice++) begin
      walks_running = walks_running | walk_busy_i[slice];
    end
  end

  assign walks_done     = (settle_q == '0) && !walks_running;
  assign start_l1_clear = inval_busy_q && !l1_clear_q && walks_done;

  // Invalidate-all clears the L1s only after every slice walk has ended, and
  // stays busy for the settle time after that pulse.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_busy_q <= 1'b0;
      inval_busy_q <= 1'b0;
      l1_clear_q   <= 1'b0;
      settle_q     <= '0;
      flush_req_q  <= 1'b0;
      inval_req_q  <= 1'b0;
      inval_all_q  <= 1'b0;
    end else begin
      flush_req_q <= start_flush;
      inval_req_q <= start_inval;
      inval_all_q <= 1'b0;

      if (start_flush || start_inval || start_l1_clear) begin
        settle_q <= settle_t'(WalkSettle);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end

      if (start_flush) begin
        flush_busy_q <= 1'b1;
      end else if (flush_busy_q && walks_done) begin
        flush_busy_q <= 1'b0;
      end

      if (start_inval) begin
        inval_busy_q <= 1'b1;
      end else if (start_l1_clear) begin
        l1_clear_q  <= 1'b1;
        inval_all_q <= 1'b1;
      end else if (l1_clear_q && settle_q == '0) begin
        l1_clear_q   <= 1'b0;
        inval_busy_q <= 1'b0;
      end
    end
  end

  assign flush_req_o = flush_req_q;
  assign inval_req_o = inval_req_q;
  assign inval_all_o = inval_all_q;

  // --------------------------------------------------------------------------
  // Slice event registers
  // --------------------------------------------------------------------------

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_event_in
    logic unused_offset;

    // The log holds line addresses only
    assign unused_offset = ^err_addr_i[slice][OFFSET_W-1:0];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stat_hit_q[slice]     <= 1'b0;
        stat_miss_q[slice]    <= 1'b0;
        stat_wb_q[slice]      <= 1'b0;
        stat_advance_q[slice] <= 1'b0;
        err_valid_q[slice]    <= 1'b0;
        err_kind_q[slice]     <= ERR_RRESP;
        err_line_q[slice]     <= '0;
      end else begin
        stat_hit_q[slice]     <= stat_hit_i[slice];
        stat_miss_q[slice]    <= stat_miss_i[slice];
        stat_wb_q[slice]      <= stat_wb_i[slice];
        stat_advance_q[slice] <= stat_advance_i[slice];
        err_valid_q[slice]    <= err_valid_i[slice];
        if (err_valid_i[slice]) begin
          err_kind_q[slice] <= err_kind_i[slice];
          err_line_q[slice] <= err_addr_i[slice][PADDR_W-1:OFFSET_W];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Error log and interrupt
  // --------------------------------------------------------------------------

  // The lowest-numbered slice wins when several report in one cycle
  always_comb begin
    err_new         = '0;
    err_record_line = '0;
    err_record_kind = ERR_RRESP;
    for (int slice = SLICES - 1; slice >= 0; slice--) begin
      if (err_valid_q[slice]) begin
        for (int unsigned kind = 0; kind < ERR_KINDS; kind++) begin
          if (32'(err_kind_q[slice]) == kind) begin
            err_new[kind] = 1'b1;
          end
        end
        err_record_line = err_line_q[slice];
        err_record_kind = err_kind_q[slice];
      end
    end
  end

  always_comb begin
    err_status_d = err_status_q;
    if (write_access && apb_i.paddr == CSR_ERR_STATUS) begin
      err_status_d = err_status_d & ~apb_i.pwdata[ERR_KINDS-1:0];
    end
    err_record   = (err_new != '0) && (err_status_d == '0);
    err_status_d = err_status_d | err_new;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_status_q     <= '0;
      err_addr_q       <= '0;
      err_first_kind_q <= ERR_RRESP;
      irq_q            <= 1'b0;
    end else begin
      err_status_q <= err_status_d;
      irq_q        <= (err_status_q & irq_enable_q) != '0;
      if (err_record) begin
        err_addr_q       <= {err_record_line, OFFSET_W'(0)};
        err_first_kind_q <= err_record_kind;
      end
    end
  end

  assign irq_o = irq_q;

  // --------------------------------------------------------------------------
  // Release event tree
  // --------------------------------------------------------------------------

  // Several scopes can finish a release in the same cycle. Their cycle counts
  // are added pairwise, one level per cycle, to keep each adder to one stage.
  // Each level's inputs are padded with zeros to twice the core count, so the
  // unused upper items of a level stay zero.
  always_comb begin
    for (int unsigned stage = 0; stage < RelStages; stage++) begin
      for (int unsigned item = 0; item < 2 * CORES; item++) begin
        stage_sum[stage][item]   = '0;
        stage_peak[stage][item]  = '0;
        stage_count[stage][item] = '0;
      end
      for (int unsigned item = 0; item < CORES; item++) begin
        if (stage == 0) begin
          stage_sum[stage][item]   = rel_done_i[item] ? rel_sum_t'(rel_cycles_i[item]) : '0;
          stage_peak[stage][item]  = stage_sum[stage][item];
          stage_count[stage][item] = rel_num_t'(rel_done_i[item]);
        end else begin
          stage_sum[stage][item]   = rel_sum_q[stage-1][item];
          stage_peak[stage][item]  = rel_peak_q[stage-1][item];
          stage_count[stage][item] = rel_count_q[stage-1][item];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 0; stage < RelStages; stage++) begin
        for (int unsigned item = 0; item < CORES; item++) begin
          rel_sum_q[stage][item]   <= '0;
          rel_peak_q[stage][item]  <= '0;
          rel_count_q[stage][item] <= '0;
        end
      end
    end else begin
      for (int unsigned stage = 0; stage < RelStages; stage++) begin
        for (int unsigned item = 0; item < CORES; item++) begin
          rel_sum_q[stage][item] <= stage_sum[stage][2*item] + stage_sum[stage][2*item+1];
          rel_peak_q[stage][item] <=
              (stage_peak[stage][2*item] > stage_peak[stage][2*item+1])
              ? stage_peak[stage][2*item] : stage_peak[stage][2*item+1];
          rel_count_q[stage][item] <= stage_count[stage][2*item] + stage_count[stage][2*item+1];
        end
      end
    end
  end

  assign rel_sum_total = rel_sum_q[RelStages-1][0];
  assign rel_sum_peak  = rel_peak_q[RelStages-1][0];
  assign rel_sum_count = rel_count_q[RelStages-1][0];
  assign rel_any       = (rel_sum_count != '0);

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------

  always_comb begin
    counter_next[RelCount] = counter_q[RelCount] + counter_t'(rel_sum_count);
    counter_next[RelTotal] = counter_q[RelTotal] + counter_t'(rel_sum_total);
    counter_next[RelMax]   = counter_q[RelMax];
    if (rel_any && counter_t'(rel_sum_peak) > counter_q[RelMax]) begin
      counter_next[RelMax] = counter_t'(rel_sum_peak);
    end
    for (int unsigned slice = 0; slice < SLICES; slice++) begin
      counter_next[SliceFirst+PerSlice*slice+SliceHits] =
          counter_q[SliceFirst+PerSlice*slice+SliceHits] + counter_t'(stat_hit_q[slice]);
      counter_next[SliceFirst+PerSlice*slice+SliceMisses] =
          counter_q[SliceFirst+PerSlice*slice+SliceMisses] + counter_t'(stat_miss_q[slice]);
      counter_next[SliceFirst+PerSlice*slice+SliceWbs] =
          counter_q[SliceFirst+PerSlice*slice+SliceWbs] + counter_t'(stat_wb_q[slice]);
      counter_next[SliceFirst+PerSlice*slice+SliceAdvances] =
          counter_q[SliceFirst+PerSlice*slice+SliceAdvances] + counter_t'(stat_advance_q[slice]);
    end
  end

  // A read of the low word freezes the high word for the following read. A
  // write to the low word clears both, and wins over an event in that cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_q   <= '0;
      high_copy_q <= '0;
    end else begin
      for (int unsigned index = 0; index < Counters; index++) begin
        if (write_access && low_hit[index]) begin
          counter_q[index]   <= '0;
          high_copy_q[index] <= '0;
        end else begin
          counter_q[index] <= counter_next[index];
          if (read_sample && low_hit[index]) begin
            high_copy_q[index] <= counter_q[index][COUNTER_W-1:APB_DATA_W];
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  // APB master protocol
  `KD_ASSERT(EnableNeedsSelect_A, apb_i.penable |-> apb_i.psel)
  `KD_ASSERT(SetupThenAccess_A, apb_i.psel && !apb_i.penable |=> apb_i.psel && apb_i.penable)
  `KD_ASSERT(SetupHeld_A, apb_i.psel && !apb_i.penable |=> $stable(apb_i.paddr) && $stable
                          (apb_i.pwrite) && $stable(apb_i.pwdata))
  `KD_ASSERT(AccessEnds_A, access |=> !apb_i.penable)

  // Slave side
  `KD_ASSERT(ErrorOnlyInAccess_A, apb_o.pslverr |-> access)
  `KD_ASSERT(OneCommandBusy_A, !(flush_busy_q && inval_busy_q))
  `KD_ASSERT(JournalLimitInRange_A, journal_limit_q <= JournalMax)
  `KD_ASSERT(JournalWatermarkInRange_A, journal_watermark_q <= JournalMax)
  `KD_ASSERT(CommandPulse_A, flush_req_q || inval_req_q |=> !flush_req_q && !inval_req_q)
  `KD_ASSERT(ErrorLogged_A, err_new != '0 |=> err_status_q != '0)
  `KD_ASSERT(IrqFollowsStatus_A, irq_o == $past((err_status_q & irq_enable_q) != '0))
  `KD_ASSERT(CoresPowerOfTwo_A, (CORES & (CORES - 1)) == 0)

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice_check
    `KD_ASSERT(ErrorKindKnown_A, err_valid_i[slice] |-> 32'(err_kind_i[slice]) < ERR_KINDS)
  end

endmodule

// ============================================================================
// kd_l2data.sv
// L2 data and dirty-mask banks with byte merging
// ============================================================================

`include "kd_assert.svh"

module kd_l2data
  import kd_pkg::*;
  import kd_l2_pkg::*;
(
  input logic      clk_i,
  input logic      rst_ni,
  input slice_id_t slice_id_i,

  input  logic       dop_valid_i,
  input  kd_l2_dop_t dop_i,
  input  line_addr_t probe_addr_i,
  output logic       probe_hit_o,

  output logic     rsp_valid_o,
  output kd_xrsp_t rsp_o,

  output logic         wb_valid_o,
  output kd_wb_alloc_t wb_o,

  output logic       mask_valid_o,
  output mshr_id_t   mask_id_o,
  output byte_mask_t mask_o,

  output logic     maint_done_o,
  output logic     rel_valid_o,
  output core_id_t rel_src_o,
  output src_tag_t rel_tag_o
);

  function automatic line_data_t merge_bytes(line_data_t base, line_data_t over, byte_mask_t sel);
    line_data_t merged;
    for (int unsigned lane = 0; lane < LINE_BYTES; lane++) begin
      merged[lane*8+:8] = sel[lane] ? over[lane*8+:8] : base[lane*8+:8];
    end
    return merged;
  endfunction

  // --------------------------------------------------------------------------
  // Stage registers
  // --------------------------------------------------------------------------

  logic          d0_valid_q;
  kd_l2_dop_t    d0_q;
  logic          d1_valid_q;
  kd_l2_dop_t    d1_q;
  logic          d2_valid_q;
  // The bank and merge fields are done with once the op reaches D2
  // verilator lint_off UNUSEDSIGNAL
  kd_l2_dop_t    d2_q;
  // verilator lint_on UNUSEDSIGNAL
  line_data_t    d2_old_data_q;
  byte_mask_t    d2_old_mask_q;
  line_data_t    d2_new_data_q;
  byte_mask_t    d2_new_mask_q;
  target_count_t d2_sent_q;
  logic          rsp_valid_q;
  kd_l2_dest_t   rsp_dest_q;
  line_data_t    rsp_data_q;

  logic          d2_hold;
  logic          d2_done;
  logic          d2_first;
  logic          d0_write_only;
  logic          d2_rmw;

  // --------------------------------------------------------------------------
  // D2 hold
  // --------------------------------------------------------------------------

  // A fill stays in D2 until each of its k loads has had a response. P0 left
  // the k - 1 cycles behind it empty, so nothing waits in D1 meanwhile.
  assign d2_hold       = d2_valid_q && (32'(d2_sent_q) + 1 < 32'(d2_q.rsp_count));
  assign d2_done       = d2_valid_q && !d2_hold;
  assign d2_first      = d2_valid_q && (d2_sent_q == '0);

  // An op that writes without reading writes in D0, and a read-modify-write
  // writes in its first D2 cycle
  assign d0_write_only = d0_valid_q && d0_q.write && !d0_q.read;
  assign d2_rmw        = d2_first && d2_q.write && d2_q.read;

  // --------------------------------------------------------------------------
  // Banks
  // --------------------------------------------------------------------------

  line_data_t bank_rdata     [BANKS];
  line_data_t d2_write_data;
  byte_mask_t bank_mask_rdata[BANKS];
  line_data_t old_data;
  byte_mask_t old_mask;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic       late_write;
    logic       early_write;
    logic       bank_read;
    logic       bank_write;
    row_t       bank_row;
    line_data_t bank_wdata;
    byte_mask_t bank_wmask;

    assign late_write  = d2_rmw && (d2_q.bank == bank_t'(bank));
    assign early_write = d0_write_only && (d0_q.bank == bank_t'(bank));
    assign bank_read   = d0_valid_q && d0_q.read && (d0_q.bank == bank_t'(bank));
    assign bank_write  = late_write || early_write;
    assign bank_row    = late_write ? d2_q.row : d0_q.row;
    assign bank_wdata  = late_write ? d2_write_data : d0_q.data;
    assign bank_wmask  = late_write ? d2_new_mask_q : d0_q.be;

    kd_ram_sp #(
      .WIDTH(LINE_W),
      .DEPTH(BANK_ROWS)
    ) u_data (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (bank_write || bank_read),
      .we_i   (bank_write),
      .addr_i (bank_row),
      .wdata_i(bank_wdata),
      .rdata_o(bank_rdata[bank])
    );

    kd_ram_sp #(
      .WIDTH(LINE_BYTES),
      .DEPTH(BANK_ROWS)
    ) u_mask (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (bank_write || bank_read),
      .we_i   (bank_write),
      .addr_i (bank_row),
      .wdata_i(bank_wmask),
      .rdata_o(bank_mask_rdata[bank])
    );

    `KD_ASSERT(NoReadUnderWrite_A, !(late_write && bank_read))
    `KD_ASSERT(OneWrite_A, !(late_write && early_write))
  end

  assign old_data = bank_rdata[d1_q.bank];
  assign old_mask = bank_mask_rdata[d1_q.bank];

  // --------------------------------------------------------------------------
  // D0 and D1
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d0_valid_q <= 1'b0;
      d0_q       <= '0;
    end else begin
      d0_valid_q <= dop_valid_i;
      if (dop_valid_i) begin
        d0_q <= dop_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d1_valid_q <= 1'b0;
      d1_q       <= '0;
    end else begin
      d1_valid_q <= d0_valid_q;
      d1_q       <= d0_q;
    end
  end

  // --------------------------------------------------------------------------
  // Merge
  // --------------------------------------------------------------------------

  line_data_t new_data;
  byte_mask_t new_mask;

  always_comb begin
    unique case (d1_q.mode)
      WRITE_ALLOC: begin
        new_data = d1_q.data;
        new_mask = d1_q.be;
      end
      WRITE_FILL: begin
        // Dirty bytes win over memory data
        new_data = merge_bytes(d1_q.data, old_data, d1_q.be);
        new_mask = d1_q.be;
      end
      default: begin
        // The mask array means nothing for a line that is not dirty
        new_data = merge_bytes(old_data, d1_q.data, d1_q.be);
        new_mask = (d1_q.keep_mask ? old_mask : '0) | d1_q.be;
      end
    endcase
  end

  // --------------------------------------------------------------------------
  // Atomic ALU
  // --------------------------------------------------------------------------

  // The word is taken from the bank in D1 and the result is formed in D2, in
  // time for the D2 bank write. A far result carries its old word in data.
  line_data_t amo_line;
  amo_data_t  amo_result;

  assign amo_line = d1_q.read ? old_data : d1_q.data;

  kd_atomic u_atomic (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .advance_i(d1_valid_q && d1_q.atomic),
    .line_i   (amo_line),
    .operand_i(d1_q.data),
    .be_i     (d1_q.be),
    .amo_i    (d1_q.amo),
    .size_i   (d1_q.size),
    .compare_i(d1_q.compare),
    .result_o (amo_result)
  );

  always_comb begin
    d2_write_data = d2_new_data_q;
    if (d2_q.atomic) begin
      d2_write_data = merge_bytes(d2_new_data_q, amo_spread(amo_result, d2_q.size), d2_q.be);
    end
  end

  // --------------------------------------------------------------------------
  // Response data
  // --------------------------------------------------------------------------

  // The response is selected in D1 and leaves D2 straight from flops, because
  // the port must be driven within a quarter of the cycle
  line_data_t amo_old_spread;
  line_data_t amo_old_lanes;
  line_data_t rsp_data;

  always_comb begin
    amo_old_spread = amo_spread(amo_word(amo_line, d1_q.be, d1_q.size), d1_q.size);
    for (int unsigned lane = 0; lane < LINE_BYTES; lane++) begin
      amo_old_lanes[lane*8+:8] = d1_q.be[lane] ? amo_old_spread[lane*8+:8] : 8'h0;
    end
  end

  always_comb begin
    unique case (d1_q.rsp_data)
      DATA_READ:   rsp_data = old_data;
      DATA_MERGED: rsp_data = new_data;
      DATA_ATOMIC: rsp_data = amo_old_lanes;
      default:     rsp_data = '0;
    endcase
  end

  // --------------------------------------------------------------------------
  // D2 write, write-back and responses
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d2_valid_q  <= 1'b0;
      d2_q        <= '0;
      d2_sent_q   <= '0;
      rsp_valid_q <= 1'b0;
    end else if (!d2_hold) begin
      d2_valid_q  <= d1_valid_q;
      d2_sent_q   <= '0;
      rsp_valid_q <= d1_valid_q && (d1_q.rsp_count != '0);
      if (d1_valid_q) begin
        d2_q <= d1_q;
      end
    end else begin
      d2_sent_q <= d2_sent_q + 1'b1;
    end
  end

  // The data registers are not reset. The ASAP7 flop with a reset is slower
  // and has only an inverted output, which these paths to the ports and the
  // bank write data cannot afford.
  always_ff @(posedge clk_i) begin
    if (!d2_hold) begin
      if (d1_valid_q) begin
        d2_old_data_q <= old_data;
        d2_old_mask_q <= old_mask;
        d2_new_data_q <= new_data;
        d2_new_mask_q <= new_mask;
        rsp_dest_q    <= d1_q.rsp_dest[0];
        rsp_data_q    <= rsp_data;
      end
    end else begin
      rsp_dest_q <= d2_q.rsp_dest[target_idx_t'(d2_sent_q+1'b1)];
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o.kind = d2_q.rsp_kind;
  assign rsp_o.dst = rsp_dest_q.src;
  assign rsp_o.src = slice_id_i;
  assign rsp_o.tag = rsp_dest_q.tag;
  assign rsp_o.err = d2_q.rsp_err;
  assign rsp_o.data = rsp_data_q;

  // A victim read in D0 to D2 reaches kd_evict only at D2, so a lookup in P1
  // would miss it or see an older entry of the same line.
  assign probe_hit_o = (d0_valid_q && d0_q.evict && d0_q.evict_addr == probe_addr_i)
      || (d1_valid_q && d1_q.evict && d1_q.evict_addr == probe_addr_i)
      || (d2_valid_q && d2_q.evict && d2_q.evict_addr == probe_addr_i);

  always_comb begin
    wb_o.addr = d2_q.evict_addr;
    wb_o.data = d2_old_data_q;
    wb_o.mask = d2_old_mask_q;
    wb_o.full = d2_q.evict_full;
    wb_o.sys  = d2_q.evict_sys;
  end

  assign wb_valid_o   = d2_done && d2_q.evict;
  assign mask_valid_o = d2_done && d2_q.mask_to_mshr;
  assign mask_id_o    = d2_q.mshr;
  assign mask_o       = d2_old_mask_q;

  // Maintenance markers and release hand-off
  assign maint_done_o = d2_done && d2_q.maint;
  assign rel_valid_o  = d2_done && d2_q.sys_release;
  assign rel_src_o    = d2_q.rsp_dest[0].src;
  assign rel_tag_o    = d2_q.rsp_dest[0].tag;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `KD_ASSERT(NothingBehindFill_A, d2_hold |-> !d1_valid_q)
  `KD_ASSERT(FillAnswersAll_A,
             d2_done && d2_q.rsp_count != '0 |-> d2_sent_q + 1'b1 == d2_q.rsp_count)
  `KD_ASSERT(OneResponsePerLoad_A, d2_hold |=> d2_valid_q && d2_sent_q != '0)
  `KD_ASSERT(WriteOnlyIsPlain_A, d0_write_only |-> d0_q.mode != WRITE_MERGE || d0_q.be == '1)
  `KD_ASSERT(ResponseValid_A, rsp_valid_q == (d2_valid_q && d2_q.rsp_count != '0))
  `KD_ASSERT(ResponseDest_A, rsp_valid_q |-> rsp_dest_q == d2_q.rsp_dest[target_idx_t'(d2_sent_q)])
  `KD_ASSERT(SentInRange_A, d2_valid_q |-> d2_sent_q < d2_q.rsp_count || d2_q.rsp_count == '0)
  `KD_ASSERT(EvictHasDirt_A, wb_valid_o |-> wb_o.mask != '0)
  `KD_ASSERT(ReleaseSilent_A,
             d2_valid_q && d2_q.sys_release |-> d2_q.rsp_count == '0 && !d2_q.write)
  `KD_ASSERT(AtomicIsMerge_A, d1_valid_q && d1_q.atomic |-> d1_q.mode == WRITE_MERGE)
  `KD_ASSERT(AtomicWriteReads_A, d1_valid_q && d1_q.atomic && d1_q.write |-> d1_q.read)
  `KD_ASSERT(ReadBeforeMergeUse_A,
             d1_valid_q && d1_q.write && d1_q.mode == WRITE_MERGE && d1_q.be != '1 |-> d1_q.read)

endmodule

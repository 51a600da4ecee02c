// ============================================================================
// kd_l1_mshr.sv
// L1 miss status registers and target lists
// ============================================================================

`include "kd_assert.svh"

module kd_l1_mshr
  import kd_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Lookup from the pipeline
  input  line_addr_t                 lookup_addr_i,
  input  l1_epoch_t                  epoch_i,
  output logic                       open_hit_o,
  output logic                       open_full_o,
  output logic                       free_valid_o,
  output logic       [L1_MSHR_W-1:0] free_idx_o,

  // Updates from the pipeline
  input logic    alloc_i,
  input logic    join_i,
  input logic    close_i,
  input req_id_t target_id_i,

  // Fill start
  input  logic                                  retire_i,
  input  logic       [           L1_MSHR_W-1:0] retire_idx_i,
  output logic                                  retire_valid_o,
  output logic                                  retire_closed_o,
  output l1_epoch_t                             retire_epoch_o,
  output line_addr_t                            retire_addr_o,
  output logic       [$clog2(L1_TARGETS+1)-1:0] retire_count_o,
  output req_id_t                               retire_ids_o   [L1_TARGETS],

  // Epoch wrap guard
  input  l1_epoch_t next_epoch_i,
  output logic      epoch_busy_o
);

  localparam int unsigned CountWidth = $clog2(L1_TARGETS + 1);

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [L1_MSHR_W-1:0] mshr_idx_t;

  localparam count_t FullCount = count_t'(L1_TARGETS);

  // --------------------------------------------------------------------------
  // Entry state
  // --------------------------------------------------------------------------

  logic                      valid_q      [L1_MSHRS];
  logic                      closed_q     [L1_MSHRS];
  l1_epoch_t                 epoch_q      [L1_MSHRS];
  line_addr_t                addr_q       [L1_MSHRS];
  count_t                    count_q      [L1_MSHRS];
  req_id_t                   ids_q        [L1_MSHRS] [L1_TARGETS];

  logic       [L1_MSHRS-1:0] line_match;
  logic       [L1_MSHRS-1:0] open_match;
  logic       [L1_MSHRS-1:0] free_entries;
  logic       [L1_MSHRS-1:0] epoch_match;
  mshr_idx_t                 open_idx;
  logic                      epoch_busy_q;

  // --------------------------------------------------------------------------
  // Lookup
  // --------------------------------------------------------------------------

  // Only an open entry of the current epoch takes new targets. Closed and
  // stale entries stay allocated until their fill drains, so a line can have
  // several entries but at most one open one.
  always_comb begin
    for (int unsigned m = 0; m < L1_MSHRS; m++) begin
      line_match[m]   = valid_q[m] && (addr_q[m] == lookup_addr_i);
      open_match[m]   = line_match[m] && !closed_q[m] && (epoch_q[m] == epoch_i);
      free_entries[m] = !valid_q[m];
      epoch_match[m]  = valid_q[m] && (epoch_q[m] == next_epoch_i);
    end
  end

  kd_prio_enc #(
    .N(L1_MSHRS)
  ) u_open_enc (
    .req_i  (open_match),
    .idx_o  (open_idx),
    .valid_o(open_hit_o)
  );

  kd_prio_enc #(
    .N(L1_MSHRS)
  ) u_free_enc (
    .req_i  (free_entries),
    .idx_o  (free_idx_o),
    .valid_o(free_valid_o)
  );

  assign open_full_o = (count_q[open_idx] == FullCount);

  // The wrap guard is registered against the epoch of the next cycle. An
  // entry allocated meanwhile holds the current epoch and cannot match, and
  // a retire only clears a match, so the registered guard is never late.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_busy_q <= 1'b0;
    end else begin
      epoch_busy_q <= (epoch_match != '0);
    end
  end

  assign epoch_busy_o    = epoch_busy_q;

  // --------------------------------------------------------------------------
  // Retire read
  // --------------------------------------------------------------------------

  assign retire_valid_o  = valid_q[retire_idx_i];
  assign retire_closed_o = closed_q[retire_idx_i];
  assign retire_epoch_o  = epoch_q[retire_idx_i];
  assign retire_addr_o   = addr_q[retire_idx_i];
  assign retire_count_o  = count_q[retire_idx_i];

  always_comb begin
    for (int unsigned t = 0; t < L1_TARGETS; t++) begin
      retire_ids_o[t] = ids_q[retire_idx_i][t];
    end
  end

  // --------------------------------------------------------------------------
  // Control update
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned m = 0; m < L1_MSHRS; m++) begin
        valid_q[m]  <= 1'b0;
        closed_q[m] <= 1'b0;
        count_q[m]  <= '0;
      end
    end else begin
      for (int unsigned m = 0; m < L1_MSHRS; m++) begin
        if (alloc_i && (free_idx_o == mshr_idx_t'(m))) begin
          valid_q[m]  <= 1'b1;
          closed_q[m] <= 1'b0;
          count_q[m]  <= count_t'(1);
        end else if (retire_i && (retire_idx_i == mshr_idx_t'(m))) begin
          valid_q[m] <= 1'b0;
        end else begin
          if (join_i && (open_idx == mshr_idx_t'(m))) begin
            count_q[m] <= count_q[m] + 1'b1;
          end
          if (close_i && line_match[m]) begin
            closed_q[m] <= 1'b1;
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Line, epoch and targets
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i) begin
    for (int unsigned m = 0; m < L1_MSHRS; m++) begin
      if (alloc_i && (free_idx_o == mshr_idx_t'(m))) begin
        addr_q[m]   <= lookup_addr_i;
        epoch_q[m]  <= epoch_i;
        ids_q[m][0] <= target_id_i;
      end
      for (int unsigned t = 1; t < L1_TARGETS; t++) begin
        if (join_i && (open_idx == mshr_idx_t'(m)) && (count_q[m] == count_t'(t))) begin
          ids_q[m][t] <= target_id_i;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `KD_ASSERT(OneOpenPerLine_A, $onehot0(open_match))
  `KD_ASSERT(AllocIntoFree_A, alloc_i |-> free_valid_o)
  `KD_ASSERT(JoinOpenNotFull_A, join_i |-> open_hit_o && !open_full_o)
  `KD_ASSERT(OneUpdate_A, $onehot0({alloc_i, join_i, close_i}))
  `KD_ASSERT(RetireAlone_A, retire_i |-> !(alloc_i || join_i || close_i))
  `KD_ASSERT(RetireValid_A, retire_i |-> retire_valid_o)
  `KD_ASSERT(RetireHasTargets_A, retire_i |-> retire_count_o != '0)
  `KD_ASSERT(AllocNoOpenEntry_A, alloc_i |-> !open_hit_o)

  for (genvar m = 0; m < L1_MSHRS; m++) begin : g_entry_checks
    `KD_ASSERT(CountInRange_A, valid_q[m] |-> (count_q[m] != '0) && (count_q[m] <= FullCount))
    `KD_PROVE(EpochBusyNotLate_A,
              !(valid_q[m] && (epoch_q[m] == l1_epoch_t'(epoch_i + 1'b1))) || epoch_busy_q)
  end

endmodule

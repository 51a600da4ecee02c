// ============================================================================
// kd_epoch.sv
// Slice epoch, wrap guard and scrubber
// ============================================================================

`include "kd_assert.svh"

module kd_epoch
  import kd_pkg::*;
  import kd_l2_pkg::*;
(
  input logic      clk_i,
  input logic      rst_ni,
  input slice_id_t slice_id_i,

  input  logic   acquire_valid_i,
  output logic   acquire_ready_o,
  input  logic   writeback_take_i,
  input  logic   writeback_alloc_i,
  input  logic   clear_current_i,
  output epoch_t epoch_o,
  output logic   clear_current_o,

  output logic      scrub_valid_o,
  output logic      scrub_urgent_o,
  input  logic      scrub_ready_i,
  output kd_l2_op_t scrub_op_o,
  input  logic      scrub_done_i,
  input  l2_set_t   scrub_done_set_i
);

  localparam l2_set_t LastSet = l2_set_t'(L2_SETS - 1);

  typedef logic [WB_W:0] flight_t;

  // --------------------------------------------------------------------------
  // Epoch and wrap guard
  // --------------------------------------------------------------------------

  epoch_t  epoch_q;
  epoch_t  floor_q;
  logic    waiting_q;
  flight_t flight_q;
  logic    guard_open;
  logic    advance;

  // The advance may not reach the floor, the epoch at which the last complete
  // pass started, or a line retired by no pass could match the epoch again.
  assign guard_open      = (epoch_t'(epoch_q + 1'b1) != floor_q);

  // A victim is judged fresh at P3 but takes its write-back current bit only
  // when kd_evict allocates it at D2. An advance in between would leave
  // pre-acquire data current, so the acquire waits for those victims.
  assign acquire_ready_o = guard_open && (flight_q == '0);
  assign advance         = acquire_valid_i && acquire_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else begin
      flight_q <= flight_q + flight_t'(writeback_take_i) - flight_t'(writeback_alloc_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q   <= '0;
      waiting_q <= 1'b0;
    end else begin
      if (advance) begin
        epoch_q <= epoch_q + 1'b1;
      end
      if (acquire_valid_i && !guard_open) begin
        waiting_q <= 1'b1;
      end else if (guard_open) begin
        waiting_q <= 1'b0;
      end
    end
  end

  assign epoch_o         = epoch_q;
  assign clear_current_o = advance || clear_current_i;

  // --------------------------------------------------------------------------
  // Scrub passes
  // --------------------------------------------------------------------------

  logic    pass_active_q;
  logic    pass_issued_q;
  l2_set_t pass_set_q;
  epoch_t  pass_start_q;
  logic    pass_begin;
  logic    pass_end;

  // A pass is needed only after an advance, and the next one starts as soon
  // as the last op of the previous one has left P4.
  assign pass_begin = !pass_active_q && (epoch_q != floor_q);
  assign pass_end   = pass_issued_q && scrub_done_i && (scrub_done_set_i == LastSet);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      floor_q       <= '0;
      pass_active_q <= 1'b0;
      pass_issued_q <= 1'b0;
      pass_set_q    <= '0;
      pass_start_q  <= '0;
    end else begin
      if (pass_begin) begin
        pass_active_q <= 1'b1;
        pass_issued_q <= 1'b0;
        pass_set_q    <= '0;
        pass_start_q  <= epoch_q;
      end else if (pass_end) begin
        pass_active_q <= 1'b0;
        pass_issued_q <= 1'b0;
        floor_q       <= pass_start_q;
      end
      if (scrub_valid_o && scrub_ready_i) begin
        pass_set_q <= pass_set_q + 1'b1;
        if (pass_set_q == LastSet) begin
          pass_issued_q <= 1'b1;
        end
      end
    end
  end

  // Scrub op, one per set
  always_comb begin
    scrub_op_o        = '0;
    scrub_op_o.source = SOURCE_SCRUB;
    scrub_op_o.addr   = line_of(slice_id_i, pass_set_q, '0);
  end

  assign scrub_valid_o  = pass_active_q && !pass_issued_q;
  assign scrub_urgent_o = waiting_q && !guard_open;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `KD_ASSERT(AdvanceBelowFloor_A, advance |-> epoch_t'(epoch_q + 1'b1) != floor_q)
  `KD_ASSERT(NoVictimInFlight_A, advance |-> !writeback_alloc_i)
  `KD_ASSERT(FlightBounded_A, !(flight_q == '0 && writeback_alloc_i && !writeback_take_i))
  `KD_ASSERT(PassAheadOfFloor_A, pass_active_q |-> pass_start_q != floor_q)
  `KD_ASSERT(DoneInPass_A, scrub_done_i |-> pass_active_q)
  `KD_ASSERT(IssuedInPass_A, pass_issued_q |-> pass_active_q)
  `KD_ASSERT(UrgentInPass_A, scrub_urgent_o |-> pass_active_q)
  `KD_ASSERT(OpHeld_A, scrub_valid_o && !scrub_ready_i |=> scrub_valid_o && $stable(scrub_op_o))

endmodule

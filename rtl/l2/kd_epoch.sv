// ============================================================================
// kd_epoch.sv
// Slice epoch, parked acquires, wrap guard and scrubber
// ============================================================================

`include "kd_assert.svh"

module kd_epoch
  import kd_pkg::*;
  import kd_l2_pkg::*;
(
  input logic      clk_i,
  input logic      rst_ni,
  input slice_id_t slice_id_i,

  input  logic     acquire_valid_i,
  input  core_id_t acquire_src_i,
  input  src_tag_t acquire_tag_i,
  output logic     acquire_park_o,
  input  logic     stamp_i,

  output logic      delayed_valid_o,
  input  logic      delayed_ready_i,
  output kd_l2_op_t delayed_op_o,
  input  logic      delayed_pass_i,
  output logic      wb_hold_o,

  input  logic   writeback_take_i,
  input  logic   writeback_alloc_i,
  input  logic   clear_current_i,
  output epoch_t epoch_o,
  output logic   clear_current_o,
  output logic   advance_o,

  output logic     ack_valid_o,
  input  logic     ack_ready_i,
  output kd_xrsp_t ack_o,

  output logic      scrub_valid_o,
  output logic      scrub_urgent_o,
  input  logic      scrub_ready_i,
  output kd_l2_op_t scrub_op_o,
  input  logic      scrub_done_i,
  input  l2_set_t   scrub_done_set_i
);

  localparam l2_set_t LastSet = l2_set_t'(L2_SETS - 1);
  localparam epoch_t HalfSpan = epoch_t'(1) << (EPOCH_W - 1);

  typedef logic [WB_W:0] flight_t;
  typedef logic [CORES-1:0] core_vec_t;

  // --------------------------------------------------------------------------
  // Epoch, stamp flag and wrap guard
  // --------------------------------------------------------------------------

  epoch_t    epoch_q;
  epoch_t    floor_q;
  logic      stamp_q;
  flight_t   flight_q;
  core_vec_t parked_q;
  logic      guard_open;
  logic      victims_clear;
  logic      parked_any;
  logic      acquire_now;
  logic      acquire_advance;
  logic      acquire_clear;
  logic      delayed_advance;
  logic      advance;

  // The advance may not reach the floor, the epoch at which the last complete
  // pass started, or a line retired by no pass could match the epoch again.
  assign guard_open      = (epoch_t'(epoch_q + 1'b1) != floor_q);

  // A victim is judged fresh at P3 but takes its write-back current bit only
  // when kd_evict allocates it at D2, so no advance is made in between.
  assign victims_clear   = (flight_q == '0);
  assign parked_any      = (parked_q != '0);

  // Acquire in P3. Without a stamp since the last advance no S line with F
  // set holds the epoch, so clearing the current bits is enough.
  assign acquire_now     = !parked_any && (!stamp_q || (guard_open && victims_clear));
  assign acquire_park_o  = !acquire_now;
  assign acquire_advance = acquire_valid_i && acquire_now && stamp_q;
  assign acquire_clear   = acquire_valid_i && acquire_now && !stamp_q;
  assign delayed_advance = delayed_pass_i && guard_open && victims_clear;
  assign advance         = acquire_advance || delayed_advance;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else begin
      flight_q <= flight_q + flight_t'(writeback_take_i) - flight_t'(writeback_alloc_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= '0;
      stamp_q <= 1'b0;
    end else begin
      if (advance) begin
        epoch_q <= epoch_q + 1'b1;
        stamp_q <= 1'b0;
      end else if (stamp_i) begin
        stamp_q <= 1'b1;
      end
    end
  end

  // The clear and the advance leave from flops, one cycle after the acquire
  // or delayed advance passes P3, because they fan out to every MSHR and
  // write-back entry. kd_l2tag covers the cycle in between itself.
  logic clear_q;
  logic advance_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q   <= 1'b0;
      advance_q <= 1'b0;
    end else begin
      clear_q   <= advance || acquire_clear || clear_current_i;
      advance_q <= advance;
    end
  end

  assign epoch_o         = epoch_q;
  assign clear_current_o = clear_q;
  assign advance_o       = advance_q;

  // --------------------------------------------------------------------------
  // Parked acquires and the delayed advance
  // --------------------------------------------------------------------------

  core_vec_t served_q;
  core_vec_t answer_q;
  src_tag_t  tag_q          [CORES];
  logic      delayed_busy_q;

  // No new op takes a write-back credit while the guard is open and an
  // acquire waits, so the victims in flight drain and stay drained
  assign wb_hold_o       = parked_any && guard_open;
  assign delayed_valid_o = wb_hold_o && victims_clear && !delayed_busy_q;

  always_comb begin
    delayed_op_o        = '0;
    delayed_op_o.source = SOURCE_EPOCH;
    delayed_op_o.addr   = line_of(slice_id_i, '0, '0);
  end

  // Answers of parked acquires, lowest core first
  core_id_t  ack_core;
  logic      ack_found;
  logic      ack_fire;
  core_vec_t ack_clear;
  core_vec_t park_set;

  kd_prio_enc #(
    .N(CORES)
  ) u_ack_enc (
    .req_i  (answer_q),
    .idx_o  (ack_core),
    .valid_o(ack_found)
  );

  assign ack_valid_o = ack_found;
  assign ack_fire    = ack_valid_o && ack_ready_i;
  assign ack_clear   = ack_fire ? core_vec_t'(1) << ack_core : '0;
  assign park_set    = (acquire_valid_i && acquire_park_o) ? core_vec_t'(1) << acquire_src_i : '0;

  always_comb begin
    ack_o      = '0;
    ack_o.kind = XRSP_FENCE;
    ack_o.dst  = ack_core;
    ack_o.src  = slice_id_i;
    ack_o.tag  = tag_q[ack_core];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parked_q       <= '0;
      served_q       <= '0;
      answer_q       <= '0;
      delayed_busy_q <= 1'b0;
      for (int unsigned core = 0; core < CORES; core++) begin
        tag_q[core] <= '0;
      end
    end else begin
      // Served acquires are answered from the cycle after the clear pulse
      if (delayed_advance) begin
        parked_q <= '0;
        served_q <= parked_q;
      end else begin
        parked_q <= parked_q | park_set;
        served_q <= '0;
      end
      answer_q <= (answer_q & ~ack_clear) | served_q;
      if (acquire_valid_i && acquire_park_o) begin
        tag_q[acquire_src_i] <= acquire_tag_i;
      end
      if (delayed_valid_o && delayed_ready_i) begin
        delayed_busy_q <= 1'b1;
      end else if (delayed_pass_i) begin
        delayed_busy_q <= 1'b0;
      end
    end
  end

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

  // A pass that has fallen half the epoch span behind is pressed as well, so
  // passes keep up with frequent advances and the guard seldom closes
  logic behind;

  assign behind         = (epoch_t'(epoch_q - floor_q) >= HalfSpan);
  assign scrub_valid_o  = pass_active_q && !pass_issued_q;
  assign scrub_urgent_o = (parked_any && !guard_open) || (pass_active_q && behind);

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `KD_ASSERT(AdvanceBelowFloor_A, advance |-> epoch_t'(epoch_q + 1'b1) != floor_q)
  `KD_ASSERT(NoVictimInFlight_A, advance |-> !writeback_alloc_i)
  `KD_ASSERT(FlightBounded_A, !(flight_q == '0 && writeback_alloc_i && !writeback_take_i))
  `KD_ASSERT(OneInP3_A, !(acquire_valid_i && delayed_pass_i) && !(stamp_i && advance))
  `KD_ASSERT(ParkedHasStamp_A, parked_any |-> stamp_q)
  `KD_ASSERT(DelayedWhileParked_A, delayed_pass_i |-> parked_any && delayed_busy_q)
  `KD_ASSERT(
      OneAcquirePerCore_A,
      acquire_valid_i |-> !parked_q[acquire_src_i] && !served_q[acquire_src_i] && !answer_q[acquire_src_i])
  `KD_ASSERT(AdvanceClears_A, advance_o |-> clear_current_o)
  `KD_ASSERT(ServedAtPulse_A, served_q != '0 |-> advance_o && clear_current_o)
  `KD_ASSERT(PassAheadOfFloor_A, pass_active_q |-> pass_start_q != floor_q)
  `KD_ASSERT(DoneInPass_A, scrub_done_i |-> pass_active_q)
  `KD_ASSERT(IssuedInPass_A, pass_issued_q |-> pass_active_q)
  `KD_ASSERT(UrgentInPass_A, scrub_urgent_o |-> pass_active_q)
  `KD_ASSERT(OpHeld_A, scrub_valid_o && !scrub_ready_i |=> scrub_valid_o && $stable(scrub_op_o))
  `KD_ASSERT(AckHeld_A, ack_valid_o && !ack_ready_i |=> ack_valid_o)

endmodule

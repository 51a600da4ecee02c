// ============================================================================
// kd_xbar_switch.sv
// Buffered switch with two-stage separable allocation
// ============================================================================

`include "kd_assert.svh"

module kd_xbar_switch #(
  parameter type         T       = logic,
  parameter int unsigned INPUTS  = 8,
  parameter int unsigned OUTPUTS = 4,
  parameter int unsigned DEPTH   = 8,
  parameter int unsigned CREDITS = 16
) (
  input  logic                                             clk_i,
  input  logic                                             rst_ni,
  input  logic                                             in_valid_i  [ INPUTS],
  output logic                                             in_ready_o  [ INPUTS],
  input  T                                                 in_data_i   [ INPUTS],
  input  logic [((OUTPUTS > 1) ? $clog2(OUTPUTS) : 1)-1:0] in_dst_i    [ INPUTS],
  output logic                                             out_valid_o [OUTPUTS],
  output T                                                 out_data_o  [OUTPUTS],
  input  logic                                             out_credit_i[OUTPUTS]
);

  localparam int unsigned InIdxWidth = (INPUTS > 1) ? $clog2(INPUTS) : 1;
  localparam int unsigned CreditWidth = $clog2(CREDITS + 1);

  typedef logic [InIdxWidth-1:0] in_idx_t;
  typedef logic [INPUTS-1:0] in_mask_t;
  typedef logic [OUTPUTS-1:0] out_mask_t;
  typedef logic [CreditWidth-1:0] credit_t;

  logic      active_q;

  // Input side
  out_mask_t head_valid  [ INPUTS];
  out_mask_t order_mask_q[ INPUTS];
  out_mask_t first_pick  [ INPUTS];
  out_mask_t second_pick [ INPUTS];
  out_mask_t accepted    [ INPUTS];
  in_mask_t  matched_in;
  T          read_data   [ INPUTS];

  // Output side
  logic      credit_avail[OUTPUTS];
  credit_t   credit_count[OUTPUTS];
  in_mask_t  eligible    [OUTPUTS];
  in_mask_t  first_offer [OUTPUTS];
  in_idx_t   first_idx   [OUTPUTS];
  logic      first_valid [OUTPUTS];
  logic      first_won   [OUTPUTS];
  in_mask_t  second_req  [OUTPUTS];
  in_mask_t  second_offer[OUTPUTS];
  in_idx_t   second_idx  [OUTPUTS];
  logic      second_valid[OUTPUTS];
  logic      second_won  [OUTPUTS];
  logic      granted     [OUTPUTS];

  // Stage registers
  logic      grant_q     [OUTPUTS];
  in_idx_t   source_q    [OUTPUTS];
  logic      out_valid_q [OUTPUTS];

  // --------------------------------------------------------------------------
  // Round-robin pick
  // --------------------------------------------------------------------------

  // Lowest offer at or above the pointer mask, else the lowest offer
  function automatic out_mask_t pick_next(out_mask_t offers, out_mask_t mask);
    out_mask_t ahead;
    out_mask_t chosen;
    ahead  = offers & mask;
    chosen = (ahead != '0) ? ahead : offers;
    return chosen & (~chosen + 1'b1);
  endfunction

  // Ports stay closed until the first cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Input buffers
  // --------------------------------------------------------------------------

  for (genvar in = 0; in < INPUTS; in++) begin : g_input
    kd_xbar_inbuf #(
      .T      (T),
      .OUTPUTS(OUTPUTS),
      .DEPTH  (DEPTH)
    ) u_inbuf (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enable_i    (active_q),
      .in_valid_i  (in_valid_i[in]),
      .in_ready_o  (in_ready_o[in]),
      .in_data_i   (in_data_i[in]),
      .in_dst_i    (in_dst_i[in]),
      .head_valid_o(head_valid[in]),
      .pop_i       (accepted[in]),
      .read_data_o (read_data[in])
    );
  end

  // --------------------------------------------------------------------------
  // Allocation, first iteration
  // --------------------------------------------------------------------------

  // Each output offers its grant to one input that holds an entry for it, and
  // each input accepts the first offer in its round-robin order. An output
  // pointer moves only when its offer is taken, which keeps the pointers of
  // different outputs apart under load.
  for (genvar out = 0; out < OUTPUTS; out++) begin : g_first_offer
    kd_credit #(
      .MAX(CREDITS)
    ) u_credit (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .take_i  (granted[out]),
      .return_i(out_credit_i[out]),
      .avail_o (credit_avail[out]),
      .count_o (credit_count[out])
    );

    for (genvar in = 0; in < INPUTS; in++) begin : g_eligible
      assign eligible[out][in] = head_valid[in][out] && credit_avail[out];
    end

    kd_rr_arb #(
      .N(INPUTS)
    ) u_first_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (eligible[out]),
      .advance_i  (first_won[out]),
      .gnt_o      (first_offer[out]),
      .gnt_idx_o  (first_idx[out]),
      .gnt_valid_o(first_valid[out])
    );
  end

  for (genvar in = 0; in < INPUTS; in++) begin : g_first_accept
    out_mask_t offers;

    for (genvar out = 0; out < OUTPUTS; out++) begin : g_offers
      assign offers[out] = first_offer[out][in];
    end

    assign first_pick[in] = pick_next(offers, order_mask_q[in]);
    assign matched_in[in] = (first_pick[in] != '0);

    `KD_ASSERT(FirstPickOffered_A, (first_pick[in] & ~offers) == '0)
    `KD_ASSERT(FirstPickTaken_A, offers != '0 |-> matched_in[in])
  end

  // --------------------------------------------------------------------------
  // Allocation, second iteration
  // --------------------------------------------------------------------------

  // Outputs left unmatched offer again among inputs left unmatched. A single
  // pass leaves uniform traffic near 0.90 per output, because outputs that
  // pick the same input lose the cycle. The second pass has its own output
  // pointers, so it does not disturb the first.
  for (genvar out = 0; out < OUTPUTS; out++) begin : g_second_offer
    always_comb begin
      first_won[out] = 1'b0;
      for (int unsigned in = 0; in < INPUTS; in++) begin
        first_won[out] = first_won[out] | first_pick[in][out];
      end
    end

    assign second_req[out] = first_won[out] ? '0 : (eligible[out] & ~matched_in);

    kd_rr_arb #(
      .N(INPUTS)
    ) u_second_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (second_req[out]),
      .advance_i  (second_won[out]),
      .gnt_o      (second_offer[out]),
      .gnt_idx_o  (second_idx[out]),
      .gnt_valid_o(second_valid[out])
    );

    always_comb begin
      second_won[out] = 1'b0;
      for (int unsigned in = 0; in < INPUTS; in++) begin
        second_won[out] = second_won[out] | second_pick[in][out];
      end
    end

    assign granted[out] = first_won[out] || second_won[out];
  end

  for (genvar in = 0; in < INPUTS; in++) begin : g_second_accept
    out_mask_t offers;

    for (genvar out = 0; out < OUTPUTS; out++) begin : g_offers
      assign offers[out] = second_offer[out][in];
    end

    assign second_pick[in] = matched_in[in] ? '0 : pick_next(offers, order_mask_q[in]);
    assign accepted[in]    = first_pick[in] | second_pick[in];

    `KD_ASSERT(SecondPickOffered_A, (second_pick[in] & ~offers) == '0)
    `KD_ASSERT(SecondOnlyUnmatched_A, matched_in[in] |-> offers == '0)

    // The input pointer moves past the output it accepted
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        order_mask_q[in] <= '1;
      end else if (accepted[in] != '0) begin
        order_mask_q[in] <= ~(accepted[in] | (accepted[in] - 1'b1));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Grant and payload stages
  // --------------------------------------------------------------------------

  // The grant is registered first, and the payload crosses the selected
  // input in the cycle after, to keep the arbiters out of the wide mux path.
  for (genvar out = 0; out < OUTPUTS; out++) begin : g_stage
    T out_data_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        grant_q[out]     <= 1'b0;
        source_q[out]    <= '0;
        out_valid_q[out] <= 1'b0;
      end else begin
        grant_q[out]     <= granted[out];
        out_valid_q[out] <= grant_q[out];
        if (granted[out]) begin
          source_q[out] <= first_won[out] ? first_idx[out] : second_idx[out];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (grant_q[out]) begin
        out_data_q <= read_data[source_q[out]];
      end
    end

    assign out_valid_o[out] = out_valid_q[out];
    assign out_data_o[out]  = out_data_q;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  for (genvar out = 0; out < OUTPUTS; out++) begin : g_output_check
    `KD_ASSERT(GrantWithCredit_A, granted[out] |-> credit_avail[out])
    `KD_ASSERT(OneIteration_A, !(first_won[out] && second_won[out]))
    `KD_ASSERT(FirstWasOffered_A, first_won[out] |-> first_valid[out])
    `KD_ASSERT(SecondWasOffered_A, second_won[out] |-> second_valid[out])
    `KD_ASSERT(CreditAtMost_A, credit_count[out] <= credit_t'(CREDITS))
    `KD_ASSERT(CreditReturnRoom_A,
               out_credit_i[out] && !granted[out] |-> credit_count[out] < credit_t'(CREDITS))
    `KD_ASSERT(NoValidInReset_A, !active_q |-> !out_valid_q[out] && !grant_q[out])
  end

  for (genvar in = 0; in < INPUTS; in++) begin : g_input_check
    `KD_ASSERT(AcceptOneOutput_A, $onehot0(accepted[in]))
  end

endmodule

// ============================================================================
// kd_rr_arb.sv
// Round-robin arbiter with explicit priority advance
// ============================================================================

`include "kd_assert.svh"

module kd_rr_arb #(
  parameter int unsigned N = 4
) (
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  input  logic [                        N-1:0] req_i,
  input  logic                                 advance_i,
  output logic [                        N-1:0] gnt_o,
  output logic [((N > 1) ? $clog2(N) : 1)-1:0] gnt_idx_o,
  output logic                                 gnt_valid_o
);

  localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1;

  // Requesters at or above the priority pointer, as a thermometer mask
  logic [N-1:0] priority_mask_q;
  logic [N-1:0] priority_mask_d;
  logic [N-1:0] masked_req;
  logic [N-1:0] chosen_req;
  logic [N-1:0] below_grant;

  // ----------------------------------------------------------------------------
  // Grant
  // ----------------------------------------------------------------------------

  assign masked_req  = req_i & priority_mask_q;
  assign chosen_req  = (masked_req != '0) ? masked_req : req_i;

  // Lowest set bit of the chosen vector
  assign gnt_o       = chosen_req & (~chosen_req + 1'b1);
  assign gnt_valid_o = (req_i != '0);

  always_comb begin
    gnt_idx_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (gnt_o[i]) begin
        gnt_idx_o = gnt_idx_o | IdxWidth'(i);
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Priority advance
  // ----------------------------------------------------------------------------

  // A grant to the top requester leaves an empty mask, which wraps to index 0.
  assign below_grant     = gnt_o - 1'b1;
  assign priority_mask_d = ~(gnt_o | below_grant);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priority_mask_q <= '1;
    end else if (advance_i && gnt_valid_o) begin
      priority_mask_q <= priority_mask_d;
    end
  end

  // ----------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------

  `KD_ASSERT(GrantOneHot_A, $onehot0(gnt_o))
  `KD_ASSERT(GrantToRequester_A, (gnt_o & ~req_i) == '0)
  `KD_ASSERT(GrantValid_A, gnt_valid_o == (gnt_o != '0))
  `KD_ASSERT(GrantIndex_A, gnt_valid_o |-> gnt_o[gnt_idx_o])

endmodule

// ============================================================================
// kd_prio_enc.sv
// Priority encoder, lowest index first
// ============================================================================

`include "kd_assert.svh"

module kd_prio_enc #(
  parameter int unsigned N = 4
) (
  input  logic [                        N-1:0] req_i,
  output logic [((N > 1) ? $clog2(N) : 1)-1:0] idx_o,
  output logic                                 valid_o
);

  localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1;

  logic [N-1:0] lowest;

  // Isolate the lowest set bit, then OR the index of the single survivor
  assign lowest  = req_i & (~req_i + 1'b1);
  assign valid_o = (req_i != '0);

  always_comb begin
    idx_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (lowest[i]) begin
        idx_o = idx_o | IdxWidth'(i);
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------

  // Combinational block without a clock, so the checks are deferred immediate ones.
`ifndef SYNTHESIS
`ifndef FORMAL
  always_comb begin
    if (valid_o) begin
      IndexRequested_A : assert final (req_i[idx_o]);
      IndexLowest_A : assert final ((req_i & ((N'(1) << idx_o) - 1'b1)) == '0);
    end
  end
`endif
`endif

endmodule

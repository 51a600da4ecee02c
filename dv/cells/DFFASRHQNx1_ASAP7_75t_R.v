// ============================================================================
// DFFASRHQNx1_ASAP7_75t_R.v
// Simulation model of the ASAP7 set-reset flop
// ============================================================================

// The platform model is built on a sequential UDP, which Verilator updates
// at once rather than as a nonblocking assignment, so a flop fed by another
// flop on the same edge takes the new value. This model takes its place.
// An asserted SETN wins over RESETN, as in the UDP table.
module DFFASRHQNx1_ASAP7_75t_R (
  output reg QN,
  input      D,
  input      RESETN,
  input      SETN,
  input      CLK
);

  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) begin
      QN <= 1'b0;
    end else if (!RESETN) begin
      QN <= 1'b1;
    end else begin
      QN <= ~D;
    end
  end

endmodule

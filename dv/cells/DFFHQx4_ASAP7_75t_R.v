// ============================================================================
// DFFHQx4_ASAP7_75t_R.v
// Simulation model of the ASAP7 flop without reset
// ============================================================================

// Replaces the UDP-based platform model for the reason given in
// DFFASRHQNx1_ASAP7_75t_R.v
module DFFHQx4_ASAP7_75t_R (
  output reg Q,
  input      D,
  input      CLK
);

  always @(posedge CLK) begin
    Q <= D;
  end

endmodule

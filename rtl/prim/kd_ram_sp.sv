// ============================================================================
// kd_ram_sp.sv
// Single-port RAM, behavioral model
// ============================================================================

`include "kd_assert.svh"

module kd_ram_sp #(
  parameter int unsigned WIDTH = 32,
  parameter int unsigned DEPTH = 256
) (
  input  logic                                         clk_i,
  input  logic                                         rst_ni,
  input  logic                                         req_i,
  input  logic                                         we_i,
  input  logic [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] addr_i,
  input  logic [                            WIDTH-1:0] wdata_i,
  output logic [                            WIDTH-1:0] rdata_o
);

  logic [WIDTH-1:0] memory_q[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  // Contents are not reset; the read register holds until the next read.
  always_ff @(posedge clk_i) begin
    if (req_i) begin
      if (we_i) begin
        memory_q[addr_i] <= wdata_i;
      end else begin
        rdata_q <= memory_q[addr_i];
      end
    end
  end

  assign rdata_o = rdata_q;

  // ----------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------

  `KD_ASSERT(AddressInRange_A, req_i |-> 32'(addr_i) < DEPTH)

endmodule

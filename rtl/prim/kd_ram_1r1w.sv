// ============================================================================
// kd_ram_1r1w.sv
// One-read one-write RAM, behavioral model
// ============================================================================

`include "kd_assert.svh"

module kd_ram_1r1w #(
  parameter int unsigned WIDTH         = 32,
  parameter int unsigned DEPTH         = 64,
  // The macro write edge. A falling-edge write only differs in a read of
  // the row being written, which returns unknown data here either way.
  // verilator lint_off UNUSEDPARAM
  parameter bit          WRITE_ON_FALL = 1'b0
  // verilator lint_on UNUSEDPARAM
) (
  input  logic                                         clk_i,
  input  logic                                         rst_ni,
  input  logic                                         re_i,
  input  logic [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] raddr_i,
  output logic [                            WIDTH-1:0] rdata_o,
  input  logic                                         we_i,
  input  logic [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] waddr_i,
  input  logic [                            WIDTH-1:0] wdata_i
);

  logic [WIDTH-1:0] memory_q[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  // Read data is driven to X after an idle cycle or a read of the row being
  // written, as the register-file macros do, so that no caller comes to rely
  // on held or old data.
  always_ff @(posedge clk_i) begin
    if (re_i && !(we_i && waddr_i == raddr_i)) begin
      rdata_q <= memory_q[raddr_i];
    end else begin
      rdata_q <= 'x;
    end
    if (we_i) begin
      memory_q[waddr_i] <= wdata_i;
    end
  end

  assign rdata_o = rdata_q;

  // ----------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------

  `KD_ASSERT(ReadInRange_A, re_i |-> 32'(raddr_i) < DEPTH)
  `KD_ASSERT(WriteInRange_A, we_i |-> 32'(waddr_i) < DEPTH)

endmodule

// ============================================================================
// kd_credit.sv
// Credit counter for flow control toward a receiver
// ============================================================================

`include "kd_assert.svh"

module kd_credit #(
  parameter int unsigned MAX = 16
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic                     take_i,
  input  logic                     return_i,
  output logic                     avail_o,
  output logic [$clog2(MAX+1)-1:0] count_o
);

  localparam int unsigned CountWidth = $clog2(MAX + 1);

  typedef logic [CountWidth-1:0] count_t;

  localparam count_t MaxCount = count_t'(MAX);

  count_t count_q;

  // Counter starts empty; the receiver returns its initial credits after reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (return_i && !take_i) begin
      count_q <= count_q + 1'b1;
    end else if (take_i && !return_i) begin
      count_q <= count_q - 1'b1;
    end
  end

  assign avail_o = (count_q != '0);
  assign count_o = count_q;

  // ----------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------

  `KD_ASSERT(TakeWithCredit_A, take_i |-> avail_o)
  `KD_ASSERT(ReturnBelowMax_A, return_i && !take_i |-> count_q < MaxCount)
  `KD_ASSERT(CountInRange_A, 32'(count_q) <= MAX)

endmodule

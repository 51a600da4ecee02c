// ============================================================================
// kd_atomic.sv
// Two-stage atomic ALU of the slice data path
// ============================================================================

`include "kd_assert.svh"

module kd_atomic
  import kd_pkg::*;
  import kd_l2_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic         advance_i,
  input line_data_t   line_i,
  input line_data_t   operand_i,
  input byte_mask_t   be_i,
  input kd_amo_e      amo_i,
  input kd_amo_size_e size_i,
  input amo_data_t    compare_i,

  output amo_data_t result_o
);

  // --------------------------------------------------------------------------
  // Stage 1: word select
  // --------------------------------------------------------------------------

  amo_data_t    old_q;
  amo_data_t    operand_q;
  logic         cas_hit_q;
  kd_amo_e      amo_q;
  kd_amo_size_e size_q;
  amo_data_t    compare_word;

  // The CAS compare is made in stage 1, which has most of the cycle after the
  // bank read, to keep it off the path from the result mux to the bank write
  assign compare_word = (size_i == AMO_SIZE_64) ? compare_i : {32'h0, compare_i[31:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      old_q     <= '0;
      operand_q <= '0;
      cas_hit_q <= 1'b0;
      amo_q     <= AMO_ADD;
      size_q    <= AMO_SIZE_32;
    end else if (advance_i) begin
      old_q     <= amo_word(line_i, be_i, size_i);
      operand_q <= amo_word(operand_i, be_i, size_i);
      cas_hit_q <= (amo_word(line_i, be_i, size_i) == compare_word);
      amo_q     <= amo_i;
      size_q    <= size_i;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: operation
  // --------------------------------------------------------------------------

  // Both words are zero-extended, so a 32-bit signed compare looks at bit 31
  // and the sum is cut back to the word size.
  logic      wide;
  logic      old_sign;
  logic      operand_sign;
  logic      unsigned_less;
  logic      signed_less;
  amo_data_t sum;
  amo_data_t result;

  assign wide          = (size_q == AMO_SIZE_64);
  assign old_sign      = wide ? old_q[63] : old_q[31];
  assign operand_sign  = wide ? operand_q[63] : operand_q[31];
  assign unsigned_less = (old_q < operand_q);
  assign signed_less   = (old_sign != operand_sign) ? old_sign : unsigned_less;
  assign sum           = old_q + operand_q;

  always_comb begin
    unique case (amo_q)
      AMO_ADD:  result = wide ? sum : {32'h0, sum[31:0]};
      AMO_AND:  result = old_q & operand_q;
      AMO_OR:   result = old_q | operand_q;
      AMO_XOR:  result = old_q ^ operand_q;
      AMO_SMIN: result = signed_less ? old_q : operand_q;
      AMO_SMAX: result = signed_less ? operand_q : old_q;
      AMO_UMIN: result = unsigned_less ? old_q : operand_q;
      AMO_UMAX: result = unsigned_less ? operand_q : old_q;
      AMO_XCHG: result = operand_q;
      AMO_CAS:  result = cas_hit_q ? operand_q : old_q;
      default:  result = old_q;
    endcase
  end

  assign result_o = result;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `KD_ASSERT(NarrowUpperZero_A, !wide |-> old_q[63:32] == '0 && operand_q[63:32] == '0)
  `KD_ASSERT(NarrowResult_A, !wide |-> result_o[63:32] == '0)

endmodule

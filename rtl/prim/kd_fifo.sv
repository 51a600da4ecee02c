// ============================================================================
// kd_fifo.sv
// Flop-based FIFO with valid-ready handshake
// ============================================================================

`include "kd_assert.svh"

module kd_fifo #(
  parameter type         T     = logic,
  parameter int unsigned DEPTH = 2
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic                       in_valid_i,
  output logic                       in_ready_o,
  input  T                           in_data_i,
  output logic                       out_valid_o,
  input  logic                       out_ready_i,
  output T                           out_data_o,
  output logic [$clog2(DEPTH+1)-1:0] count_o
);

  localparam int unsigned PtrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned CountWidth = $clog2(DEPTH + 1);

  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [CountWidth-1:0] count_t;

  localparam ptr_t LastSlot = ptr_t'(DEPTH - 1);
  localparam count_t FullCount = count_t'(DEPTH);

  // Packed, so synthesis keeps the entries in flops instead of a memory
  T       [DEPTH-1:0] storage_q;
  ptr_t               write_ptr_q;
  ptr_t               read_ptr_q;
  count_t             count_q;
  logic               push;
  logic               pop;

  // ----------------------------------------------------------------------------
  // Handshake
  // ----------------------------------------------------------------------------

  assign in_ready_o  = (count_q != FullCount);
  assign out_valid_o = (count_q != '0);
  assign out_data_o  = storage_q[read_ptr_q];
  assign count_o     = count_q;

  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_o && out_ready_i;

  // ----------------------------------------------------------------------------
  // Pointers and count
  // ----------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == LastSlot) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == LastSlot) ? '0 : read_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Storage
  // ----------------------------------------------------------------------------

  always_ff @(posedge clk_i) begin
    if (push) begin
      storage_q[write_ptr_q] <= in_data_i;
    end
  end

  // ----------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------

  `KD_ASSERT(CountInRange_A, 32'(count_q) <= DEPTH)
  `KD_ASSERT(PushNotFull_A, push |-> count_q < FullCount)
  `KD_ASSERT(PopNotEmpty_A, pop |-> count_q != '0)
  `KD_ASSERT(OutputHeld_A, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o))
  `KD_ASSERT(PointersAgree_A,
             (count_q == '0 || count_q == FullCount) == (write_ptr_q == read_ptr_q))

endmodule
